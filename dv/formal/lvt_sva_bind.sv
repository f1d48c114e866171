// Binds the port properties of the formal harnesses into every simulation of the design.
bind lvt_top lvt_top_props #(
    .SPC(SPC)
) u_top_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .sample_valid_i(sample_valid_i),
    .sample_ready_o(sample_ready_o),
    .test_busy_i   (bist_busy),
    .trigger_o     (trigger_o),
    .record_o      (record_o)
);

bind lvt_seq lvt_seq_props #(
    .NUM_SLOTS     (NUM_SLOTS),
    .SPC           (SPC),
    .NUM_STATES    (NUM_STATES),
    .NUM_COUNTERS  (NUM_COUNTERS),
    .NUM_TIMERS    (NUM_TIMERS),
    .NUM_CONDITIONS(NUM_CONDITIONS)
) u_seq_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .commit_i     (commit_i),
    .disarm_i     (disarm_i),
    .epoch_i      (epoch_i),
    .single_shot_i(single_shot_i),
    .test_i       (test_i),
    .holdoff_cfg_i(holdoff_cfg_i),
    .tag_i        (tag_i),
    .fire_i       (fire_i),
    .tag_o        (tag_o),
    .trigger_o    (trigger_o),
    .trig_pos_o   (trig_pos_o),
    .trig_state_o (trig_state_o),
    .rearm_o      (rearm_o),
    .rearm_pos_o  (rearm_pos_o),
    .arm_state_o  (arm_state_o),
    .state_o      (state_o)
);

bind lvt_cmp lvt_cmp_props #(
    .SPC           (SPC),
    .DECISION_LANES(DECISION_LANES)
) u_cmp_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .enable_i  (enable_i),
    .restart_i (restart_i),
    .valid_i   (valid_i),
    .cfg_i     (cfg_i),
    .lane_i    (lane_i),
    .marker_i  (marker_i),
    .event_o   (event_o),
    .level_o   (level_o),
    .lanes_ok_o()
);

bind lvt_stamp lvt_stamp_props #(
    .SPC(SPC)
) u_stamp_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .commit_i        (commit_i),
    .disarm_i        (disarm_i),
    .epoch_i         (epoch_i),
    .single_shot_i   (single_shot_i),
    .test_i          (test_i),
    .tag_i           (tag_i),
    .trigger_i       (trigger_i),
    .trig_pos_i      (trig_pos_i),
    .trig_state_i    (trig_state_i),
    .trig_source_i   (trig_source_i),
    .trig_field_i    (trig_field_i),
    .rearm_i         (rearm_i),
    .rearm_pos_i     (rearm_pos_i),
    .trigger_o       (trigger_o),
    .record_o        (record_o),
    .trig_count_o    (trig_count_o),
    .last_record_o   (last_record_o),
    .last_valid_o    (last_valid_o),
    .rearm_ts_o      (rearm_ts_o),
    .rearm_valid_o   (rearm_valid_o),
    .single_trigger_o(single_trigger_o)
);

bind lvt_regs lvt_regs_props #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .SPC           (SPC),
    .NUM_SLOTS     (NUM_SLOTS),
    .NUM_STATES    (NUM_STATES),
    .NUM_COUNTERS  (NUM_COUNTERS),
    .NUM_TIMERS    (NUM_TIMERS),
    .NUM_CONDITIONS(NUM_CONDITIONS),
    .DECISION_LANES(DECISION_LANES)
) u_regs_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .bist_start_o (bist_start_o),
    .bist_busy_i  (bist_busy_i),
    .bist_commit_i(bist_commit_i),
    .bist_end_i   (bist_end_i),
    .glitch_o     (glitch_o),
    .qual_cfg_o   (qual_cfg_o),
    .slot_cfg_o   (slot_cfg_o),
    .cmp_cfg_o    (cmp_cfg_o),
    .cond_cfg_o   (cond_cfg_o),
    .branch_cfg_o (branch_cfg_o),
    .counter_cfg_o(counter_cfg_o),
    .timer_cfg_o  (timer_cfg_o),
    .holdoff_cfg_o(holdoff_cfg_o),
    .single_shot_o(single_shot_o),
    .epoch_o      (epoch_o),
    .commit_o     (commit_o),
    .disarm_o     (disarm_o)
);
