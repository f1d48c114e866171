// Properties of lvt_seq at its ports, for the formal harness and for simulation.
module lvt_seq_props
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned SPC = 16,
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       commit_i,
    input logic                                       disarm_i,
    input logic         [        EpochW-1:0]          epoch_i,
    input logic                                       single_shot_i,
    input logic                                       test_i,
    input holdoff_cfg_t                               holdoff_cfg_i,
    input word_tag_t                                  tag_i,
    input logic         [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,
    input word_tag_t                                  tag_o,
    input logic                                       trigger_o,
    input logic         [          PosW-1:0]          trig_pos_o,
    input logic         [        StateW-1:0]          trig_state_o,
    input logic                                       rearm_o,
    input logic         [          PosW-1:0]          rearm_pos_o,
    input arm_state_e                                 arm_state_o,
    input logic         [        StateW-1:0]          state_o
);

  // HISTORY
  logic       started_q;
  word_tag_t  tag_1_q;
  word_tag_t  tag_2_q;
  arm_state_e arm_q;
  logic       commit_q;
  logic       disarm_q;
  logic       single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      tag_1_q <= '0;
      tag_2_q <= '0;
      arm_q <= ARM_DISARMED;
      commit_q <= 1'b0;
      disarm_q <= 1'b0;
      single_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      tag_1_q <= tag_i;
      tag_2_q <= tag_1_q;
      arm_q <= arm_state_o;
      commit_q <= commit_i;
      disarm_q <= disarm_i;
      single_q <= single_shot_i && !test_i;
    end
  end

  // The result of a word leaves two clocks after the word's fire maps (cycles 9 and 11)
  logic word_latency;

  assign word_latency = tag_o == tag_2_q;

  // STATE AND ARM RULES
  logic state_legal;
  logic pseudo_clear;
  logic trigger_armed;
  logic trigger_flushed;
  logic trigger_next;
  logic rearm_from_holdoff;
  logic arm_change_known;
  logic disarm_takes;
  logic commit_takes;

  assign state_legal = 32'(state_o) < NUM_STATES && (!trigger_o || 32'(trig_state_o) < NUM_STATES);
  assign pseudo_clear = arm_state_o == ARM_ARMED || state_o == '0;
  assign trigger_armed = !trigger_o || arm_q == ARM_ARMED || (rearm_o && rearm_pos_o <= trig_pos_o);
  assign trigger_flushed = !trigger_o || (!commit_q && !disarm_q && tag_o.valid);
  assign trigger_next = !trigger_o || arm_state_o == (single_q ? ARM_DONE : ARM_HOLDOFF);
  assign rearm_from_holdoff = !rearm_o || arm_q == ARM_HOLDOFF;
  assign arm_change_known = arm_state_o == arm_q || commit_q || disarm_q || trigger_o || rearm_o;
  assign disarm_takes = !disarm_q || arm_state_o == ARM_DISARMED;
  assign commit_takes = !(commit_q && !disarm_q) || arm_state_o == ARM_ARMED;

  // RE-ARM AFTER TIME HOLDOFF
  // After a trigger at position p the re-arm sample is p + H samples on. The count runs over the
  // valid words at the outputs and expects the re-arm in the word that holds that sample. A
  // self-test session drives the upper holdoff bits from its generator, so it stops the count.
  localparam int unsigned RemW = TimeW + 2;

  logic            waiting_q;
  logic [RemW-1:0] remaining_q;
  logic            due;
  logic            rearm_on_time;
  logic            rearm_not_early;

  assign due = waiting_q && !test_i && tag_o.valid && remaining_q < RemW'(SPC);
  assign rearm_on_time = !due || (rearm_o && RemW'(rearm_pos_o) == remaining_q);
  assign rearm_not_early = !(waiting_q && !test_i && !due) || !rearm_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= 1'b0;
      remaining_q <= '0;
    end else if (commit_i || disarm_i || test_i) begin
      waiting_q <= 1'b0;
    end else if (trigger_o && !single_q && !holdoff_cfg_i.by_events) begin
      waiting_q   <= 1'b1;
      remaining_q <= RemW'(trig_pos_o) + RemW'(holdoff_cfg_i.length) - RemW'(SPC);
    end else if (due) begin
      waiting_q <= 1'b0;
    end else if (waiting_q && tag_o.valid) begin
      remaining_q <= remaining_q - RemW'(SPC);
    end
  end

`ifdef FORMAL
  // FORMAL
  always_comb begin
    if (started_q) begin
      assert (word_latency);
      assert (state_legal);
      assert (pseudo_clear);
      assert (trigger_armed);
      assert (trigger_flushed);
      assert (trigger_next);
      assert (rearm_from_holdoff);
      assert (arm_change_known);
      assert (disarm_takes);
      assert (commit_takes);
      assert (rearm_on_time);
      assert (rearm_not_early);
    end
  end
`else
  // SIMULATION
  p_word_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_latency)
  else $error("%m: result not two clocks after its fire maps");

  p_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(state_o) < NUM_STATES)
  else $error("%m: state out of range");

  p_trigger_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trigger_o |-> 32'(trig_state_o) < NUM_STATES)
  else $error("%m: trigger state out of range");

  p_pseudo_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_state_o != ARM_ARMED |-> state_o == '0)
  else $error("%m: a state beside a pseudo-state");

  p_trigger_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q && trigger_o |-> $past(
      arm_state_o
  ) == ARM_ARMED || (rearm_o && rearm_pos_o <= trig_pos_o))
  else $error("%m: trigger while disarmed, done or in holdoff");

  p_trigger_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i || disarm_i |=> !trigger_o)
  else $error("%m: trigger after a commit or disarm");

  p_trigger_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger_o |-> tag_o.valid)
  else $error("%m: trigger on a bubble");

  p_trigger_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && trigger_o |-> arm_state_o == (single_q ? ARM_DONE : ARM_HOLDOFF))
  else $error("%m: trigger did not enter HOLDOFF or DONE");

  p_rearm_from_holdoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q && rearm_o |-> $past(
      arm_state_o
  ) == ARM_HOLDOFF)
  else $error("%m: re-arm outside HOLDOFF");

  p_arm_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q && arm_state_o != $past(
      arm_state_o
  ) |-> commit_q || disarm_q || trigger_o || rearm_o)
  else $error("%m: arm state changed without a cause");

  p_disarm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disarm_i |=> arm_state_o == ARM_DISARMED)
  else $error("%m: DISARM did not disarm");

  p_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && !disarm_i |=> arm_state_o == ARM_ARMED)
  else $error("%m: commit did not arm");

  p_rearm_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      due |-> rearm_o && RemW'(rearm_pos_o) == remaining_q)
  else $error("%m: no re-arm at the holdoff expiry sample");

  p_rearm_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q && !test_i && !due |-> !rearm_o)
  else $error("%m: re-arm before the holdoff expiry");
`endif

endmodule
