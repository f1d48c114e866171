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
    localparam int unsigned TargetW = (StateW > CondW) ? StateW : CondW,
    localparam int unsigned EntryW = 1 + PosW + 1 + TargetW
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

  // A trigger entry carries its source condition in the target field, because only an
  // advance needs the next state.
  typedef struct packed {
    logic               valid;
    logic [PosW-1:0]    pos;
    logic               trigger;
    logic [TargetW-1:0] target;
  } entry_t;

  // PADDED VIEWS
  logic [CondSlots-1:0][SPC-1:0] fire_pad;
  logic [CondSlots-1:0][StateW-1:0] counter_state_pad;
  logic [CondSlots-1:0][CondW-1:0] counter_cond_pad;
  logic [NUM_COUNTERS-1:0] limit_fits;
  logic [NUM_COUNTERS-1:0][CntW-1:0] limit_small;
  logic [TimerSlots-1:0][StateW-1:0] timer_state_pad;
  logic [TimerSlots-1:0] timer_valid_pad;

  always_comb begin
    fire_pad = '0;
    counter_state_pad = '0;
    counter_cond_pad = '0;
    timer_state_pad = '0;
    timer_valid_pad = '0;
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      fire_pad[c] = fire_i[c];
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_state_pad[k] = counter_cfg_i[k].state;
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
  // A counter entered at r reaches its limit at the firing p with count(r..p) == limit, so
  // each entry position has at most one hit.
  logic [NUM_COUNTERS-1:0][SPC-1:0][SPC-1:0] hit;  // [counter][entry][position]
  logic [NUM_COUNTERS-1:0][SPC-1:0] hit_valid;
  logic [NUM_COUNTERS-1:0][SPC-1:0][PosW-1:0] hit_pos;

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

      always_comb begin
        hit_pos[k][r] = '0;
        for (int p = 0; p < SPC; p++) begin
          hit_pos[k][r] = hit_pos[k][r] | (PosW'(p) & {PosW{hit[k][r][p]}});
        end
      end

      assign hit_valid[k][r] = |hit[k][r];
    end
  end

  // FIRST TAKEN BRANCH
  // Inside the entry word a timer never reaches its timeout, so WITHIN holds and AFTER and
  // TIMEOUT never do. Condition branches are merged per state before the entry positions
  // fan out, and counter hits join per counter, so the per-entry work stays one 16-bit map.
  entry_t [NUM_STATES-1:0][SPC-1:0] entry;

  function automatic logic [SPC-1:0] first_set(input logic [SPC-1:0] bits);
    logic [SPC-1:0] seen;
    seen = bits;
    for (int shift = 1; shift < SPC; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    first_set = bits & ~(seen << 1);
  endfunction

  for (genvar s = 0; s < NUM_STATES; s++) begin : g_state
    logic [NumBranches-1:0][SPC-1:0] cond_fire;  // condition branches only
    logic [NUM_COUNTERS-1:0][NumBranches-1:0] counter_use;  // branches that count on k
    logic [NUM_COUNTERS-1:0] counter_any;
    logic [SPC-1:0] cond_any;
    logic [NumBranches-1:0][TargetW-1:0] branch_target;

    always_comb begin
      cond_any = '0;
      counter_use = '0;
      for (int b = 0; b < NumBranches; b++) begin
        logic [0:0] timer;
        logic [CondW-1:0] index;
        logic usable;
        timer = branch_cfg_i[s][b].window_timer;
        index = branch_cfg_i[s][b].index;
        unique case (branch_cfg_i[s][b].window)
          WIN_NONE: usable = branch_cfg_i[s][b].enable;
          WIN_WITHIN:
          usable = branch_cfg_i[s][b].enable && timer_valid_pad[timer]
              && (timer_state_pad[timer] == StateW'(s));
          default: usable = 1'b0;
        endcase
        cond_fire[b] = (usable && (branch_cfg_i[s][b].kind == BR_COND)) ? fire_pad[index] : '0;
        cond_any = cond_any | cond_fire[b];
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          counter_use[k][b] = usable && (branch_cfg_i[s][b].kind == BR_COUNTER)
              && (index == CondW'(k)) && (counter_state_pad[k] == StateW'(s));
        end
        unique case (branch_cfg_i[s][b].action)
          ACT_TRIGGER:
          branch_target[b] = (branch_cfg_i[s][b].kind == BR_COUNTER) ?
              TargetW'(counter_cond_pad[index]) : TargetW'(index);
          ACT_ADVANCE: branch_target[b] = TargetW'(branch_cfg_i[s][b].target);
          default: branch_target[b] = '0;
        endcase
      end
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        counter_any[k] = |counter_use[k];
      end
    end

    for (genvar r = 0; r < SPC; r++) begin : g_entry
      localparam logic [SPC-1:0] FromEntry = ~SPC'(0) << r;
      logic [SPC-1:0] any_take;
      logic [SPC-1:0] first;
      logic [PosW-1:0] first_pos;
      logic [NumBranches-1:0] branch_here;
      logic counter_here;
      logic [NumBranches-1:0] chosen;
      entry_t result;

      always_comb begin
        any_take = cond_any & FromEntry;
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          any_take = any_take | (hit[k][r] & {SPC{counter_any[k]}});
        end
        first = first_set(any_take);
        first_pos = '0;
        for (int p = 0; p < SPC; p++) begin
          first_pos = first_pos | (PosW'(p) & {PosW{first[p]}});
        end

        for (int b = 0; b < NumBranches; b++) begin
          branch_here[b] = |(cond_fire[b] & first);
        end
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          counter_here = counter_any[k] && hit_valid[k][r] && (hit_pos[k][r] == first_pos);
          branch_here  = branch_here | (counter_use[k] & {NumBranches{counter_here}});
        end
        chosen = branch_here & ~(branch_here - 1'b1);

        result = '0;
        result.valid = |any_take;
        result.pos = first_pos;
        for (int b = 0; b < NumBranches; b++) begin
          result.trigger = result.trigger
              | (chosen[b] && (branch_cfg_i[s][b].action == ACT_TRIGGER));
          result.target = result.target | (branch_target[b] & {TargetW{chosen[b]}});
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
        if (entry[s][r].valid && (entry[s][r].pos < PosW'(r))) entry_order_ok[s] = 1'b0;
      end
    end
  end

  `LVT_ASSERT(EntryNotBeforeEntryPos, &entry_order_ok)

endmodule
