// Local controller of one decoder slot, stepping idle, resync and run on the coordinator's commits.
module lvt_seq_slot_ctrl
  import lvt_pkg::*;
  import lvt_seq_pkg::*;
#(
    parameter int unsigned RUN_DELAY = 6  // slot stage register to sequencer output stage
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic commit_i,  // committed configuration in place
    input logic active_i,  // slot active under the committed configuration
    input logic test_i,  // self-test session running
    input logic stop_i,  // self-test session ends
    input logic [EpochW-1:0] epoch_i,
    input word_tag_t line_tag_i,  // word on the bitrec input
    output logic enable_o,
    output logic restart_o,
    output logic run_o
);

  `include "lvt_assert.svh"

slot_state_e state_q, state_d;
  logic pending_q, pending_d;  // commit seen, its first word not yet at the bitrec input
  logic active_q, active_d;
  logic restart_word;

  // NEXT STATE
  // The state is decided for the word on the bitrec input in the same clock, so the outputs
  // come from the next state and the register holds the state of the word one stage later.
  // A bubble keeps the state of the word before it.
  assign restart_word = pending_q && line_tag_i.valid && (line_tag_i.epoch == epoch_i);

  always_comb begin
    pending_d = pending_q;
    active_d  = active_q;
    state_d   = state_q;

    // Every slot restarts at the first word of an epoch, also one that stays or goes idle,
    // so that no comparator level outlives its epoch.
    if (restart_word) begin
      pending_d = 1'b0;
      if (test_i) state_d = SLOT_TEST;
      else state_d = active_q ? SLOT_RESYNC : SLOT_IDLE;
    end else if (state_q == SLOT_RESYNC && line_tag_i.valid) begin
      state_d = SLOT_RUN;
    end

    // The end of a session idles the slot at once and restarts it, still idle, at the first
    // word of the epoch that the session end opens.
    if (stop_i) begin
      pending_d = 1'b1;
      active_d  = 1'b0;
      state_d   = SLOT_IDLE;
    end

    if (commit_i) begin
      pending_d = 1'b1;
      active_d  = active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SLOT_IDLE;
      pending_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      pending_q <= pending_d;
      active_q  <= active_d;
    end
  end

  assign enable_o  = state_d != SLOT_IDLE;
  assign restart_o = restart_word && !stop_i;

  // RUN STATE FOR SOFTWARE
  // The state holds through bubbles, so a plain delay line gives the state of the last valid
  // word at the sequencer output stage.
  logic [RUN_DELAY-1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= {run_q[RUN_DELAY-2:0], state_q == SLOT_RUN};
    end
  end

  assign run_o = run_q[RUN_DELAY-1];

  // ASSERTIONS

  `LVT_ASSERT(
      OneLegalState,
      state_q == SLOT_IDLE || state_q == SLOT_RESYNC || state_q == SLOT_RUN || state_q == SLOT_TEST)
  `LVT_ASSERT(HoldInBubble, !line_tag_i.valid && !stop_i |-> state_d == state_q)
  `LVT_ASSERT(
      ResyncThenRun,
      state_q == SLOT_RESYNC && line_tag_i.valid && !restart_word && !stop_i |=> state_q == SLOT_RUN)
  `LVT_ASSERT(RunOnlyAfterResync,
              state_d == SLOT_RUN && state_q != SLOT_RUN |-> state_q == SLOT_RESYNC)
  `LVT_ASSERT(WakeNeedsRestart, state_q == SLOT_IDLE && state_d != SLOT_IDLE |-> restart_o)
  `LVT_ASSERT(PendingFromCommitOrStop, !pending_q && pending_d |-> commit_i || stop_i)
  `LVT_ASSERT(RestartOnCurrentWord, restart_o |-> line_tag_i.valid && line_tag_i.epoch == epoch_i)
  `LVT_ASSERT(IdleRestartInactive, restart_o && state_d == SLOT_IDLE |-> !active_q && !test_i)
  `LVT_ASSERT(TestOnlyInSession, state_d == SLOT_TEST |-> test_i)
  `LVT_ASSERT(IdleAfterSession, stop_i |=> state_q == SLOT_IDLE)

endmodule
