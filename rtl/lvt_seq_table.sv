// First taken branch of every sequencer state for every entry position in one word.
module lvt_seq_table
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned SPC = 16,
    localparam int unsigned CntW = $clog2(SPC + 2),
    localparam int unsigned EntryPosW = PosW + 1,
    localparam int unsigned EntryW = 1 + EntryPosW + 1 + StateW + CondW
) (
    input logic clk_i,
    input logic rst_ni,
    input branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_i,
    input counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i,
    input timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,
    input logic [NUM_COUNTERS-1:0][SPC-1:0] count_fire_i,  // fire map of the counter's condition
    input logic [NUM_COUNTERS-1:0][SPC-1:0][CntW-1:0] count_prefix_i,  // firings in [0, p]
    output logic [NUM_STATES-1:0][SPC-1:0][EntryW-1:0] entry_o
);

  `include "lvt_assert.svh"

  localparam int unsigned CondSlots = 2 ** CondW;
  localparam int unsigned TimerSlots = 2;

  typedef struct packed {
    logic                 valid;
    logic [EntryPosW-1:0] after;     // position after the branch, where the next state starts
    logic                 trigger;
    logic [StateW-1:0]    next;
    logic [CondW-1:0]     src_cond;
  } entry_t;

  // PADDED VIEWS
  logic [CondSlots-1:0][SPC-1:0] fire_pad;
  logic [CondSlots-1:0][StateW-1:0] counter_state_pad;
  logic [CondSlots-1:0] counter_valid_pad;
  logic [CondSlots-1:0][CondW-1:0] counter_cond_pad;
  logic [NUM_COUNTERS-1:0] limit_fits;
  logic [NUM_COUNTERS-1:0][CntW-1:0] limit_small;
  logic [TimerSlots-1:0][StateW-1:0] timer_state_pad;
  logic [TimerSlots-1:0] timer_valid_pad;

  always_comb begin
    fire_pad = '0;
    counter_state_pad = '0;
    counter_valid_pad = '0;
    counter_cond_pad = '0;
    timer_state_pad = '0;
    timer_valid_pad = '0;
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      fire_pad[c] = fire_i[c];
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_state_pad[k] = counter_cfg_i[k].state;
      counter_valid_pad[k] = 1'b1;
      counter_cond_pad[k] = counter_cfg_i[k].cond;
      limit_fits[k] = counter_cfg_i[k].limit <= LimitW'(SPC);
      limit_small[k] = CntW'(counter_cfg_i[k].limit);
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_state_pad[t] = timer_cfg_i[t].state;
      timer_valid_pad[t] = 1'b1;
    end
  end

  // COUNTER HITS PER ENTRY POSITION
  // A counter entered at r reaches its limit at the firing p with count(r..p) == limit.
  logic [NUM_COUNTERS-1:0][SPC-1:0][SPC-1:0] hit;  // [counter][entry][position]

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_hit_counter
    for (genvar r = 0; r < SPC; r++) begin : g_hit_entry
      logic [CntW:0] target;

      if (r == 0) begin : g_first
        assign target = (CntW + 1)'(limit_small[k]);
      end else begin : g_later
        assign target = (CntW + 1)'(limit_small[k]) + (CntW + 1)'(count_prefix_i[k][r-1]);
      end

      for (genvar p = 0; p < SPC; p++) begin : g_hit_pos
        if (p < r) begin : g_before
          assign hit[k][r][p] = 1'b0;
        end else begin : g_after
          assign hit[k][r][p] = limit_fits[k] && count_fire_i[k][p]
              && ((CntW + 1)'(count_prefix_i[k][p]) == target);
        end
      end
    end
  end

  logic [CondSlots-1:0][SPC-1:0][SPC-1:0] hit_pad;

  always_comb begin
    hit_pad = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      hit_pad[k] = hit[k];
    end
  end

  // FIRST TAKEN BRANCH
  // Inside the entry word a timer never reaches its timeout, so WITHIN holds and AFTER and
  // TIMEOUT never do. The first position is found with a prefix OR rather than a position chain.
  entry_t [NUM_STATES-1:0][SPC-1:0] entry;

  function automatic logic [SPC-1:0] first_set(input logic [SPC-1:0] bits);
    logic [SPC-1:0] seen;
    seen = bits;
    for (int shift = 1; shift < SPC; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    first_set = bits & ~(seen << 1);
  endfunction

  // The table holds p + 1 so that the loop chains lookups without an adder.
  function automatic logic [EntryPosW-1:0] encode_after(input logic [SPC-1:0] one_hot);
    encode_after = '0;
    for (int p = 0; p < SPC; p++) begin
      if (one_hot[p]) encode_after = encode_after | EntryPosW'(p + 1);
    end
  endfunction

  for (genvar s = 0; s < NUM_STATES; s++) begin : g_state
    logic [NumBranches-1:0] branch_static;
    logic [NumBranches-1:0] branch_counter;
    logic [NumBranches-1:0][SPC-1:0] branch_fire;

    always_comb begin
      for (int b = 0; b < NumBranches; b++) begin
        logic [0:0] timer;
        logic [CondW-1:0] index;
        logic window_ok;
        timer = branch_cfg_i[s][b].window_timer;
        index = branch_cfg_i[s][b].index;
        unique case (branch_cfg_i[s][b].window)
          WIN_NONE: window_ok = 1'b1;
          WIN_WITHIN: window_ok = timer_valid_pad[timer] && (timer_state_pad[timer] == StateW'(s));
          default: window_ok = 1'b0;
        endcase
        branch_static[b] = branch_cfg_i[s][b].enable && window_ok
            && (branch_cfg_i[s][b].kind inside {BR_COND, BR_COUNTER});
        branch_counter[b] = (branch_cfg_i[s][b].kind == BR_COUNTER) && counter_valid_pad[index]
            && (counter_state_pad[index] == StateW'(s));
        branch_fire[b] = (branch_cfg_i[s][b].kind == BR_COND) ? fire_pad[index] : '0;
      end
    end

    for (genvar r = 0; r < SPC; r++) begin : g_entry
      localparam logic [SPC-1:0] FromEntry = ~SPC'(0) << r;
      logic [NumBranches-1:0][SPC-1:0] take;
      logic [SPC-1:0] any_take;
      logic [SPC-1:0] first;
      logic [NumBranches-1:0] hit_first;
      logic [NumBranches-1:0] chosen;
      entry_t result;

      always_comb begin
        any_take = '0;
        for (int b = 0; b < NumBranches; b++) begin
          take[b] = branch_static[b] ? (branch_fire[b]
              | (branch_counter[b] ? hit_pad[branch_cfg_i[s][b].index][r] : '0)) & FromEntry : '0;
          any_take = any_take | take[b];
        end
        first = first_set(any_take);
        for (int b = 0; b < NumBranches; b++) begin
          hit_first[b] = |(take[b] & first);
        end
        chosen = hit_first & ~(hit_first - 1'b1);

        result = '0;
        result.valid = |any_take;
        result.after = encode_after(first);
        for (int b = 0; b < NumBranches; b++) begin
          if (chosen[b]) begin
            result.trigger = branch_cfg_i[s][b].action == ACT_TRIGGER;
            result.next = (branch_cfg_i[s][b].action == ACT_ADVANCE) ?
                branch_cfg_i[s][b].target : '0;
            result.src_cond = (branch_cfg_i[s][b].kind == BR_COUNTER) ?
                counter_cond_pad[branch_cfg_i[s][b].index] : branch_cfg_i[s][b].index;
          end
        end
      end

      assign entry[s][r] = result;
    end
  end

  assign entry_o = entry;

  // An entry never points before its entry position
  logic [NUM_STATES-1:0] entry_order_ok;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      entry_order_ok[s] = 1'b1;
      for (int r = 0; r < SPC; r++) begin
        if (entry[s][r].valid && (entry[s][r].after <= EntryPosW'(r))) entry_order_ok[s] = 1'b0;
      end
    end
  end

  `LVT_ASSERT(EntryNotBeforeEntryPos, &entry_order_ok)

endmodule
