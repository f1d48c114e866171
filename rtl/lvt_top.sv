// Top level of the trigger engine, parameterized for every build.
module lvt_top
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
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

    // Samples
    input  logic [NUM_CHANNELS-1:0][SPC-1:0] sample_i,
    input  logic                             sample_valid_i,
    output logic                             sample_ready_o,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Trigger
    output logic    trigger_o,
    output record_t record_o,
    output logic    irq_o
);

  `include "lvt_assert.svh"

  // RESET
  // The synchronizer sits in the top control block further down.
  logic rst_n;

  // CONFIGURATION AND CONTROL
  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_cfg;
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

  // Sequencer and stamp status
  arm_state_e                                            arm_state;
  logic         [        StateW-1:0]                     seq_state;
  logic                                                  overrun;
  logic         [              31:0]                     trig_count;
  record_t                                               last_record;
  logic                                                  last_valid;
  logic         [           TsW-1:0]                     rearm_ts;
  logic                                                  rearm_valid;
  logic                                                  single_trigger;
  logic         [     NUM_SLOTS-1:0]                     slot_enable;
  logic         [     NUM_SLOTS-1:0]                     slot_restart;
  logic         [     NUM_SLOTS-1:0]                     slot_run;

  // Self-test control
  logic                                                  bist_start;
  logic                                                  bist_session;
  logic         [       LengthW-1:0]                     bist_length;
  logic         [          GenW-1:0]                     bist_seed;
  logic                                                  bist_busy;
  logic                                                  overrun_error;
  logic         [     NUM_SLOTS-1:0]                     run_status;
  logic                                                  bist_done;
  logic                                                  bist_commit;
  logic                                                  bist_end;
  logic         [     NUM_SLOTS-1:0][          SigW-1:0] bist_sig_fe;
  logic         [          SigW-1:0]                     bist_sig_rec;
  logic                                                  test_word;
  logic                                                  test_session;
  logic                                                  stamp_word;
  logic                                                  step_overrun;
  logic [RecMisrW-1:0]                                   test_obs;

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
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .arm_state_i     (arm_state),
      .state_i         (seq_state),
      .overrun_i       (overrun_error),
      .trig_count_i    (trig_count),
      .last_record_i   (last_record),
      .last_valid_i    (last_valid),
      .rearm_ts_i      (rearm_ts),
      .rearm_valid_i   (rearm_valid),
      .single_trigger_i(single_trigger),
      .slot_run_i      (run_status),
      .bist_start_o    (bist_start),
      .bist_session_o  (bist_session),
      .bist_length_o   (bist_length),
      .bist_seed_o     (bist_seed),
      .bist_busy_i     (bist_busy),
      .bist_done_i     (bist_done),
      .bist_commit_i   (bist_commit),
      .bist_end_i      (bist_end),
      .bist_sig_fe_i   (bist_sig_fe),
      .bist_sig_rec_i  (bist_sig_rec),
      .glitch_o        (glitch_cfg),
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
      .irq_o           (irq_o)
  );

  // SAMPLE PORT READY
  logic sample_ready;

  assign sample_ready_o = sample_ready;

  // FRONT END
  word_tag_t                                            line_tag;
  logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_level;
  logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_edge;
  logic      [NumQualifiers-1:0]                        qual_valid;
  logic      [NumQualifiers-1:0][    PosW-1:0]          qual_pos;

  lvt_front #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SPC         (SPC),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_front (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sample_i      (sample_i),
      .sample_valid_i(sample_valid_i),
      .sample_ready_i(sample_ready),
      .test_busy_i   (bist_busy),
      .test_word_i   (test_word),
      .epoch_i       (epoch),
      .glitch_i      (glitch_cfg),
      .slot_cfg_i    (slot_cfg),
      .qual_cfg_i    (qual_cfg),
      .line_tag_o    (line_tag),
      .line_level_o  (line_level),
      .line_edge_o   (line_edge),
      .qual_valid_o  (qual_valid),
      .qual_pos_o    (qual_pos)
  );

  // SLOTS
  word_tag_t  [NUM_SLOTS-1:0]                          fe_tag;
  fe_lane_t   [NUM_SLOTS-1:0][DECISION_LANES-1:0]      fe_lane;
  fe_marker_t [NUM_SLOTS-1:0][    NumMarkers-1:0]      fe_marker;
  logic                                                line_override;
  logic       [NUM_SLOTS-1:0][      NumLines-1:0][SPC-1:0] test_level;
  logic       [NUM_SLOTS-1:0][      NumLines-1:0][SPC-1:0] test_edge;
  fe_mode_e                                            fe_mode;
  logic                                                fe_step;
  fe_lane_t   [NUM_SLOTS-1:0][DECISION_LANES-1:0]      fe_gen_lane;
  fe_marker_t [NUM_SLOTS-1:0][    NumMarkers-1:0]      fe_gen_marker;
  logic       [NUM_SLOTS-1:0]                          fe_serial;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lvt_slot #(
        .SPC           (SPC),
        .DECISION_LANES(DECISION_LANES)
    ) u_slot (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .enable_i   (slot_enable[s]),
        .restart_i  (slot_restart[s]),
        .cfg_i      (slot_cfg[s]),
        .tag_i      (line_tag),
        .level_i    (line_level[s]),
        .edge_i     (line_edge[s]),
        .line_override_i(line_override),
        .test_level_i   (test_level[s]),
        .test_edge_i    (test_edge[s]),
        .fe_mode_i      (fe_mode),
        .fe_step_i      (fe_step),
        .fe_gen_lane_i  (fe_gen_lane[s]),
        .fe_gen_marker_i(fe_gen_marker[s]),
        .fe_serial_o    (fe_serial[s]),
        .fe_tag_o   (fe_tag[s]),
        .fe_lane_o  (fe_lane[s]),
        .fe_marker_o(fe_marker[s])
    );
  end

  // TOP CONTROL AND TEST POINTS
  logic                                                  stamp_commit;
  logic                                                  tree_hold;
  logic                                                  test_config;
  logic         [     NUM_SLOTS-1:0]                     tree_restart;
  logic         [     NUM_SLOTS-1:0]                     tree_slot_enable;
  logic         [ NumQualifiers-1:0]                     test_qual_valid;
  logic         [ NumQualifiers-1:0][          PosW-1:0] test_qual_pos;
  logic         [ NumQualifiers-1:0]                     tree_qual_valid;
  logic         [ NumQualifiers-1:0][          PosW-1:0] tree_qual_pos;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] test_cmp_cfg;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     test_cond_cfg;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] test_branch_cfg;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     test_counter_cfg;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     test_timer_cfg;
  holdoff_cfg_t                                          test_holdoff_cfg;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] use_cmp_cfg;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     use_cond_cfg;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] use_branch_cfg;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     use_counter_cfg;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     use_timer_cfg;
  holdoff_cfg_t                                          use_holdoff_cfg;

  lvt_top_ctrl #(
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rst_no            (rst_n),
      .overrun_i         (overrun),
      .slot_run_i        (slot_run),
      .overrun_o         (overrun_error),
      .slot_run_o        (run_status),
      .bist_start_i      (bist_start),
      .bist_busy_i       (bist_busy),
      .bist_done_i       (bist_done),
      .commit_i          (commit),
      .sample_ready_o    (sample_ready),
      .stamp_commit_o    (stamp_commit),
      .slot_enable_i     (slot_enable),
      .slot_restart_i    (slot_restart),
      .tree_hold_i       (tree_hold),
      .tree_enable_o     (tree_slot_enable),
      .tree_restart_o    (tree_restart),
      .test_config_i     (test_config),
      .qual_valid_i      (qual_valid),
      .qual_pos_i        (qual_pos),
      .cmp_cfg_i         (cmp_cfg),
      .cond_cfg_i        (cond_cfg),
      .branch_cfg_i      (branch_cfg),
      .counter_cfg_i     (counter_cfg),
      .timer_cfg_i       (timer_cfg),
      .holdoff_cfg_i     (holdoff_cfg),
      .test_qual_valid_i (test_qual_valid),
      .test_qual_pos_i   (test_qual_pos),
      .test_cmp_cfg_i    (test_cmp_cfg),
      .test_cond_cfg_i   (test_cond_cfg),
      .test_branch_cfg_i (test_branch_cfg),
      .test_counter_cfg_i(test_counter_cfg),
      .test_timer_cfg_i  (test_timer_cfg),
      .test_holdoff_cfg_i(test_holdoff_cfg),
      .qual_valid_o      (tree_qual_valid),
      .qual_pos_o        (tree_qual_pos),
      .cmp_cfg_o         (use_cmp_cfg),
      .cond_cfg_o        (use_cond_cfg),
      .branch_cfg_o      (use_branch_cfg),
      .counter_cfg_o     (use_counter_cfg),
      .timer_cfg_o       (use_timer_cfg),
      .holdoff_cfg_o     (use_holdoff_cfg)
  );

  // CONDITION TREE
  word_tag_t                                            tree_tag;
  logic      [NUM_CONDITIONS-1:0][SPC-1:0]              fire;
  logic      [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source;
  field_id_e [NUM_CONDITIONS-1:0][SPC-1:0]              field;
  logic      [     NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event;
  logic      [     NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level;
  cmp_obs_t  [     NUM_SLOTS-1:0][NumComparators-1:0]          cmp_state;

  lvt_tree #(
      .NUM_SLOTS     (NUM_SLOTS),
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_tree (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .slot_enable_i (tree_slot_enable),
      .slot_restart_i(tree_restart),
      .cmp_cfg_i    (use_cmp_cfg),
      .cond_cfg_i   (use_cond_cfg),
      .tag_i        (fe_tag[0]),
      .fe_lane_i    (fe_lane),
      .fe_marker_i  (fe_marker),
      .qual_valid_i (tree_qual_valid),
      .qual_pos_i   (tree_qual_pos),
      .tag_o        (tree_tag),
      .fire_o       (fire),
      .source_o     (source),
      .field_o      (field),
      .cmp_event_o  (cmp_event),
      .cmp_level_o  (cmp_level),
      .cmp_state_o  (cmp_state)
  );

  // SEQUENCER
  word_tag_t               seq_tag;
  logic                    seq_trigger;
  logic      [   PosW-1:0] trig_pos;
  logic      [ StateW-1:0] trig_state;
  logic      [SourceW-1:0] trig_source;
  field_id_e               trig_field;
  logic                    rearm;
  logic      [   PosW-1:0] rearm_pos;

  lvt_seq #(
      .NUM_SLOTS     (NUM_SLOTS),
      .SPC           (SPC),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .commit_i     (commit),
      .disarm_i     (disarm),
      .epoch_i      (epoch),
      .single_shot_i(single_shot),
      .test_i       (test_session),
      .branch_cfg_i (use_branch_cfg),
      .counter_cfg_i(use_counter_cfg),
      .timer_cfg_i  (use_timer_cfg),
      .holdoff_cfg_i(use_holdoff_cfg),
      .slot_cfg_i   (slot_cfg),
      .cond_cfg_i   (use_cond_cfg),
      .tag_i        (tree_tag),
      .fire_i       (fire),
      .source_i     (source),
      .field_i      (field),
      .line_tag_i   (line_tag),
      .tag_o        (seq_tag),
      .trigger_o    (seq_trigger),
      .trig_pos_o   (trig_pos),
      .trig_state_o (trig_state),
      .trig_source_o(trig_source),
      .trig_field_o (trig_field),
      .rearm_o      (rearm),
      .rearm_pos_o  (rearm_pos),
      .arm_state_o  (arm_state),
      .state_o      (seq_state),
      .overrun_o    (overrun),
      .step_overrun_o(step_overrun),
      .slot_enable_o(slot_enable),
      .slot_restart_o(slot_restart),
      .slot_run_o   (slot_run),
      .test_obs_o   (test_obs)
  );

  // TIMESTAMP AND RECORD
  lvt_stamp #(
      .SPC(SPC)
  ) u_stamp (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .commit_i        (stamp_commit),
      .disarm_i        (disarm),
      .epoch_i         (epoch),
      .single_shot_i   (single_shot),
      .test_i          (stamp_word),
      .tag_i           (seq_tag),
      .trigger_i       (seq_trigger),
      .trig_pos_i      (trig_pos),
      .trig_state_i    (trig_state),
      .trig_source_i   (trig_source),
      .trig_field_i    (trig_field),
      .rearm_i         (rearm),
      .rearm_pos_i     (rearm_pos),
      .trigger_o       (trigger_o),
      .record_o        (record_o),
      .trig_count_o    (trig_count),
      .last_record_o   (last_record),
      .last_valid_o    (last_valid),
      .rearm_ts_o      (rearm_ts),
      .rearm_valid_o   (rearm_valid),
      .single_trigger_o(single_trigger)
  );

  // SELF-TEST
  lvt_bist #(
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .DECISION_LANES(DECISION_LANES)
  ) u_bist (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .bist_start_i   (bist_start),
      .bist_session_i (bist_session),
      .bist_length_i  (bist_length),
      .bist_seed_i    (bist_seed),
      .bist_busy_o    (bist_busy),
      .bist_done_o    (bist_done),
      .bist_commit_o  (bist_commit),
      .bist_end_o     (bist_end),
      .bist_sig_fe_o  (bist_sig_fe),
      .bist_sig_rec_o (bist_sig_rec),
      .test_word_o    (test_word),
      .test_o         (test_session),
      .stamp_word_o   (stamp_word),
      .line_override_o(line_override),
      .line_level_o   (test_level),
      .line_edge_o    (test_edge),
      .fe_mode_o      (fe_mode),
      .fe_step_o      (fe_step),
      .fe_gen_lane_o  (fe_gen_lane),
      .fe_gen_marker_o(fe_gen_marker),
      .fe_serial_i    (fe_serial),
      .tree_hold_o    (tree_hold),
      .test_config_o  (test_config),
      .qual_valid_o   (test_qual_valid),
      .qual_pos_o     (test_qual_pos),
      .cmp_cfg_o      (test_cmp_cfg),
      .cond_cfg_o     (test_cond_cfg),
      .branch_cfg_o   (test_branch_cfg),
      .counter_cfg_o  (test_counter_cfg),
      .timer_cfg_o    (test_timer_cfg),
      .holdoff_cfg_o  (test_holdoff_cfg),
      .cmp_event_i    (cmp_event),
      .cmp_level_i    (cmp_level),
      .cmp_state_i    (cmp_state),
      .fire_i         (fire),
      .source_i       (source),
      .field_i        (field),
      .seq_valid_i    (seq_tag.valid),
      .arm_state_i    (arm_state),
      .state_i        (seq_state),
      .trigger_i      (seq_trigger),
      .trig_pos_i     (trig_pos),
      .trig_state_i   (trig_state),
      .trig_source_i  (trig_source),
      .trig_field_i   (trig_field),
      .rearm_i        (rearm),
      .rearm_pos_i    (rearm_pos),
      .step_overrun_i (step_overrun),
      .test_obs_i     (test_obs)
  );

  // ASSERTIONS
  `LVT_ASSERT_CLK(a_ready_outside_session, clk_i, rst_n,
                  sample_ready_o == (pready_o && !bist_busy))
  `LVT_ASSERT_CLK(a_ready_low_after_start, clk_i, rst_n, bist_start |=> !sample_ready_o)
  `LVT_ASSERT_CLK(a_ready_after_session, clk_i, rst_n, bist_done |=> sample_ready_o)
  `LVT_ASSERT_CLK(a_trigger_quiet_after_disarm, clk_i, rst_n, disarm |=> !trigger_o)

  // Slots run in lockstep, so only slot 0 passes its tag on.
  for (genvar s = 1; s < NUM_SLOTS; s++) begin : g_tag_check
    `LVT_ASSERT_CLK(a_slot_tags_match, clk_i, rst_n, fe_tag[s] == fe_tag[0])
  end

endmodule
