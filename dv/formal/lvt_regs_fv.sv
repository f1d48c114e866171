// Formal harness of lvt_regs.
module lvt_regs_fv
  import lvt_pkg::*;
  import lvt_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 4,
    parameter int unsigned SPC            = 8,
    parameter int unsigned NUM_SLOTS      = 1,
    parameter int unsigned NUM_STATES     = 2,
    parameter int unsigned NUM_COUNTERS   = 1,
    parameter int unsigned NUM_TIMERS     = 1,
    parameter int unsigned NUM_CONDITIONS = 2,
    parameter int unsigned DECISION_LANES = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             psel_i,
    input logic                             penable_i,
    input logic                             pwrite_i,
    input logic       [    AddrW-1:0]       paddr_i,
    input logic       [         31:0]       pwdata_i,
    input logic       [          3:0]       pstrb_i,
    input logic       [          2:0]       pprot_i,
    input arm_state_e                       arm_state_i,
    input logic       [   StateW-1:0]       state_i,
    input logic                             overrun_i,
    input logic       [         31:0]       trig_count_i,
    input record_t                          last_record_i,
    input logic                             last_valid_i,
    input logic       [      TsW-1:0]       rearm_ts_i,
    input logic                             rearm_valid_i,
    input logic                             single_trigger_i,
    input logic       [NUM_SLOTS-1:0]       slot_run_i,
    input logic                             bist_busy_i,
    input logic                             bist_done_i,
    input logic                             bist_commit_i,
    input logic                             bist_end_i,
    input logic       [NUM_SLOTS-1:0][31:0] bist_sig_fe_i,
    input logic       [         31:0]       bist_sig_rec_i
);

  logic         [              31:0]                     prdata;
  logic                                                  pready;
  logic                                                  pslverr;
  logic                                                  bist_start;
  logic                                                  bist_session;
  logic         [      BistLenW-1:0]                     bist_length;
  logic         [              31:0]                     bist_seed;
  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch;
  qual_cfg_t    [ NumQualifiers-1:0]                     qual_cfg;
  slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_cfg;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg;
  holdoff_cfg_t                                          holdoff_cfg;
  logic                                                  single_shot;
  logic         [        EpochW-1:0]                     epoch;
  logic                                                  commit;
  logic                                                  disarm;
  logic                                                  irq;

  // INPUT RULES
  // Reset in the first clock. The APB master keeps the protocol: enable only after a setup
  // phase, and the transfer held through its access phase. A session's commit and end come
  // one at a time, out of reset, while it is busy.
  logic                                                  started_q = 1'b0;
  logic                                                  setup_q;
  logic         [         AddrW-1:0]                     addr_q;
  logic                                                  write_q;
  logic         [              31:0]                     wdata_q;
  logic         [               3:0]                     strb_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    setup_q   <= psel_i && !penable_i;
    addr_q    <= paddr_i;
    write_q   <= pwrite_i;
    wdata_q   <= pwdata_i;
    strb_q    <= pstrb_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (penable_i) assume (psel_i);
    if (started_q && setup_q) begin
      assume (psel_i && penable_i);
      assume (paddr_i == addr_q && pwrite_i == write_q);
      assume (pwdata_i == wdata_q && pstrb_i == strb_q);
    end
    if (psel_i && penable_i) assume (started_q && setup_q);
    if (bist_commit_i || bist_end_i) assume (bist_busy_i && rst_ni);
    assume (!(bist_commit_i && bist_end_i));
  end

  lvt_regs #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .DECISION_LANES(DECISION_LANES)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .arm_state_i     (arm_state_i),
      .state_i         (state_i),
      .overrun_i       (overrun_i),
      .trig_count_i    (trig_count_i),
      .last_record_i   (last_record_i),
      .last_valid_i    (last_valid_i),
      .rearm_ts_i      (rearm_ts_i),
      .rearm_valid_i   (rearm_valid_i),
      .single_trigger_i(single_trigger_i),
      .slot_run_i      (slot_run_i),
      .bist_start_o    (bist_start),
      .bist_session_o  (bist_session),
      .bist_length_o   (bist_length),
      .bist_seed_o     (bist_seed),
      .bist_busy_i     (bist_busy_i),
      .bist_done_i     (bist_done_i),
      .bist_commit_i   (bist_commit_i),
      .bist_end_i      (bist_end_i),
      .bist_sig_fe_i   (bist_sig_fe_i),
      .bist_sig_rec_i  (bist_sig_rec_i),
      .glitch_o        (glitch),
      .qual_cfg_o      (qual_cfg),
      .slot_cfg_o      (slot_cfg),
      .cmp_cfg_o       (cmp_cfg),
      .cond_cfg_o      (cond_cfg),
      .branch_cfg_o    (branch_cfg),
      .counter_cfg_o   (counter_cfg),
      .timer_cfg_o     (timer_cfg),
      .holdoff_cfg_o   (holdoff_cfg),
      .single_shot_o   (single_shot),
      .epoch_o         (epoch),
      .commit_o        (commit),
      .disarm_o        (disarm),
      .irq_o           (irq)
  );

  lvt_regs_props #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .DECISION_LANES(DECISION_LANES)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .bist_start_o (bist_start),
      .bist_busy_i  (bist_busy_i),
      .bist_commit_i(bist_commit_i),
      .bist_end_i   (bist_end_i),
      .glitch_o     (glitch),
      .qual_cfg_o   (qual_cfg),
      .slot_cfg_o   (slot_cfg),
      .cmp_cfg_o    (cmp_cfg),
      .cond_cfg_o   (cond_cfg),
      .branch_cfg_o (branch_cfg),
      .counter_cfg_o(counter_cfg),
      .timer_cfg_o  (timer_cfg),
      .holdoff_cfg_o(holdoff_cfg),
      .single_shot_o(single_shot),
      .epoch_o      (epoch),
      .commit_o     (commit),
      .disarm_o     (disarm)
  );

endmodule
