// First taken branch of a state carried over from an earlier word, from registered small values.
module lvt_seq_first
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned SPC = 16,
    localparam int unsigned CntW = $clog2(SPC + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_STATES-1:0] state_hot_i,
    input branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_i,
    input lvt_seq_pkg::branch_sel_t [NUM_STATES-1:0][NumBranches-1:0] branch_sel_i,
    input counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i,
    input timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,
    input logic [NUM_COUNTERS-1:0][SPC-1:0] count_fire_i,
    input logic [NUM_COUNTERS-1:0][SPC-1:0][CntW-1:0] count_prefix_i,
    input logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_i,  // saturated at SPC + 1, 0 once passed
    input logic [NUM_TIMERS-1:0] timer_here_i,  // timeout falls in this word
    input logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_i,
    input logic [NUM_TIMERS-1:0] timer_passed_i,  // timeout fell in an earlier word
    output logic valid_o,
    output logic [SPC-1:0] at_o,  // branch position, one-hot
    output logic trigger_o,
    output logic [NUM_STATES-1:0] next_hot_o,  // entered state, one-hot, 0 on a trigger
    output logic src_timer_o,
    output logic [CondW-1:0] src_index_o
);

  `include "lvt_assert.svh"

  localparam int unsigned CondSlots = 2 ** CondW;
  localparam int unsigned TimerSlots = 2;

  // CURRENT STATE CONFIGURATION
  branch_cfg_t [NumBranches-1:0] branch;
  lvt_seq_pkg::branch_sel_t [NumBranches-1:0] select;
  logic [NumBranches-1:0][NUM_STATES-1:0] target_hot;

  always_comb begin
    branch = '0;
    select = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      branch = branch | (branch_cfg_i[s] & {$bits(branch) {state_hot_i[s]}});
      select = select | (branch_sel_i[s] & {$bits(select) {state_hot_i[s]}});
    end
    for (int b = 0; b < NumBranches; b++) begin
      for (int s = 0; s < NUM_STATES; s++) begin
        unique case (branch[b].action)
          ACT_ADVANCE: target_hot[b][s] = branch[b].target == StateW'(s);
          ACT_TRIGGER: target_hot[b][s] = 1'b0;
          default: target_hot[b][s] = s == 0;
        endcase
      end
    end
  end

  // PER-POSITION TERMS
  logic [CondSlots-1:0][SPC-1:0] fire_pad;
  logic [CondSlots-1:0][SPC-1:0] count_hit;
  logic [CondSlots-1:0] count_bound;
  logic [CondSlots-1:0][CondW-1:0] count_cond;
  logic [TimerSlots-1:0][SPC-1:0] timer_within;
  logic [TimerSlots-1:0][SPC-1:0] timer_after;
  logic [TimerSlots-1:0][SPC-1:0] timer_timeout;
  logic [TimerSlots-1:0] timer_bound;

  always_comb begin
    fire_pad = '0;
    count_hit = '0;
    count_bound = '0;
    count_cond = '0;
    timer_within = '0;
    timer_after = '0;
    timer_timeout = '0;
    timer_bound = '0;
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      fire_pad[c] = fire_i[c];
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_bound[k] = |(state_hot_i & NUM_STATES'(1 << counter_cfg_i[k].state));
      count_cond[k]  = counter_cfg_i[k].cond;
      for (int p = 0; p < SPC; p++) begin
        count_hit[k][p] = count_fire_i[k][p] && (count_prefix_i[k][p] == count_left_i[k]);
      end
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_bound[t] = |(state_hot_i & NUM_STATES'(1 << timer_cfg_i[t].state));
      for (int p = 0; p < SPC; p++) begin
        timer_within[t][p] = !timer_passed_i[t] && !(timer_here_i[t] && PosW'(p) >= timer_pos_i[t]);
        timer_after[t][p] = timer_passed_i[t] || (timer_here_i[t] && PosW'(p) >= timer_pos_i[t]);
        timer_timeout[t][p] = timer_here_i[t] && PosW'(p) == timer_pos_i[t];
      end
    end
  end

  // BRANCH SATISFACTION
  // The operands are picked by one-hot selects, so that no binary field of the configuration
  // steers a mux over every position.
  logic [NumBranches-1:0][SPC-1:0] take;

  always_comb begin
    for (int b = 0; b < NumBranches; b++) begin
      logic [SPC-1:0] window_ok;
      logic [SPC-1:0] cond_ok;
      window_ok = {SPC{select[b].no_window}};
      for (int t = 0; t < NUM_TIMERS; t++) begin
        window_ok = window_ok | (timer_within[t] & {SPC{select[b].window_in[t] && timer_bound[t]}})
            | (timer_after[t] & {SPC{select[b].window_after[t] && timer_bound[t]}});
      end
      cond_ok = '0;
      for (int c = 0; c < NUM_CONDITIONS; c++) begin
        cond_ok = cond_ok | (fire_pad[c] & {SPC{select[b].cond[c]}});
      end
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        cond_ok = cond_ok | (count_hit[k] & {SPC{select[b].counter[k] && count_bound[k]}});
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        cond_ok = cond_ok | (timer_timeout[t] & {SPC{select[b].timeout[t] && timer_bound[t]}});
      end
      take[b] = window_ok & cond_ok;
    end
  end

  // FIRST POSITION, LOWEST BRANCH
  // A prefix OR finds the first position, so no chain runs through the positions.
  function automatic logic [SPC-1:0] first_set(input logic [SPC-1:0] bits);
    logic [SPC-1:0] seen;
    seen = bits;
    for (int shift = 1; shift < SPC; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    first_set = bits & ~(seen << 1);
  endfunction

  // The lowest taking branch and its results are formed for every position beside the
  // prefix OR, so only one AND-OR level follows the first position.
  logic [SPC-1:0] any_take;
  logic [NumBranches-1:0][SPC-1:0] lowest;  // lowest branch that takes at the position
  logic [NumBranches-1:0] chosen;
  logic [SPC-1:0] trigger_at;
  logic [NUM_STATES-1:0][SPC-1:0] next_at;
  logic [SPC-1:0] src_timer_at;
  logic [CondW-1:0][SPC-1:0] src_index_at;

  always_comb begin
    any_take = '0;
    for (int b = 0; b < NumBranches; b++) begin
      lowest[b] = take[b] & ~any_take;
      any_take  = any_take | take[b];
    end

    trigger_at = '0;
    next_at = '0;
    src_timer_at = '0;
    src_index_at = '0;
    for (int b = 0; b < NumBranches; b++) begin
      logic [CondW-1:0] index;
      index = (branch[b].kind == BR_COUNTER) ? count_cond[branch[b].index] : branch[b].index;
      trigger_at = trigger_at | (lowest[b] & {SPC{branch[b].action == ACT_TRIGGER}});
      for (int n = 0; n < NUM_STATES; n++) begin
        next_at[n] = next_at[n] | (lowest[b] & {SPC{target_hot[b][n]}});
      end
      src_timer_at = src_timer_at | (lowest[b] & {SPC{branch[b].kind == BR_TIMEOUT}});
      for (int j = 0; j < CondW; j++) begin
        src_index_at[j] = src_index_at[j] | (lowest[b] & {SPC{index[j]}});
      end
    end

    at_o = first_set(any_take);
    valid_o = |any_take;
    for (int b = 0; b < NumBranches; b++) begin
      chosen[b] = |(lowest[b] & at_o);
    end
    trigger_o = |(trigger_at & at_o);
    for (int n = 0; n < NUM_STATES; n++) begin
      next_hot_o[n] = |(next_at[n] & at_o);
    end
    src_timer_o = |(src_timer_at & at_o);
    for (int j = 0; j < CondW; j++) begin
      src_index_o[j] = |(src_index_at[j] & at_o);
    end
  end

  `LVT_ASSERT(FirstStepIsTaken, valid_o |-> $onehot(at_o) && $onehot(chosen))
  `LVT_ASSERT(NoStepWithoutTake, !valid_o |-> take == '0)

endmodule
