// Counter, timer and holdoff registers of the sequencer, with their small per-position values.
module lvt_seq_count
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned SPC = 16,
    localparam int unsigned CntW = $clog2(SPC + 2),
    localparam int unsigned EntryPosW = PosW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i,
    input timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i,
    // The holdoff condition picks the fire map in stage A, so its bits are unused here.
    /* verilator lint_off UNUSEDSIGNAL */
    input holdoff_cfg_t holdoff_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_COUNTERS-1:0][SPC-1:0][CntW-1:0] count_prefix_i,
    input logic [SPC-1:0][CntW-1:0] hold_prefix_i,

    input logic [SPC-1:0] hold_fire_i,
    input logic hold_by_events_i,

    // Loop
    input logic run_word_i,
    input logic hold_word_i,
    input logic fresh_i,
    input logic rearm_i,
    input logic [PosW-1:0] trig_pos_i,
    input logic [SeqSteps:0][SPC-1:0] chain_at_i,
    input logic [SeqSteps:0] chain_advance_i,
    input logic [SeqSteps:0] chain_trigger_i,

    // Loop inputs, from registers
    output logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_o,
    output logic [NUM_TIMERS-1:0] timer_passed_o,
    output logic [NUM_TIMERS-1:0] timer_here_o,
    output logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_o,
    output logic hold_exit_o,
    output logic [PosW-1:0] hold_exit_pos_o,
    output logic [SPC-1:0] hold_exit_hot_o,

    // Values at the start of the word, for the self-test
    output logic [NUM_COUNTERS-1:0][LimitW-1:0] count_now_o,
    output logic [NUM_TIMERS-1:0][TimeW-1:0] timer_now_o,
    output logic [TimeW-1:0] hold_now_o,
    output logic [LimitW-1:0] hold_events_now_o
);

  `include "lvt_assert.svh"

  localparam logic [CntW-1:0] LeftNone = CntW'(SPC + 1);
  localparam logic [TimeW-1:0] SpcTime = TimeW'(SPC);

  // The wide values are kept as a base and a small pending term, and the pending term is
  // folded in during the next word. This keeps the 25-bit and 40-bit arithmetic off the loop.
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_base_q, count_base_d;  // remaining = base - sub
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_sub_q, count_sub_d;
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_q, count_left_d;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_rem_q, timer_rem_d;  // samples to the timeout = rem + add
  logic [NUM_TIMERS-1:0][EntryPosW-1:0] timer_add_q, timer_add_d;
  logic [NUM_TIMERS-1:0] timer_passed_q, timer_passed_d;
  logic [NUM_TIMERS-1:0] timer_here_q, timer_here_d;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_q, timer_pos_d;
  logic [TimeW-1:0] hold_rem_q, hold_rem_d;
  logic [PosW-1:0] hold_add_q, hold_add_d;
  logic hold_passed_q, hold_passed_d;
  logic hold_here_q, hold_here_d;
  logic [PosW-1:0] hold_pos_q, hold_pos_d;
  logic [LimitW-1:0] hold_events_q, hold_events_d;  // remaining = events - sub
  logic [CntW-1:0] hold_sub_q, hold_sub_d;
  logic [CntW-1:0] hold_left_q, hold_left_d;

  logic hold_exit;
  logic [PosW-1:0] hold_exit_pos;
  logic [SPC-1:0] hold_exit_hot;

  // HOLDOFF EXIT
  // With event holdoff the N-th event at q allows the exit from q + 1, and the time floor
  // (trigger + SPC) is kept in the holdoff timer. An N-th event on the last position exits
  // at sample 0 of the next word through hold_left_q == 0.

  always_comb begin
    logic event_ok;
    logic [EntryPosW-1:0] event_pos;
    logic event_hit;
    logic floor_ok;
    logic [PosW-1:0] floor_pos;

    event_ok  = hold_left_q == '0;
    event_pos = '0;
    for (int p = 0; p < SPC - 1; p++) begin
      event_hit = hold_fire_i[p] && (hold_prefix_i[p] == hold_left_q) && (hold_left_q != '0);
      event_ok  = event_ok || event_hit;
      event_pos = event_pos | (EntryPosW'(p + 1) & {EntryPosW{event_hit}});
    end
    floor_ok  = hold_passed_q || hold_here_q;
    floor_pos = hold_passed_q ? '0 : hold_pos_q;

    if (hold_by_events_i) begin
      hold_exit = event_ok && floor_ok;
      hold_exit_pos = (event_pos > EntryPosW'(floor_pos)) ? event_pos[PosW-1:0] : floor_pos;
    end else begin
      hold_exit = hold_here_q;
      hold_exit_pos = hold_pos_q;
    end
    for (int p = 0; p < SPC; p++) begin
      hold_exit_hot[p] = hold_exit_pos == PosW'(p);
    end
  end

  // SMALL VALUES FOR EVERY ENTRY OR TRIGGER POSITION

  function automatic logic [CntW-1:0] saturate_left(input logic [LimitW-1:0] remaining);
    saturate_left = (remaining > LimitW'(SPC)) ? LeftNone : CntW'(remaining);
  endfunction

  function automatic logic [LimitW-1:0] subtract_floor(input logic [LimitW-1:0] value,
                                                       input logic [CntW-1:0] amount);
    subtract_floor = (value > LimitW'(amount)) ? value - LimitW'(amount) : '0;
  endfunction

  // Left count of limit - amount without a wide subtractor: a limit above 2 * SPC + 1 always
  // leaves more than SPC.
  localparam int unsigned SmallW = CntW + 2;

  function automatic logic [CntW-1:0] left_after(input logic [LimitW-1:0] limit,
                                                 input logic [CntW-1:0] amount);
    logic [SmallW-1:0] low_limit;
    logic [SmallW-1:0] diff;
    low_limit = SmallW'(limit);
    diff = low_limit - SmallW'(amount);
    if (limit > LimitW'(2 * SPC + 1)) begin
      left_after = LeftNone;
    end else if (low_limit <= SmallW'(amount)) begin
      left_after = '0;
    end else if (diff > SmallW'(SPC)) begin
      left_after = LeftNone;
    end else begin
      left_after = CntW'(diff);
    end
  endfunction

  logic [NUM_COUNTERS-1:0][CntW-1:0] count_total;
  logic [NUM_COUNTERS-1:0][SPC:0][CntW-1:0] count_suffix;  // firings at and after the entry
  logic [NUM_COUNTERS-1:0][SPC:0][CntW-1:0] count_entry_left;
  logic [CntW-1:0] hold_total;
  logic [SPC-1:0][CntW-1:0] hold_after;  // firings after the trigger position
  logic [SPC-1:0][CntW-1:0] hold_trig_left;

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_total[k] = count_prefix_i[k][SPC-1];
      for (int e = 0; e <= SPC; e++) begin
        if (e == 0) begin
          count_suffix[k][e] = count_total[k];
        end else begin
          count_suffix[k][e] = count_total[k] - count_prefix_i[k][e-1];
        end
        count_entry_left[k][e] = left_after(counter_cfg_i[k].limit, count_suffix[k][e]);
      end
    end
    hold_total = hold_prefix_i[SPC-1];
    for (int p = 0; p < SPC; p++) begin
      hold_after[p] = hold_total - hold_prefix_i[p];
      hold_trig_left[p] = left_after(holdoff_cfg_i.events, hold_after[p]);
    end
  end

  // Timer and holdoff lengths less one word
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_start;
  logic [NUM_TIMERS-1:0][SPC:0] timer_entry_here;
  logic [NUM_TIMERS-1:0][SPC:0][PosW-1:0] timer_entry_pos;
  logic [TimeW-1:0] hold_start;
  logic [SPC-1:0] hold_trig_here;
  logic [SPC-1:0][PosW-1:0] hold_trig_pos;

  always_comb begin
    logic [EntryPosW:0] sum;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_start[t] = timer_cfg_i[t].length - SpcTime;
      for (int e = 0; e <= SPC; e++) begin
        sum = (EntryPosW + 1)'(timer_start[t]) + (EntryPosW + 1)'(e);
        timer_entry_here[t][e] = (timer_start[t] < SpcTime) && (sum < (EntryPosW + 1)'(SPC));
        timer_entry_pos[t][e] = PosW'(sum);
      end
    end
    hold_start = (holdoff_cfg_i.by_events ? SpcTime : holdoff_cfg_i.length) - SpcTime;
    for (int p = 0; p < SPC; p++) begin
      sum = (EntryPosW + 1)'(hold_start) + (EntryPosW + 1)'(p);
      hold_trig_here[p] = (hold_start < SpcTime) && (sum < (EntryPosW + 1)'(SPC));
      hold_trig_pos[p] = PosW'(sum);
    end
  end

  // Carried values, from registers only
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_now;  // remaining at the start of the word
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_carry_left;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_now;  // samples from the word start to the timeout
  logic [NUM_TIMERS-1:0] timer_carry_passed;
  logic [NUM_TIMERS-1:0] timer_carry_here;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_carry_pos;
  logic [TimeW-1:0] hold_now;
  logic hold_carry_passed;
  logic hold_carry_here;
  logic [PosW-1:0] hold_carry_pos;
  logic [LimitW-1:0] hold_events_now;
  logic [CntW-1:0] hold_carry_left;

  always_comb begin
    logic [TimeW-1:0] next_rem;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_now[k] = subtract_floor(count_base_q[k], count_sub_q[k]);
      count_carry_left[k] = saturate_left(subtract_floor(count_now[k], count_total[k]));
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_now[t] = timer_rem_q[t] + TimeW'(timer_add_q[t]);
      next_rem = timer_now[t] - SpcTime;
      timer_carry_passed[t] = timer_passed_q[t] || (timer_now[t] < SpcTime);
      timer_carry_here[t] = !timer_carry_passed[t] && (next_rem < SpcTime);
      timer_carry_pos[t] = PosW'(next_rem);
    end
    hold_now = hold_rem_q + TimeW'(hold_add_q);
    next_rem = hold_now - SpcTime;
    hold_carry_passed = hold_passed_q || (hold_now < SpcTime);
    hold_carry_here = !hold_carry_passed && (next_rem < SpcTime);
    hold_carry_pos = PosW'(next_rem);
    hold_events_now = subtract_floor(hold_events_q, hold_sub_q);
    hold_carry_left = saturate_left(subtract_floor(hold_events_now, hold_total));
  end

  // Small values at the final entry and trigger positions
  // Every step picks the values of its own entry position beside the next lookup, and the
  // advance flags then choose among them, latest step last. Only one mux level stays behind
  // the last lookup.
  typedef struct packed {
    logic [EntryPosW-1:0]              entry_pos;
    logic [NUM_COUNTERS-1:0][CntW-1:0] count_sub;
    logic [NUM_COUNTERS-1:0][CntW-1:0] count_left;
    logic [NUM_TIMERS-1:0]             timer_here;
    logic [NUM_TIMERS-1:0][PosW-1:0]   timer_pos;
  } entry_small_t;

  typedef struct packed {
    logic [CntW-1:0] sub;
    logic            here;
    logic [PosW-1:0] pos;
    logic [CntW-1:0] left;
  } hold_small_t;

  function automatic entry_small_t pick_entry(input logic [SPC:0] hot);
    pick_entry = '0;
    for (int e = 0; e <= SPC; e++) begin
      pick_entry.entry_pos = pick_entry.entry_pos | (EntryPosW'(e) & {EntryPosW{hot[e]}});
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        pick_entry.count_sub[k] = pick_entry.count_sub[k] | (count_suffix[k][e] & {CntW{hot[e]}});
        pick_entry.count_left[k] = pick_entry.count_left[k]
            | (count_entry_left[k][e] & {CntW{hot[e]}});
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        pick_entry.timer_here[t] = pick_entry.timer_here[t] | (timer_entry_here[t][e] & hot[e]);
        pick_entry.timer_pos[t] = pick_entry.timer_pos[t]
            | (timer_entry_pos[t][e] & {PosW{hot[e]}});
      end
    end
  endfunction

  function automatic hold_small_t pick_hold(input logic [SPC-1:0] hot);
    pick_hold = '0;
    for (int p = 0; p < SPC; p++) begin
      pick_hold.sub  = pick_hold.sub | (hold_after[p] & {CntW{hot[p]}});
      pick_hold.here = pick_hold.here | (hold_trig_here[p] & hot[p]);
      pick_hold.pos  = pick_hold.pos | (hold_trig_pos[p] & {PosW{hot[p]}});
      pick_hold.left = pick_hold.left | (hold_trig_left[p] & {CntW{hot[p]}});
    end
  endfunction

  entry_small_t [SeqSteps:0] step_entry;
  hold_small_t [SeqSteps:0] step_hold;
  entry_small_t entry_small;
  hold_small_t trig_hold;
  logic entry_based;

  for (genvar i = 0; i <= SeqSteps; i++) begin : g_pick
    assign step_entry[i] = pick_entry({chain_at_i[i], 1'b0});
    assign step_hold[i]  = pick_hold(chain_at_i[i]);
  end

  always_comb begin
    entry_based = fresh_i || rearm_i;
    entry_small = pick_entry(rearm_i ? {1'b0, hold_exit_hot} : (SPC + 1)'(1));
    trig_hold   = '0;
    for (int i = 0; i < SeqSteps; i++) begin
      if (chain_advance_i[i]) begin
        entry_based = 1'b1;
        entry_small = step_entry[i];
      end
      trig_hold = trig_hold | (step_hold[i] & {$bits(hold_small_t) {chain_trigger_i[i]}});
    end
  end


  // REGISTER UPDATE
  // The late loop results only steer the last mux of each register.
  always_comb begin
    count_base_d = count_base_q;
    count_sub_d = count_sub_q;
    count_left_d = count_left_q;
    timer_rem_d = timer_rem_q;
    timer_add_d = timer_add_q;
    timer_passed_d = timer_passed_q;
    timer_here_d = timer_here_q;
    timer_pos_d = timer_pos_q;

    // Counters and timers follow the state that holds at the end of the word
    if (run_word_i) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (entry_based) begin
          count_base_d[k] = counter_cfg_i[k].limit;
          count_sub_d[k]  = entry_small.count_sub[k];
          count_left_d[k] = entry_small.count_left[k];
        end else begin
          count_base_d[k] = count_now[k];
          count_sub_d[k]  = count_total[k];
          count_left_d[k] = count_carry_left[k];
        end
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (entry_based) begin
          timer_rem_d[t] = timer_start[t];
          timer_add_d[t] = entry_small.entry_pos;
          timer_passed_d[t] = 1'b0;
          timer_here_d[t] = entry_small.timer_here[t];
          timer_pos_d[t] = entry_small.timer_pos[t];
        end else begin
          timer_rem_d[t] = timer_now[t] - SpcTime;
          timer_add_d[t] = '0;
          timer_passed_d[t] = timer_carry_passed[t];
          timer_here_d[t] = timer_carry_here[t];
          timer_pos_d[t] = timer_carry_pos[t];
        end
      end
    end
  end

  always_comb begin
    hold_rem_d = hold_rem_q;
    hold_add_d = hold_add_q;
    hold_passed_d = hold_passed_q;
    hold_here_d = hold_here_q;
    hold_pos_d = hold_pos_q;
    hold_events_d = hold_events_q;
    hold_sub_d = hold_sub_q;
    hold_left_d = hold_left_q;
    if (hold_word_i) begin
      hold_rem_d = hold_now - SpcTime;
      hold_add_d = '0;
      hold_passed_d = hold_carry_passed;
      hold_here_d = hold_carry_here;
      hold_pos_d = hold_carry_pos;
      hold_events_d = hold_events_now;
      hold_sub_d = hold_total;
      hold_left_d = hold_carry_left;
    end else if (run_word_i) begin
      hold_rem_d = hold_start;
      hold_add_d = trig_pos_i;
      hold_passed_d = 1'b0;
      hold_events_d = holdoff_cfg_i.events;
      hold_sub_d = trig_hold.sub;
      hold_here_d = trig_hold.here;
      hold_pos_d = trig_hold.pos;
      hold_left_d = trig_hold.left;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_base_q <= '0;
      count_sub_q <= '0;
      count_left_q <= '0;
      timer_rem_q <= '0;
      timer_add_q <= '0;
      timer_passed_q <= '0;
      timer_here_q <= '0;
      timer_pos_q <= '0;
      hold_rem_q <= '0;
      hold_add_q <= '0;
      hold_passed_q <= 1'b0;
      hold_here_q <= 1'b0;
      hold_pos_q <= '0;
      hold_events_q <= '0;
      hold_sub_q <= '0;
      hold_left_q <= '0;
    end else begin
      count_base_q <= count_base_d;
      count_sub_q <= count_sub_d;
      count_left_q <= count_left_d;
      timer_rem_q <= timer_rem_d;
      timer_add_q <= timer_add_d;
      timer_passed_q <= timer_passed_d;
      timer_here_q <= timer_here_d;
      timer_pos_q <= timer_pos_d;
      hold_rem_q <= hold_rem_d;
      hold_add_q <= hold_add_d;
      hold_passed_q <= hold_passed_d;
      hold_here_q <= hold_here_d;
      hold_pos_q <= hold_pos_d;
      hold_events_q <= hold_events_d;
      hold_sub_q <= hold_sub_d;
      hold_left_q <= hold_left_d;
    end
  end

  // OUTPUTS
  assign count_left_o = count_left_q;
  assign timer_passed_o = timer_passed_q;
  assign timer_here_o = timer_here_q;
  assign timer_pos_o = timer_pos_q;
  assign hold_exit_o = hold_exit;
  assign hold_exit_pos_o = hold_exit_pos;
  assign hold_exit_hot_o = hold_exit_hot;
  assign count_now_o = count_now;
  assign timer_now_o = timer_now;
  assign hold_now_o = hold_now;
  assign hold_events_now_o = hold_events_now;

  // ASSERTIONS
  `LVT_ASSERT(OneTriggerPick, $onehot0(chain_trigger_i[SeqSteps-1:0]))

endmodule
