// Self-test controller: sessions, pattern generators, record MISR and signatures.
module lvt_bist
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned DECISION_LANES = 3
) (
    input logic clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Registers
    input  logic                           bist_start_i,
    input  logic                           bist_session_i,
    input  logic [  LengthW-1:0]           bist_length_i,
    input  logic [     GenW-1:0]           bist_seed_i,
    output logic                           bist_busy_o,
    output logic                           bist_done_o,
    output logic                           bist_commit_o,
    output logic                           bist_end_o,
    output logic [NUM_SLOTS-1:0][SigW-1:0] bist_sig_fe_o,
    output logic [     SigW-1:0]           bist_sig_rec_o,

    // Words and session state
    output logic test_word_o,  // cycle 0
    output logic test_o,       // session running
    output logic stamp_word_o, // cycle 11: session word at the stamp input

    // Slots
    output logic                                                    line_override_o,
    output logic       [NUM_SLOTS-1:0][      NumLines-1:0][SPC-1:0] line_level_o,     // cycle 4
    output logic       [NUM_SLOTS-1:0][      NumLines-1:0][SPC-1:0] line_edge_o,
    output fe_mode_e                                                fe_mode_o,        // cycle 6
    output logic                                                    fe_step_o,
    output fe_lane_t   [NUM_SLOTS-1:0][DECISION_LANES-1:0]          fe_gen_lane_o,
    output fe_marker_t [NUM_SLOTS-1:0][    NumMarkers-1:0]          fe_gen_marker_o,
    input  logic       [NUM_SLOTS-1:0]                              fe_serial_i,

    // Test points at the tree and the sequencer
    output logic                                                  tree_hold_o,
    output logic                                                  test_config_o,
    output logic         [ NumQualifiers-1:0]                     qual_valid_o,   // cycle 7
    output logic         [ NumQualifiers-1:0][          PosW-1:0] qual_pos_o,
    output cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    output cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_o,
    output branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_o,
    output counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_o,
    output timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_o,
    output holdoff_cfg_t                                          holdoff_cfg_o,

    // Tree and sequencer results
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event_i,  // cycle 8
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,  // cycle 9
    input logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_i,
    input field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_i,
    input logic seq_valid_i,  // cycle 11
    input arm_state_e arm_state_i,
    input logic [StateW-1:0] state_i,
    input logic trigger_i,
    input logic [PosW-1:0] trig_pos_i,
    input logic [StateW-1:0] trig_state_i,
    input logic [SourceW-1:0] trig_source_i,
    input field_id_e trig_field_i,
    input logic rearm_i,
    input logic [PosW-1:0] rearm_pos_i,
    input logic step_overrun_i,
    input logic [RecMisrW-1:0] test_obs_i  // cycle 11
);

  `include "lvt_assert.svh"

  localparam int unsigned LaneW = $bits(fe_lane_t);
  localparam int unsigned MarkerW = $bits(fe_marker_t);
  localparam int unsigned FeMisrW = LaneW * DECISION_LANES + MarkerW * NumMarkers;
  localparam int unsigned ShiftW = 8;
  localparam logic [ShiftW-1:0] FeShiftLast = ShiftW'(FeMisrW - 1);
  localparam logic [ShiftW-1:0] RecShiftLast = ShiftW'(RecMisrW - 1);
  localparam int unsigned DrainW = 4;
  // Last compression of a SLOT word is at cycle 6. A TREE word is taken at
  // cycle 11, and one more clock keeps the configuration until it has left
  // the sequencer.
  localparam logic [DrainW-1:0] DrainSlotLast = DrainW'(5);
  localparam logic [DrainW-1:0] DrainTreeLast = DrainW'(11);
  localparam int unsigned PipeDepth = 11;

  // SESSION CONTROL
  bist_state_e                    state_q;
  bist_state_e                    state_d;
  session_e                       session_q;
  logic        [     LengthW-1:0] remaining_q;
  logic        [PeriodCountW-1:0] period_left_q;
  logic        [      DrainW-1:0] drain_q;
  logic        [      ShiftW-1:0] shift_q;
  logic                           seed_load;
  logic                           load_last;
  logic                           run_last;
  logic                           period_last;
  logic                           drain_last;
  logic                           shift_last;

  assign seed_load   = state_q == BIST_IDLE && bist_start_i;
  assign run_last    = remaining_q == LengthW'(1);
  assign period_last = session_q == SESSION_TREE && period_left_q == PeriodCountW'(1);
  assign drain_last  = drain_q == '0;
  assign shift_last  = shift_q == '0;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BIST_IDLE:   if (bist_start_i) state_d = BIST_START;
      BIST_START:  state_d = (session_q == SESSION_TREE) ? BIST_LOAD : BIST_RUN;
      BIST_LOAD:   if (load_last) state_d = BIST_COMMIT;
      BIST_COMMIT: state_d = BIST_RUN;
      BIST_RUN:    if (run_last || period_last) state_d = BIST_DRAIN;
      BIST_DRAIN:  if (drain_last) state_d = (remaining_q == '0) ? BIST_SHIFT : BIST_LOAD;
      BIST_SHIFT:  if (shift_last) state_d = BIST_DONE;
      default:     state_d = BIST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= BIST_IDLE;
      session_q     <= SESSION_SLOT;
      remaining_q   <= '0;
      period_left_q <= '0;
      drain_q       <= '0;
      shift_q       <= '0;
    end else begin
      state_q <= state_d;

      if (seed_load) begin
        session_q   <= session_e'(bist_session_i);
        remaining_q <= bist_length_i;
      end else if (state_q == BIST_RUN) begin
        remaining_q <= remaining_q - 1'b1;
      end

      if (state_q == BIST_COMMIT) begin
        period_left_q <= (remaining_q > LengthW'(PeriodWords)) ? PeriodCountW'(PeriodWords)
                                                               : PeriodCountW'(remaining_q);
      end else if (state_q == BIST_RUN && session_q == SESSION_TREE) begin
        period_left_q <= period_left_q - 1'b1;
      end

      if (state_q == BIST_RUN) begin
        drain_q <= (session_q == SESSION_TREE) ? DrainTreeLast : DrainSlotLast;
      end else if (state_q == BIST_DRAIN) begin
        drain_q <= drain_q - 1'b1;
      end

      if (state_q == BIST_DRAIN) begin
        shift_q <= (session_q == SESSION_TREE) ? RecShiftLast : FeShiftLast;
      end else if (state_q == BIST_SHIFT) begin
        shift_q <= shift_q - 1'b1;
      end
    end
  end

  // STATIC SELECTS
  // Mode and test-point selects come from flops, so they add no logic depth
  // to the paths they steer.
  logic     busy_q;
  logic     line_override_q;
  logic     tree_hold_q;
  logic     test_config_q;
  fe_mode_e fe_mode_q;
  fe_mode_e fe_mode_d;
  session_e session_d;

  assign session_d = seed_load ? session_e'(bist_session_i) : session_q;

  always_comb begin
    fe_mode_d = FE_NORMAL;
    unique case (state_d)
      BIST_IDLE, BIST_DONE: fe_mode_d = FE_NORMAL;
      BIST_START:           fe_mode_d = FE_GEN;
      BIST_SHIFT:           fe_mode_d = (session_d == SESSION_TREE) ? FE_GEN : FE_SHIFT;
      default:              fe_mode_d = (session_d == SESSION_TREE) ? FE_GEN : FE_MISR;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      line_override_q <= 1'b0;
      tree_hold_q     <= 1'b0;
      test_config_q   <= 1'b0;
      fe_mode_q       <= FE_NORMAL;
    end else begin
      busy_q          <= state_d != BIST_IDLE;
      line_override_q <= state_d != BIST_IDLE && session_d == SESSION_SLOT;
      tree_hold_q     <= state_d != BIST_IDLE && session_d == SESSION_SLOT;
      test_config_q   <= state_d != BIST_IDLE && session_d == SESSION_TREE;
      fe_mode_q       <= fe_mode_d;
    end
  end

  assign bist_busy_o     = busy_q;
  assign bist_done_o     = state_q == BIST_DONE;
  assign bist_end_o      = state_q == BIST_DONE;
  assign bist_commit_o   = state_q == BIST_START || state_q == BIST_COMMIT;
  assign test_o          = busy_q;
  assign line_override_o = line_override_q;
  assign tree_hold_o     = tree_hold_q;
  assign test_config_o   = test_config_q;
  assign fe_mode_o       = fe_mode_q;

  // SESSION WORDS IN THE PIPELINE
  logic [PipeDepth:1] word_pipe_q;

  assign test_word_o = state_q == BIST_RUN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_pipe_q <= '0;
    end else begin
      word_pipe_q <= {word_pipe_q[PipeDepth-1:1], test_word_o};
    end
  end

  assign stamp_word_o = word_pipe_q[11];
  assign fe_step_o    = word_pipe_q[6];

  // LINE AND FIELD GENERATORS
  logic period_start;
  logic [NUM_SLOTS-1:0][NumComparators-1:0][ConfigIndexW-1:0] cmp_index;

  assign period_start = state_q == BIST_START || state_q == BIST_COMMIT;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lvt_bist_line #(
        .SPC(SPC)
    ) u_line (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .seed_load_i(seed_load),
        .seed_i     (gen_seed(bist_seed_i, GenLine0 + s)),
        .step_i     (word_pipe_q[3] && session_q == SESSION_SLOT),
        .level_o    (line_level_o[s]),
        .edge_o     (line_edge_o[s])
    );

    lvt_bist_field #(
        .SPC           (SPC),
        .DECISION_LANES(DECISION_LANES)
    ) u_field (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .seed_load_i(seed_load),
        .seed_i     (gen_seed(bist_seed_i, GenField0 + s)),
        .clear_i    (period_start),
        .step_i     (word_pipe_q[6] && session_q == SESSION_TREE),
        .cmp_cfg_i  (cmp_cfg_o[s]),
        .cmp_index_i(cmp_index[s]),
        .lane_o     (fe_gen_lane_o[s]),
        .marker_o   (fe_gen_marker_o[s])
    );
  end

  // QUALIFIER AND CONFIGURATION GENERATORS
  localparam int unsigned SpcW = $clog2(SPC);

  logic [GenW-1:0] qual_gen_q;
  logic [GenW-1:0] config_gen_q;
  logic            qual_step;
  logic            config_step;

  assign qual_step   = word_pipe_q[7] && session_q == SESSION_TREE;
  assign config_step = state_q == BIST_LOAD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_gen_q   <= '0;
      config_gen_q <= '0;
    end else if (seed_load) begin
      qual_gen_q   <= gen_seed(bist_seed_i, GenQual);
      config_gen_q <= gen_seed(bist_seed_i, GenConfig);
    end else begin
      if (qual_step) qual_gen_q <= gen_jump(qual_gen_q);
      if (config_step) config_gen_q <= gen_jump(config_gen_q);
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQualifiers; q++) begin
      qual_valid_o[q] = qual_step && (qual_gen_q[2*q] || qual_gen_q[2*q+1]);
      qual_pos_o[q]   = qual_valid_o[q] ? PosW'(qual_gen_q[4+4*q+:SpcW]) : '0;
    end
  end

  // Odd periods take the deterministic masks, and the period number picks the set.
  localparam int unsigned PeriodNumberW = lvt_bist_det_pkg::DetSetW + 1;

  logic [PeriodNumberW-1:0] period_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_number_q <= '0;
    end else if (seed_load) begin
      period_number_q <= '0;
    end else if (load_last) begin
      period_number_q <= period_number_q + 1'b1;
    end
  end

  lvt_bist_load #(
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (state_q == BIST_START),
      .load_i       (config_step),
      .word_i       (config_gen_q),
      .det_i        (period_number_q[0]),
      .det_set_i    (period_number_q[PeriodNumberW-1:1]),
      .last_o       (load_last),
      .cmp_cfg_o    (cmp_cfg_o),
      .cmp_index_o  (cmp_index),
      .cond_cfg_o   (cond_cfg_o),
      .branch_cfg_o (branch_cfg_o),
      .counter_cfg_o(counter_cfg_o),
      .timer_cfg_o  (timer_cfg_o),
      .holdoff_cfg_o(holdoff_cfg_o)
  );

  // RECORD MISR
  logic [RecMisrW-1:0] record_term;
  logic                rec_take;
  logic [RecMisrW-1:0] rec_misr_q;

  lvt_bist_record #(
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (word_pipe_q[11] && session_q == SESSION_TREE),
      .cmp_event_i   (cmp_event_i),
      .cmp_level_i   (cmp_level_i),
      .fire_i        (fire_i),
      .source_i      (source_i),
      .field_i       (field_i),
      .arm_state_i   (arm_state_i),
      .state_i       (state_i),
      .trigger_i     (trigger_i),
      .trig_pos_i    (trig_pos_i),
      .trig_state_i  (trig_state_i),
      .trig_source_i (trig_source_i),
      .trig_field_i  (trig_field_i),
      .rearm_i       (rearm_i),
      .rearm_pos_i   (rearm_pos_i),
      .step_overrun_i(step_overrun_i),
      .obs_i         (test_obs_i),
      .term_o        (record_term),
      .step_o        (rec_take)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_misr_q <= '0;
    end else begin
      if (state_q == BIST_START) begin
        rec_misr_q <= '0;
      end else if (rec_take) begin
        rec_misr_q <= {rec_misr_q[RecMisrW-2:0], 1'b0}
                    ^ (rec_misr_q[RecMisrW-1] ? RecMisrW'(MisrTaps) : '0) ^ record_term;
      end else if (state_q == BIST_SHIFT && session_q == SESSION_TREE) begin
        rec_misr_q <= {rec_misr_q[RecMisrW-2:0], 1'b0};
      end
    end
  end

  // SIGNATURES
  logic [NUM_SLOTS-1:0][SigW-1:0] sig_fe_q;
  logic [     SigW-1:0]           sig_rec_q;
  logic                           clear_own;
  logic                           shift_fe;
  logic                           shift_rec;

  assign clear_own = state_q == BIST_START;
  assign shift_fe  = state_q == BIST_SHIFT && session_q == SESSION_SLOT;
  assign shift_rec = state_q == BIST_SHIFT && session_q == SESSION_TREE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_fe_q  <= '0;
      sig_rec_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (clear_own && session_q == SESSION_SLOT) begin
          sig_fe_q[s] <= '0;
        end else if (shift_fe) begin
          sig_fe_q[s] <= sig_step(sig_fe_q[s], fe_serial_i[s]);
        end
      end
      if (clear_own && session_q == SESSION_TREE) begin
        sig_rec_q <= '0;
      end else if (shift_rec) begin
        sig_rec_q <= sig_step(sig_rec_q, rec_misr_q[RecMisrW-1]);
      end
    end
  end

  assign bist_sig_fe_o  = sig_fe_q;
  assign bist_sig_rec_o = sig_rec_q;

  // ASSERTIONS
  `LVT_ASSERT(StartNeedsLength, seed_load |-> bist_length_i != '0 && 32'(bist_length_i) <= 65536)
  `LVT_ASSERT(BusyAfterStart, seed_load |=> bist_busy_o)
  `LVT_ASSERT(DoneEndsSession, bist_done_o |=> !bist_busy_o)
  `LVT_ASSERT(CommitWhileBusy, bist_commit_o |-> bist_busy_o)
  `LVT_ASSERT(WordsWhileBusy, test_word_o |-> bist_busy_o)
  `LVT_ASSERT(WordCountInRange, 32'(remaining_q) <= 65536)
  `LVT_ASSERT(PeriodInRange, 32'(period_left_q) <= PeriodWords)
  `LVT_ASSERT(NoWordsLeftAtShift, state_q == BIST_SHIFT |-> remaining_q == '0)
  `LVT_ASSERT(SessionWordAtStamp, rec_take |-> seq_valid_i)
  `LVT_ASSERT(SeededGenerators, busy_q |-> qual_gen_q != '0 && config_gen_q != '0)

endmodule
