// Reset, sample-port ready, tree slot control and self-test points of the top level.
module lvt_top_ctrl
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    output logic                                                  rst_no,
    // Status
    input  logic                                                  overrun_i,
    input  logic         [     NUM_SLOTS-1:0]                     slot_run_i,
    output logic                                                  overrun_o,
    output logic         [     NUM_SLOTS-1:0]                     slot_run_o,
    // Sample port and record
    input  logic                                                  bist_start_i,
    input  logic                                                  bist_busy_i,
    input  logic                                                  bist_done_i,
    input  logic                                                  commit_i,
    output logic                                                  sample_ready_o,
    output logic                                                  stamp_commit_o,
    // Slot control at the tree
    input  logic         [     NUM_SLOTS-1:0]                     slot_enable_i,
    input  logic         [     NUM_SLOTS-1:0]                     slot_restart_i,
    input  logic                                                  tree_hold_i,
    output logic         [     NUM_SLOTS-1:0]                     tree_enable_o,
    output logic         [     NUM_SLOTS-1:0]                     tree_restart_o,
    // Test points
    input  logic                                                  test_config_i,
    input  logic         [ NumQualifiers-1:0]                     qual_valid_i,
    input  logic         [ NumQualifiers-1:0][          PosW-1:0] qual_pos_i,
    input  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_i,
    input  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_i,
    input  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_i,
    input  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_i,
    input  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_i,
    input  holdoff_cfg_t                                          holdoff_cfg_i,
    input  logic         [ NumQualifiers-1:0]                     test_qual_valid_i,
    input  logic         [ NumQualifiers-1:0][          PosW-1:0] test_qual_pos_i,
    input  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] test_cmp_cfg_i,
    input  cond_cfg_t    [NUM_CONDITIONS-1:0]                     test_cond_cfg_i,
    input  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] test_branch_cfg_i,
    input  counter_cfg_t [  NUM_COUNTERS-1:0]                     test_counter_cfg_i,
    input  timer_cfg_t   [    NUM_TIMERS-1:0]                     test_timer_cfg_i,
    input  holdoff_cfg_t                                          test_holdoff_cfg_i,
    output logic         [ NumQualifiers-1:0]                     qual_valid_o,
    output logic         [ NumQualifiers-1:0][          PosW-1:0] qual_pos_o,
    output cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    output cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_o,
    output branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_o,
    output counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_o,
    output timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_o,
    output holdoff_cfg_t                                          holdoff_cfg_o
);

  `include "lvt_assert.svh"

  // RESET
  logic rst_n;

  lvt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign rst_no = rst_n;

  // STATUS
  // Words of a session set no ERROR bit, and STATUS shows no RUN bit from the
  // clock after START, before the session's words reach the output stage.
  assign overrun_o = overrun_i && !bist_busy_i;
  assign slot_run_o = bist_busy_i ? '0 : slot_run_i;

  // SAMPLE PORT READY
  // Ready is registered from the next value of bist_busy, so it is low in
  // exactly the clocks in which the front drops port words. These run from the
  // clock after an accepted START through the clock of bist_done.
  logic session_next;
  logic sample_ready_q;

  assign session_next = bist_start_i || (bist_busy_i && !bist_done_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sample_ready_q <= 1'b0;
    end else begin
      sample_ready_q <= !session_next;
    end
  end

  assign sample_ready_o = sample_ready_q;

  // RECORD COMMIT
  // The session's own commit comes a clock after the START write, so the record
  // and re-arm at the stamp input in the START clock are dropped, as the
  // session drops every word in flight.
  assign stamp_commit_o = commit_i || bist_start_i;

  // SLOT CONTROL AT THE TREE
  // The slot controllers speak for the word on the bitrec input, and the
  // comparators hold that word three clocks later. In a SLOT session the tree
  // would see the MISR state of the field-event registers, so its slots are
  // held instead.
  localparam int unsigned TreeDelay = 3;

  logic [TreeDelay-1:0][NUM_SLOTS-1:0] tree_enable_q;
  logic [TreeDelay-1:0][NUM_SLOTS-1:0] tree_restart_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tree_enable_q  <= '0;
      tree_restart_q <= '0;
    end else begin
      tree_enable_q  <= {tree_enable_q[TreeDelay-2:0], slot_enable_i};
      tree_restart_q <= {tree_restart_q[TreeDelay-2:0], slot_restart_i};
    end
  end

  assign tree_enable_o  = tree_enable_q[TreeDelay-1] & ~{NUM_SLOTS{tree_hold_i}};
  assign tree_restart_o = tree_restart_q[TreeDelay-1];

  // TEST POINTS
  // The selects are static through a session and every selected input is a
  // configuration register, so the muxes stay off the sequencer and
  // comparator loops.
  assign qual_valid_o   = test_config_i ? test_qual_valid_i : qual_valid_i;
  assign qual_pos_o     = test_config_i ? test_qual_pos_i : qual_pos_i;
  assign cmp_cfg_o      = test_config_i ? test_cmp_cfg_i : cmp_cfg_i;
  assign cond_cfg_o     = test_config_i ? test_cond_cfg_i : cond_cfg_i;
  assign branch_cfg_o   = test_config_i ? test_branch_cfg_i : branch_cfg_i;
  assign counter_cfg_o  = test_config_i ? test_counter_cfg_i : counter_cfg_i;
  assign timer_cfg_o    = test_config_i ? test_timer_cfg_i : timer_cfg_i;
  assign holdoff_cfg_o  = test_config_i ? test_holdoff_cfg_i : holdoff_cfg_i;

  // ASSERTIONS
  `LVT_ASSERT_CLK(ReadyLowAfterStart, clk_i, rst_n, bist_start_i |=> !sample_ready_o)
  `LVT_ASSERT_CLK(HeldSlotsQuiet, clk_i, rst_n, tree_hold_i |-> tree_enable_o == '0)

endmodule
