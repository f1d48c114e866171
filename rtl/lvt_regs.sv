// APB4 register file with shadow and active configuration.
module lvt_regs
  import lvt_pkg::*;
  import lvt_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 16,
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned DECISION_LANES = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [AddrW-1:0] paddr_i,
    input  logic [     31:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic [     31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    // Status
    input arm_state_e                 arm_state_i,
    input logic       [   StateW-1:0] state_i,
    input logic                       overrun_i,
    input logic       [         31:0] trig_count_i,
    input record_t                    last_record_i,
    input logic                       last_valid_i,
    input logic       [      TsW-1:0] rearm_ts_i,
    input logic                       rearm_valid_i,
    input logic                       single_trigger_i,
    input logic       [NUM_SLOTS-1:0] slot_run_i,

    // Self-test
    output logic                       bist_start_o,
    output logic                       bist_session_o,
    output logic [ BistLenW-1:0]       bist_length_o,
    output logic [         31:0]       bist_seed_o,
    input  logic                       bist_busy_i,
    input  logic                       bist_done_i,
    input  logic                       bist_commit_i,
    input  logic                       bist_end_i,
    input  logic [NUM_SLOTS-1:0][31:0] bist_sig_fe_i,
    input  logic [         31:0]       bist_sig_rec_i,

    // Active configuration
    output logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_o,
    output qual_cfg_t    [ NumQualifiers-1:0]                     qual_cfg_o,
    output slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_cfg_o,
    output cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    output cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_o,
    output branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_o,
    output counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_o,
    output timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_o,
    output holdoff_cfg_t                                          holdoff_cfg_o,
    output logic                                                  single_shot_o,

    // Control
    output logic [EpochW-1:0] epoch_o,
    output logic              commit_o,
    output logic              disarm_o,
    output logic              irq_o
);

  `include "lvt_assert.svh"

  // CONSTANTS
  localparam int unsigned IrqSingleTrigger = 0;
  localparam int unsigned IrqSelfTest = 1;
  localparam int unsigned IrqCommitRefused = 2;
  localparam int unsigned IrqW = 3;
  localparam logic [IrqW-1:0] IrqMask = 3'b111;
  localparam int unsigned StatusStateLsb = 4;
  localparam int unsigned StatusRunLsb = 8;
  localparam int unsigned StatusSelfTest = 12;
  localparam int unsigned BistStatusBusy = 0;
  localparam int unsigned BistStatusDone = 1;
  localparam int unsigned BistStatusSession = 2;

  // APB ACCESS
  logic                 ready_q;
  logic                 access;
  logic                 write_en;
  logic                 read_en;
  logic [WordAddrW-1:0] word_addr;

  assign word_addr = paddr_i[AddrW-1:2];
  assign access    = psel_i && penable_i && ready_q;
  assign write_en  = access && pwrite_i;
  assign read_en   = access && !pwrite_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // MODE
  logic                single_shot_sh_q;
  logic                single_shot_act_q;

  // STATUS STATE
  logic                commit_refused_d;
  logic                commit_refused_q;
  logic                overrun_d;
  logic                overrun_q;
  logic [   AddrW-1:0] error_addr_d;
  logic [   AddrW-1:0] error_addr_q;
  logic [    IrqW-1:0] irq_status_d;
  logic [    IrqW-1:0] irq_status_q;
  logic [    IrqW-1:0] irq_enable_d;
  logic [    IrqW-1:0] irq_enable_q;
  logic                irq_d;
  logic                irq_q;
  logic [  EpochW-1:0] epoch_d;
  logic [  EpochW-1:0] epoch_q;
  logic [    TsW-1:32] last_ts_hold_d;
  logic [    TsW-1:32] last_ts_hold_q;
  logic [        31:0] last_info_hold_d;
  logic [        31:0] last_info_hold_q;
  logic [        31:0] rearm_hold_d;
  logic [        31:0] rearm_hold_q;

  // SELF-TEST STATE
  logic                bist_session_q;
  logic [BistLenW-1:0] bist_len_q;
  logic [        31:0] bist_seed_q;
  logic                bist_done_q;
  logic                bist_last_session_q;

  // CONFIGURATION
  logic                config_hit;
  logic [        31:0] config_rdata;
  logic                all_legal;
  logic [   AddrW-1:0] fail_addr;
  logic                arm_commit;

  lvt_regs_cfg #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_en_i   (write_en),
      .word_addr_i  (word_addr),
      .wdata_i      (pwdata_i),
      .strb_i       (pstrb_i),
      .commit_i     (arm_commit),
      .hit_o        (config_hit),
      .rdata_o      (config_rdata),
      .legal_o      (all_legal),
      .fail_addr_o  (fail_addr),
      .glitch_o     (glitch_o),
      .qual_cfg_o   (qual_cfg_o),
      .slot_cfg_o   (slot_cfg_o),
      .cmp_cfg_o    (cmp_cfg_o),
      .cond_cfg_o   (cond_cfg_o),
      .branch_cfg_o (branch_cfg_o),
      .counter_cfg_o(counter_cfg_o),
      .timer_cfg_o  (timer_cfg_o),
      .holdoff_cfg_o(holdoff_cfg_o)
  );

  // GLOBAL DECODE
  logic hit_id;
  logic hit_build0;
  logic hit_build1;
  logic hit_ctrl;
  logic hit_mode;
  logic hit_status;
  logic hit_error;
  logic hit_error_addr;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_trig_count;
  logic hit_last_ts_lo;
  logic hit_last_ts_hi;
  logic hit_last_info;
  logic hit_rearm_ts_lo;
  logic hit_rearm_ts_hi;
  logic hit_bist_ctrl;
  logic hit_bist_cfg;
  logic hit_bist_len;
  logic hit_bist_seed;
  logic hit_bist_status;
  logic hit_bist_sig_rec;
  logic [NUM_SLOTS-1:0] hit_bist_sig_fe;

  assign hit_id           = word_addr == AddrId[AddrW-1:2];
  assign hit_build0       = word_addr == AddrBuild0[AddrW-1:2];
  assign hit_build1       = word_addr == AddrBuild1[AddrW-1:2];
  assign hit_ctrl         = word_addr == AddrCtrl[AddrW-1:2];
  assign hit_mode         = word_addr == AddrMode[AddrW-1:2];
  assign hit_status       = word_addr == AddrStatus[AddrW-1:2];
  assign hit_error        = word_addr == AddrError[AddrW-1:2];
  assign hit_error_addr   = word_addr == AddrErrorAddr[AddrW-1:2];
  assign hit_irq_status   = word_addr == AddrIrqStatus[AddrW-1:2];
  assign hit_irq_enable   = word_addr == AddrIrqEnable[AddrW-1:2];
  assign hit_trig_count   = word_addr == AddrTrigCount[AddrW-1:2];
  assign hit_last_ts_lo   = word_addr == AddrLastTsLo[AddrW-1:2];
  assign hit_last_ts_hi   = word_addr == AddrLastTsHi[AddrW-1:2];
  assign hit_last_info    = word_addr == AddrLastInfo[AddrW-1:2];
  assign hit_rearm_ts_lo  = word_addr == AddrRearmTsLo[AddrW-1:2];
  assign hit_rearm_ts_hi  = word_addr == AddrRearmTsHi[AddrW-1:2];
  assign hit_bist_ctrl    = word_addr == AddrBistCtrl[AddrW-1:2];
  assign hit_bist_cfg     = word_addr == AddrBistCfg[AddrW-1:2];
  assign hit_bist_len     = word_addr == AddrBistLen[AddrW-1:2];
  assign hit_bist_seed    = word_addr == AddrBistSeed[AddrW-1:2];
  assign hit_bist_status  = word_addr == AddrBistStatus[AddrW-1:2];
  assign hit_bist_sig_rec = word_addr == AddrBistSigRec[AddrW-1:2];

  // Signature registers of slots that the build lacks are missing instances, so they answer
  // PSLVERR and read 0.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_sig_hit
    assign hit_bist_sig_fe[s] = word_addr == word_of(BistSigFeBase + BistSigFeStride * s);
  end

  // CONTROL
  // A session owns the arm state, so ARM and DISARM are refused while it runs. The session
  // commits without a shadow copy and ends with a disarm, both with a new epoch.
  logic ctrl_write;
  logic ctrl_refused;
  logic arm_request;
  logic disarm_request;

  assign ctrl_write     = write_en && hit_ctrl && pstrb_i[0];
  assign ctrl_refused   = ctrl_write && bist_busy_i && (pwdata_i[0] || pwdata_i[1]);
  assign disarm_request = ctrl_write && !bist_busy_i && pwdata_i[1];
  assign arm_request    = ctrl_write && !bist_busy_i && pwdata_i[0] && !pwdata_i[1];
  assign arm_commit     = arm_request && all_legal;
  assign commit_o       = arm_commit || bist_commit_i;
  assign disarm_o       = disarm_request || bist_end_i;

  // SELF-TEST START
  logic start_write;
  logic start_refused;

  assign start_write = write_en && hit_bist_ctrl && pstrb_i[0] && pwdata_i[0];
  assign start_refused = start_write &&
      (bist_busy_i || bist_len_q == '0 || bist_len_q > BistLenMax);
  assign bist_start_o = start_write && !start_refused;

  // STATUS UPDATE
  logic error_clear;
  logic irq_clear;
  logic snapshot_last;
  logic snapshot_rearm;

  assign error_clear    = write_en && hit_error && pstrb_i[0];
  assign irq_clear      = write_en && hit_irq_status && pstrb_i[0];
  assign snapshot_last  = read_en && hit_last_ts_lo;
  assign snapshot_rearm = read_en && hit_rearm_ts_lo;

  // Status sets win over a write-one-to-clear in the same clock, so no event is lost.
  always_comb begin
    commit_refused_d = commit_refused_q;
    overrun_d        = overrun_q;
    error_addr_d     = error_addr_q;
    irq_status_d     = irq_status_q;
    irq_enable_d     = irq_enable_q;
    epoch_d          = epoch_q;
    last_ts_hold_d   = last_ts_hold_q;
    last_info_hold_d = last_info_hold_q;
    rearm_hold_d     = rearm_hold_q;

    if (error_clear) begin
      commit_refused_d = commit_refused_q && !pwdata_i[0];
      overrun_d        = overrun_q && !pwdata_i[1];
    end
    if (irq_clear) begin
      irq_status_d = irq_status_q & ~pwdata_i[IrqW-1:0];
    end
    if (write_en && hit_irq_enable && pstrb_i[0]) begin
      irq_enable_d = pwdata_i[IrqW-1:0] & IrqMask;
    end

    if (arm_request && !all_legal) begin
      commit_refused_d               = 1'b1;
      error_addr_d                   = fail_addr;
      irq_status_d[IrqCommitRefused] = 1'b1;
    end
    if (overrun_i) begin
      overrun_d = 1'b1;
    end
    if (single_trigger_i) begin
      irq_status_d[IrqSingleTrigger] = 1'b1;
    end
    if (bist_done_i) begin
      irq_status_d[IrqSelfTest] = 1'b1;
    end
    if (commit_o || bist_end_i) begin
      epoch_d = epoch_q + EpochW'(1);
    end

    if (snapshot_last) begin
      last_ts_hold_d = last_record_i.timestamp[TsW-1:32];
      last_info_hold_d = '0;
      last_info_hold_d[2:0] = last_record_i.state;
      last_info_hold_d[6:4] = last_record_i.source;
      last_info_hold_d[13:8] = last_record_i.field;
      last_info_hold_d[31] = last_valid_i;
    end
    if (snapshot_rearm) begin
      rearm_hold_d = '0;
      rearm_hold_d[TsW-33:0] = rearm_ts_i[TsW-1:32];
      rearm_hold_d[31] = rearm_valid_i;
    end

    // The interrupt is quiet from the clock after an accepted START until the session ends.
    irq_d = |(irq_status_q & irq_enable_q) && !bist_start_o && !bist_busy_i;
  end

  // GLOBAL READ
  logic [31:0] global_rdata;
  logic        global_hit;

  assign global_hit = hit_id || hit_build0 || hit_build1 || hit_ctrl || hit_mode || hit_status ||
      hit_error || hit_error_addr || hit_irq_status || hit_irq_enable || hit_trig_count ||
      hit_last_ts_lo || hit_last_ts_hi || hit_last_info || hit_rearm_ts_lo || hit_rearm_ts_hi ||
      hit_bist_ctrl || hit_bist_cfg || hit_bist_len || hit_bist_seed || hit_bist_status ||
      hit_bist_sig_rec || (|hit_bist_sig_fe);

  always_comb begin
    global_rdata = '0;
    unique case (1'b1)
      hit_id:           global_rdata = IdValue;
      hit_build0:       global_rdata = {8'(NUM_STATES), 8'(NUM_SLOTS), 8'(SPC), 8'(NUM_CHANNELS)};
      hit_build1: begin
        global_rdata = {8'(DECISION_LANES), 8'(NUM_CONDITIONS), 8'(NUM_TIMERS), 8'(NUM_COUNTERS)};
      end
      hit_mode:         global_rdata[0] = single_shot_sh_q;
      hit_status: begin
        global_rdata[1:0] = arm_state_i;
        if (arm_state_i == ARM_ARMED) begin
          global_rdata[StatusStateLsb+:StateW] = state_i;
        end
        global_rdata[StatusRunLsb+:NUM_SLOTS] = slot_run_i;
        global_rdata[StatusSelfTest] = bist_busy_i;
      end
      hit_error:        global_rdata[1:0] = {overrun_q, commit_refused_q};
      hit_error_addr:   global_rdata[AddrW-1:0] = error_addr_q;
      hit_irq_status:   global_rdata[IrqW-1:0] = irq_status_q;
      hit_irq_enable:   global_rdata[IrqW-1:0] = irq_enable_q;
      hit_trig_count:   global_rdata = trig_count_i;
      hit_last_ts_lo:   global_rdata = last_record_i.timestamp[31:0];
      hit_last_ts_hi:   global_rdata[TsW-33:0] = last_ts_hold_q;
      hit_last_info:    global_rdata = last_info_hold_q;
      hit_rearm_ts_lo:  global_rdata = rearm_ts_i[31:0];
      hit_rearm_ts_hi:  global_rdata = rearm_hold_q;
      hit_bist_cfg:     global_rdata[0] = bist_session_q;
      hit_bist_len:     global_rdata[BistLenW-1:0] = bist_len_q;
      hit_bist_seed:    global_rdata = bist_seed_q;
      hit_bist_status: begin
        global_rdata[BistStatusBusy]    = bist_busy_i;
        global_rdata[BistStatusDone]    = bist_done_q;
        global_rdata[BistStatusSession] = bist_last_session_q;
      end
      hit_bist_sig_rec: global_rdata = bist_sig_rec_i;
      default: begin
        global_rdata = '0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (hit_bist_sig_fe[s]) global_rdata = bist_sig_fe_i[s];
        end
      end
    endcase
  end

  assign pready_o  = ready_q;
  assign prdata_o  = read_en ? (global_rdata | config_rdata) : '0;
  assign pslverr_o = access && (!(global_hit || config_hit) || ctrl_refused || start_refused);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_shot_sh_q    <= 1'b0;
      single_shot_act_q   <= 1'b0;
      commit_refused_q    <= 1'b0;
      overrun_q           <= 1'b0;
      error_addr_q        <= '0;
      irq_status_q        <= '0;
      irq_enable_q        <= '0;
      irq_q               <= 1'b0;
      epoch_q             <= '0;
      last_ts_hold_q      <= '0;
      last_info_hold_q    <= '0;
      rearm_hold_q        <= '0;
      bist_session_q      <= 1'b0;
      bist_len_q          <= BistLenReset;
      bist_seed_q         <= BistSeedReset;
      bist_done_q         <= 1'b0;
      bist_last_session_q <= 1'b0;
    end else begin
      if (write_en && hit_mode && pstrb_i[0]) begin
        single_shot_sh_q <= pwdata_i[0];
      end
      if (arm_commit) begin
        single_shot_act_q <= single_shot_sh_q;
      end
      commit_refused_q <= commit_refused_d;
      overrun_q        <= overrun_d;
      error_addr_q     <= error_addr_d;
      irq_status_q     <= irq_status_d;
      irq_enable_q     <= irq_enable_d;
      irq_q            <= irq_d;
      epoch_q          <= epoch_d;
      last_ts_hold_q   <= last_ts_hold_d;
      last_info_hold_q <= last_info_hold_d;
      rearm_hold_q     <= rearm_hold_d;

      if (write_en && hit_bist_cfg && pstrb_i[0]) begin
        bist_session_q <= pwdata_i[0];
      end
      if (write_en && hit_bist_len) begin
        bist_len_q <= BistLenW'(merge(32'(bist_len_q), pwdata_i, pstrb_i));
      end
      if (write_en && hit_bist_seed) begin
        bist_seed_q <= merge(bist_seed_q, pwdata_i, pstrb_i);
      end
      if (bist_done_i) begin
        bist_done_q <= 1'b1;
      end
      if (bist_start_o) begin
        bist_done_q         <= 1'b0;
        bist_last_session_q <= bist_session_q;
      end
    end
  end

  // OUTPUTS
  assign single_shot_o  = single_shot_act_q;
  assign epoch_o        = epoch_q;
  assign irq_o          = irq_q;

  assign bist_session_o = bist_session_q;
  assign bist_length_o  = bist_len_q;
  assign bist_seed_o    = bist_seed_q;

  // Protection and the byte offset within a word are accepted and have no effect.
  logic unused_apb;
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // ASSERTIONS
  `LVT_ASSERT(a_commit_disarm_exclusive, !(commit_o && disarm_o))
  `LVT_ASSERT(a_ready_stays, ready_q |=> ready_q)
  `LVT_ASSERT(a_apb_access_ends, access |=> !penable_i)
  `LVT_ASSERT(a_epoch_steps, $past(commit_o) |-> epoch_q == $past(epoch_q) + EpochW'(1))
  `LVT_ASSERT(a_rdata_only_in_read, !read_en |-> prdata_o == '0)
  `LVT_ASSERT(a_error_only_in_access, pslverr_o |-> access)
  `LVT_ASSERT(a_overrun_set_wins, overrun_i |=> overrun_q)
  `LVT_ASSERT(a_single_trigger_set_wins, single_trigger_i |=> irq_status_q[IrqSingleTrigger])
  `LVT_ASSERT(a_irq_reserved, (irq_status_q & ~IrqMask) == '0 && (irq_enable_q & ~IrqMask) == '0)
  `LVT_ASSERT(a_irq_registered, irq_q == $past
              (|(irq_status_q & irq_enable_q) && !bist_start_o && !bist_busy_i))
  `LVT_ASSERT(a_start_when_idle, bist_start_o |-> !bist_busy_i)
  `LVT_ASSERT(a_busy_after_start, $rose(bist_busy_i) |-> $past(bist_start_o))
  `LVT_ASSERT(a_irq_quiet_in_test, bist_busy_i |-> !irq_o)
  `LVT_ASSERT(a_no_arm_in_test, bist_busy_i |-> !arm_commit && !disarm_request)
  `LVT_ASSERT(a_bist_commit_in_test, bist_commit_i |-> bist_busy_i)
  `LVT_ASSERT(a_bist_len_legal_at_start,
              bist_start_o |-> bist_len_q != '0 && bist_len_q <= BistLenMax)

endmodule
