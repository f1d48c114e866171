// Self-test observation points of the sequencer, folded to the record MISR width.
module lvt_seq_observe
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned SPC = 16,
    parameter int unsigned FOLD_W = 96,
    localparam int unsigned EntryW = 9
) (
    input logic clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_i,  // session running, the points load

    // Loop steps, cycle 10
    input logic [SeqSteps-1:0][SPC-1:0] step_at_i,
    input logic [SeqSteps-1:0][NUM_STATES-1:0] step_next_i,
    input logic [SeqSteps-1:0] step_trigger_i,

    // First-branch table, cycle 10
    input logic [NUM_STATES-1:0][SPC-1:0][EntryW-1:0] table_i,

    // Sequencer state at the start of the word, cycle 10
    input arm_state_e arm_i,
    input logic fresh_i,
    input logic [NUM_STATES-1:0] state_hot_i,
    input logic [NUM_COUNTERS-1:0][StateW-1:0] counter_state_i,
    input logic [NUM_TIMERS-1:0][StateW-1:0] timer_state_i,
    input logic hold_by_events_i,
    input logic [NUM_COUNTERS-1:0][LimitW-1:0] count_now_i,
    input logic [NUM_TIMERS-1:0][TimeW-1:0] timer_now_i,
    input logic [TimeW-1:0] hold_now_i,
    input logic [LimitW-1:0] hold_events_now_i,

    // Condition outputs, cycle 10
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_i,
    input field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_i,

    output logic [FOLD_W-1:0] fold_o  // cycle 11
);

  `include "lvt_assert.svh"

  // VECTOR LAYOUT
  localparam int unsigned StepW = SPC + NUM_STATES + 1;
  localparam int unsigned StepsW = SeqSteps * StepW;
  localparam int unsigned TableW = NUM_STATES * SPC * EntryW;
  localparam int unsigned CountW = NUM_COUNTERS * LimitW;
  localparam int unsigned TimersW = NUM_TIMERS * TimeW;
  localparam int unsigned TableLsb = StepsW;
  localparam int unsigned CountLsb = TableLsb + TableW;
  localparam int unsigned TimerLsb = CountLsb + CountW;
  localparam int unsigned HoldTimeLsb = TimerLsb + TimersW;
  localparam int unsigned HoldEventsLsb = HoldTimeLsb + TimeW;
  localparam int unsigned CondLsb = HoldEventsLsb + LimitW;
  localparam int unsigned CondEntryW = 1 + SourceW + FieldW;
  localparam int unsigned ObsW = CondLsb + NUM_CONDITIONS * SPC * CondEntryW;

  function automatic logic [FOLD_W-1:0] fold(input logic [ObsW-1:0] vector);
    fold = '0;
    for (int unsigned j = 0; j < ObsW; j++) begin
      fold[j%FOLD_W] = fold[j%FOLD_W] ^ vector[j];
    end
  endfunction

  // GATED VALUES
  logic carried;
  logic holding;
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_seen;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_seen;
  logic [TimeW-1:0] hold_time_seen;
  logic [LimitW-1:0] hold_events_seen;

  assign carried = arm_i == ARM_ARMED && !fresh_i;
  assign holding = arm_i == ARM_HOLDOFF;

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic bound;
      bound = 1'b0;
      for (int s = 0; s < NUM_STATES; s++) begin
        bound = bound || (state_hot_i[s] && counter_state_i[k] == StateW'(s));
      end
      count_seen[k] = (carried && bound) ? count_now_i[k] : '0;
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      logic bound;
      bound = 1'b0;
      for (int s = 0; s < NUM_STATES; s++) begin
        bound = bound || (state_hot_i[s] && timer_state_i[t] == StateW'(s));
      end
      timer_seen[t] = (carried && bound) ? timer_now_i[t] : '0;
    end
    hold_time_seen   = holding ? hold_now_i : '0;
    hold_events_seen = (holding && hold_by_events_i) ? hold_events_now_i : '0;
  end

  // REGISTERS
  // The steps are registered before their fold, so that the loop nets see one flop input
  // each and no XOR tree.
  logic [ObsW-1:0] rest;
  logic [ObsW-1:0] steps;
  logic [SeqSteps-1:0][StepW-1:0] step_d;
  logic [SeqSteps-1:0][StepW-1:0] step_q;
  logic [FOLD_W-1:0] rest_q;

  always_comb begin
    for (int i = 0; i < SeqSteps; i++) begin
      step_d[i] = {step_trigger_i[i], step_next_i[i], step_at_i[i]};
    end
    rest = '0;
    rest[TableLsb+:TableW] = table_i;
    rest[CountLsb+:CountW] = count_seen;
    rest[TimerLsb+:TimersW] = timer_seen;
    rest[HoldTimeLsb+:TimeW] = hold_time_seen;
    rest[HoldEventsLsb+:LimitW] = hold_events_seen;
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      for (int p = 0; p < SPC; p++) begin
        rest[CondLsb+(k*SPC+p)*CondEntryW+:CondEntryW] = {
          field_i[k][p], source_i[k][p], fire_i[k][p]
        };
      end
    end
    steps = '0;
    steps[StepsW-1:0] = step_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      rest_q <= '0;
    end else if (test_i) begin
      step_q <= step_d;
      rest_q <= fold(rest);
    end
  end

  assign fold_o = rest_q ^ fold(steps);

  // ASSERTIONS
  `LVT_ASSERT(OneStepPosition, $onehot0(step_at_i[0]))
  `LVT_ASSERT(GatedOutsideSessions, !test_i |=> $stable(rest_q))

endmodule
