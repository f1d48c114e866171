// Self-checking unit testbench of lvt_seq against the sample-by-sample reference model.
module tb_seq;
  import lvt_pkg::*;
  import seq_tb_pkg::*;

  parameter int unsigned NUM_SLOTS = 4;
  parameter int unsigned SPC = 16;
  parameter int unsigned NUM_STATES = 8;
  parameter int unsigned NUM_COUNTERS = 4;
  parameter int unsigned NUM_TIMERS = 2;
  parameter int unsigned NUM_CONDITIONS = 8;

  localparam int NS = NUM_STATES;
  localparam int NK = NUM_COUNTERS;
  localparam int NT = NUM_TIMERS;
  localparam int NC = NUM_CONDITIONS;

  typedef seq_cfg#(NS, NK, NT, NC, SPC) cfg_t;
  typedef seq_word#(NC, SPC) word_t;
  typedef seq_model#(NS, NK, NT, NC, SPC) model_t;
  typedef slot_model#(NUM_SLOTS) slot_model_t;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic commit_i = 1'b0;
  logic disarm_i = 1'b0;
  logic [EpochW-1:0] epoch_i = '0;
  logic single_shot_i = 1'b0;
  logic test_i = 1'b0;
  branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_i = '0;
  counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i = '0;
  timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i = '0;
  holdoff_cfg_t holdoff_cfg_i = '0;
  slot_cfg_t [NUM_SLOTS-1:0] slot_cfg_i = '0;
  cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_i = '0;
  word_tag_t tag_i = '0;
  logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i = '0;
  logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_i = '0;
  field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_i;
  word_tag_t tag_o;
  logic trigger_o;
  logic [PosW-1:0] trig_pos_o;
  logic [StateW-1:0] trig_state_o;
  logic [SourceW-1:0] trig_source_o;
  field_id_e trig_field_o;
  logic rearm_o;
  logic [PosW-1:0] rearm_pos_o;
  arm_state_e arm_state_o;
  logic [StateW-1:0] state_o;
  logic overrun_o;
  logic step_overrun_o;
  word_tag_t line_tag_i = '0;
  logic [NUM_SLOTS-1:0] slot_enable_o;
  logic [NUM_SLOTS-1:0] slot_restart_o;
  logic [NUM_SLOTS-1:0] slot_run_o;
  logic [lvt_bist_pkg::RecMisrW-1:0] test_obs_o;

  always #5 clk_i = ~clk_i;

  lvt_seq #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPC(SPC),
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .commit_i(commit_i),
      .disarm_i(disarm_i),
      .epoch_i(epoch_i),
      .single_shot_i(single_shot_i),
      .test_i(test_i),
      .branch_cfg_i(branch_cfg_i),
      .counter_cfg_i(counter_cfg_i),
      .timer_cfg_i(timer_cfg_i),
      .holdoff_cfg_i(holdoff_cfg_i),
      .slot_cfg_i(slot_cfg_i),
      .cond_cfg_i(cond_cfg_i),
      .tag_i(tag_i),
      .fire_i(fire_i),
      .source_i(source_i),
      .field_i(field_i),
      .line_tag_i(line_tag_i),
      .tag_o(tag_o),
      .trigger_o(trigger_o),
      .trig_pos_o(trig_pos_o),
      .trig_state_o(trig_state_o),
      .trig_source_o(trig_source_o),
      .trig_field_o(trig_field_o),
      .rearm_o(rearm_o),
      .rearm_pos_o(rearm_pos_o),
      .arm_state_o(arm_state_o),
      .state_o(state_o),
      .overrun_o(overrun_o),
      .step_overrun_o(step_overrun_o),
      .slot_enable_o(slot_enable_o),
      .slot_restart_o(slot_restart_o),
      .slot_run_o(slot_run_o),
      .test_obs_o(test_obs_o)
  );

  // OBSERVATION POINTS
  // Outside a session the observation fold holds its value, so normal operation never
  // moves it.
  int obs_errors;
  logic test_before;
  logic [lvt_bist_pkg::RecMisrW-1:0] obs_before;

  initial obs_errors = 0;

  always @(posedge clk_i) begin
    if (rst_ni && !test_before && test_obs_o !== obs_before) begin
      obs_errors++;
      if (obs_errors <= 5) $display("observation fold moved outside a session: %h", test_obs_o);
    end
    test_before <= test_i;
    obs_before  <= test_obs_o;
  end

  // TESTBENCH
  // The stimulus and checks are class methods, because Verilator inlines every
  // task of a module into its caller and the C++ compiler then spends most of
  // the build on one coroutine.
  class bench;

    // DRIVER, MODEL STEP AND SCOREBOARD

    model_t model;
    cfg_t pending_cfg;
    bit commit_prev;
    bit session_end_prev;  // DISARM during a session, which also opens an epoch
    word_t prev_word;
    bit [EpochW-1:0] epoch;
    int stale_left;  // words still tagged with the old epoch after a commit
    bit [EpochW-1:0] stale_epoch;

    bit session_test;  // self-test session flag for the next clocks

    bit have_expected;
    seq_result_t expected;
    word_tag_t expected_tag;

    int errors;
    int checked_words;
    int triggers_seen;
    int rearms_seen;
    int overruns_seen;
    int step_overruns_seen;
    int resets_done;
    seq_result_t observed[$];  // results of current-epoch words, for directed checks

    // Slot controllers: configuration to commit, line tags and reference
    slot_model_t slot_ref;
    slot_cfg_t [NUM_SLOTS-1:0] plan_slot_cfg;
    cond_cfg_t [NUM_CONDITIONS-1:0] plan_cond_cfg;
    slot_cfg_t [NUM_SLOTS-1:0] pending_slot_cfg;
    cond_cfg_t [NUM_CONDITIONS-1:0] pending_cond_cfg;
    bit [EpochW-1:0] line_old_epoch;
    int line_lag;  // clocks until the line tags carry the new epoch
    int unsigned line_bubble_pct;
    bit line_plan[$];  // valid bits of the next line tags, ahead of the random draw
    int slot_errors;
    int slot_restarts_seen;
    bit [NUM_SLOTS-1:0] slot_restart_log[$];  // per clock, for directed checks
    bit [NUM_SLOTS-1:0] slot_enable_log[$];
    bit [NUM_SLOTS-1:0] slot_run_log[$];
    bit line_valid_log[$];

    function bit slot_active(int s, slot_cfg_t [NUM_SLOTS-1:0] slots,
                             cond_cfg_t [NUM_CONDITIONS-1:0] conds);
      if (slots[s].proto == PROTO_OFF) return 0;
      for (int k = 0; k < NC; k++) begin
        if (conds[k].enable && conds[k].slot_mask[s] && conds[k].cmp_mask[s] != 0) return 1;
      end
      return 0;
    endfunction

    // Drive this clock's line tag, step the reference and compare the slot outputs
    task slot_clock(bit commit_taken);
      bit new_active[NUM_SLOTS];
      bit [NUM_SLOTS-1:0] want_enable, want_restart, want_run;
      if (line_plan.size() > 0) line_tag_i.valid = line_plan.pop_front();
      else line_tag_i.valid = $urandom_range(0, 99) >= line_bubble_pct;
      if (line_lag > 0) begin
        line_tag_i.epoch = line_old_epoch;
        line_lag--;
      end else begin
        line_tag_i.epoch = epoch;
      end
      for (int s = 0; s < NUM_SLOTS; s++) new_active[s] = slot_active(s, slot_cfg_i, cond_cfg_i);
      slot_ref.step(commit_taken, new_active, line_tag_i.valid, line_tag_i.epoch == epoch, test_i,
                    disarm_i);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        want_enable[s]  = slot_ref.enable[s];
        want_restart[s] = slot_ref.restart[s];
        want_run[s]     = slot_ref.run[s];
      end
      #1;
      if (slot_enable_o !== want_enable || slot_restart_o !== want_restart
          || slot_run_o !== want_run) begin
        slot_errors++;
        if (slot_errors <= 20) begin
          $display("%0t MISMATCH slots: enable %b restart %b run %b, expected %b %b %b", $time,
                   slot_enable_o, slot_restart_o, slot_run_o, want_enable, want_restart, want_run);
        end
      end
      slot_restarts_seen += $countones(slot_restart_o);
      slot_restart_log.push_back(slot_restart_o);
      slot_enable_log.push_back(slot_enable_o);
      slot_run_log.push_back(slot_run_o);
      line_valid_log.push_back(line_tag_i.valid);
    endtask

    function void load_cfg(cfg_t cfg);
      for (int s = 0; s < NS; s++) begin
        for (int b = 0; b < NumBranches; b++) branch_cfg_i[s][b] = cfg.branch[s][b];
      end
      for (int k = 0; k < NK; k++) counter_cfg_i[k] = cfg.counter[k];
      for (int t = 0; t < NT; t++) timer_cfg_i[t] = cfg.timer[t];
      holdoff_cfg_i = cfg.holdoff;
      single_shot_i = cfg.single_shot;
    endfunction

    function void drive_word(word_t w);
      tag_i.valid = w.valid;
      tag_i.epoch = w.epoch;
      for (int c = 0; c < NC; c++) begin
        for (int p = 0; p < SPC; p++) begin
          fire_i[c][p]   = w.fire[c][p];
          source_i[c][p] = SourceW'(w.source[c][p]);
          field_i[c][p]  = field_id_e'(w.field[c][p]);
        end
      end
    endfunction

    function void check_outputs();
      string what;
      if (!have_expected) return;
      what = "";
      if (tag_o !== expected_tag) what = {what, " tag"};
      if (trigger_o !== expected.trigger) what = {what, " trigger"};
      if (expected.trigger && trigger_o === 1'b1) begin
        if (int'(trig_pos_o) != expected.trig_pos) what = {what, " trig_pos"};
        if (int'(trig_state_o) != expected.trig_state) what = {what, " trig_state"};
        if (int'(trig_source_o) != expected.trig_source) what = {what, " trig_source"};
        if (int'(trig_field_o) != expected.trig_field) what = {what, " trig_field"};
      end
      if (rearm_o !== expected.rearm) what = {what, " rearm"};
      if (expected.rearm && rearm_o === 1'b1 && int'(rearm_pos_o) != expected.rearm_pos) begin
        what = {what, " rearm_pos"};
      end
      if (overrun_o !== expected.overrun) what = {what, " overrun"};
      if (step_overrun_o !== expected.overrun) what = {what, " step_overrun"};
      if (int'(arm_state_o) != expected.arm) what = {what, " arm_state"};
      if (int'(state_o) != expected.state) what = {what, " state"};
      if (what != "") begin
        errors++;
        if (errors <= 20) begin
          $display(
              "%0t MISMATCH%s: tag %p exp %p dut trig=%0b@%0d st=%0d src=%0d fld=%0d rearm=%0b@%0d ovr=%0b arm=%0d state=%0d",
              $time, what, tag_o, expected_tag, trigger_o, trig_pos_o, trig_state_o, trig_source_o,
              trig_field_o, rearm_o, rearm_pos_o, overrun_o, arm_state_o, state_o);
          $display(
              "%0t      expected trig=%0b@%0d st=%0d src=%0d fld=%0d rearm=%0b@%0d ovr=%0b arm=%0d state=%0d",
              $time, expected.trigger, expected.trig_pos, expected.trig_state,
              expected.trig_source, expected.trig_field, expected.rearm, expected.rearm_pos,
              expected.overrun, expected.arm, expected.state);
        end
      end
      if (expected_tag.valid && expected_tag.epoch == epoch) begin
        checked_words++;
        observed.push_back(expected);
      end
      triggers_seen += int'(trigger_o === 1'b1);
      rearms_seen += int'(rearm_o === 1'b1);
      overruns_seen += int'(overrun_o === 1'b1);
      step_overruns_seen += int'(step_overrun_o === 1'b1);
    endfunction

    // One clock: check the previous result, drive this clock, step the model on the word of the
    // previous clock with the controls of this clock.
    task tick(word_t w, bit commit, bit disarm, cfg_t next_cfg);
      seq_result_t result;
      @(negedge clk_i);
      check_outputs();
      if (commit_prev) begin
        load_cfg(pending_cfg);
        slot_cfg_i = pending_slot_cfg;
        cond_cfg_i = pending_cond_cfg;
        line_old_epoch = epoch;
        line_lag = $urandom_range(2, 5);
        epoch = epoch + 1'b1;
        epoch_i = epoch;
      end else if (session_end_prev) begin
        line_old_epoch = epoch;
        line_lag = $urandom_range(2, 5);
        epoch = epoch + 1'b1;
        epoch_i = epoch;
      end
      commit_i = commit;
      disarm_i = disarm;
      test_i   = session_test;
      slot_clock(commit_prev);
      commit_prev = commit && !disarm;
      session_end_prev = disarm && session_test;
      if (commit && !disarm) begin
        pending_cfg = next_cfg;
        pending_slot_cfg = plan_slot_cfg;
        pending_cond_cfg = plan_cond_cfg;
      end

      drive_word(w);

      result = '{default: 0};
      if (disarm) begin
        model.disarm();
      end else if (commit) begin
        model.commit(next_cfg);
      end else if (prev_word != null && prev_word.valid && prev_word.epoch == epoch) begin
        result = model.step_word(prev_word);
      end
      result.arm = model.arm;
      result.state = (model.arm == int'(ARM_ARMED)) ? model.state : 0;
      expected = result;
      expected_tag = (prev_word == null) ? '0 : '{valid: prev_word.valid, epoch: prev_word.epoch};
      have_expected = 1;
      prev_word = w;
    endtask

    function word_t idle_word(bit valid = 1);
      word_t w;
      w = new();
      w.clear();
      w.valid = valid;
      if (stale_left > 0) begin
        w.epoch = stale_epoch;
        stale_left--;
      end else begin
        w.epoch = epoch;
      end
      return w;
    endfunction

    task do_commit(cfg_t cfg, int stale = 0);
      word_t w;
      w = idle_word(0);
      tick(w, 1, 0, cfg);
      stale_epoch = epoch;
      stale_left  = stale;
    endtask

    task do_disarm();
      tick(idle_word(0), 0, 1, null);
    endtask

    // Reset in mid-traffic, checked while asserted, then a commit in the first clock after it
    task do_reset(cfg_t cfg);
      word_t w;
      @(negedge clk_i);
      check_outputs();
      rst_ni = 1'b0;
      have_expected = 0;
      prev_word = null;
      commit_prev = 0;
      session_end_prev = 0;
      stale_left = 0;
      model.reset();
      slot_ref.reset();
      line_lag = 0;
      w = idle_word(0);
      drive_word(w);
      commit_i = 1'b0;
      disarm_i = 1'b0;
      @(negedge clk_i);
      prev_word = w;
      if (tag_o !== '0 || trigger_o !== 1'b0 || rearm_o !== 1'b0 || overrun_o !== 1'b0
          || arm_state_o !== ARM_DISARMED || state_o !== '0 || slot_enable_o !== '0
          || slot_restart_o !== '0 || slot_run_o !== '0) begin
        errors++;
        $display("%0t MISMATCH outputs not cleared by reset", $time);
      end
      rst_ni = 1'b1;
      resets_done++;
      do_commit(cfg, $urandom_range(0, 2));
    endtask

    task flush_pipe();
      repeat (3) tick(idle_word(0), 0, 0, null);
    endtask

    // DIRECTED CASES

    int directed_failures;

    function void expect_that(bit ok, string name);
      if (!ok) begin
        directed_failures++;
        $display("DIRECTED FAIL: %s", name);
      end
    endfunction

    // Commit cfg, send the given words, then wait for the results to drain
    task run_words(cfg_t cfg, word_t words[$]);
      do_commit(cfg, 0);
      tick(idle_word(0), 0, 0, null);
      observed.delete();
      foreach (words[i]) begin
        words[i].epoch = epoch;
        tick(words[i], 0, 0, null);
      end
      flush_pipe();
    endtask

    function word_t quiet_word();
      word_t w;
      w = new();
      w.clear();
      w.valid = 1;
      return w;
    endfunction

    function word_t fire_at(int cond, int positions[$], word_t w = null);
      if (w == null) begin
        w = new();
        w.clear();
        w.valid = 1;
      end
      foreach (positions[i]) w.fire[cond][positions[i]] = 1;
      return w;
    endfunction

    task directed_steps();
      cfg_t  cfg;
      word_t words[$];
      cfg = new();
      cfg.clear();
      for (int s = 0; s < NS; s++) cfg.set_branch(s, 0, BR_COND, 0, ACT_ADVANCE, (s + 1) % NS);
      cfg.set_branch(0, 1, BR_TIMEOUT, 0, ACT_TRIGGER);
      cfg.timer[0].state  = '0;
      cfg.timer[0].length = TimeW'(SPC);
      words.push_back(fire_at(0, {1, 3, 5, 7}));
      words.push_back(fire_at(0, {0, 1, 2, 3, 4}));
      repeat (3) words.push_back(quiet_word());
      run_words(cfg, words);
      expect_that(observed.size() == 5, "steps: word count");
      if (observed.size() == 5) begin
        expect_that(!observed[0].overrun && observed[0].state == 4 % NS,
                    "steps: four steps, no overrun");
        expect_that(observed[1].overrun && observed[1].state == 0, "steps: fifth step overruns");
        expect_that(!observed[2].trigger, "steps: no early timeout");
        expect_that(
            observed[3].trigger && observed[3].trig_pos == 0 && observed[3].trig_source == 6,
            "steps: re-entered state times out one word later");
      end
    endtask

    task directed_counters();
      int expected_pos[3] = '{4, 5, 7};
      for (int limit = 1; limit <= 3; limit++) begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 0, ACT_ADVANCE, 1);
        cfg.set_branch(1, 0, BR_COUNTER, 0, ACT_TRIGGER);
        cfg.counter[0].state = StateW'(1);
        cfg.counter[0].cond  = CondW'(1);
        cfg.counter[0].limit = LimitW'(limit);
        words.push_back(fire_at(1, {2, 4, 5, 7}, fire_at(0, {2})));
        run_words(cfg, words);
        expect_that(
            observed.size() == 1 && observed[0].trigger
                    && observed[0].trig_pos == expected_pos[limit-1] && observed[0].trig_state == 1
                    && observed[0].trig_source == 1,
            $sformatf("counter limit %0d in one word", limit));
      end

      // Count carried into the next word
      begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 0, ACT_ADVANCE, 1);
        cfg.set_branch(1, 0, BR_COUNTER, 0, ACT_TRIGGER);
        cfg.counter[0].state = StateW'(1);
        cfg.counter[0].cond  = CondW'(1);
        cfg.counter[0].limit = LimitW'(3);
        words.push_back(fire_at(1, {2, 4}, fire_at(0, {2})));
        words.push_back(fire_at(1, {1, 3}));
        run_words(cfg, words);
        expect_that(
            observed.size() == 2 && !observed[0].trigger && observed[1].trigger
                    && observed[1].trig_pos == 3,
            "counter limit 3 across words");
      end

      // Counter of state 0 counted from sample 0 of the arming
      begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COUNTER, 1, ACT_TRIGGER);
        cfg.counter[1].state = '0;
        cfg.counter[1].cond  = CondW'(2);
        cfg.counter[1].limit = LimitW'(2);
        words.push_back(fire_at(2, {0, 6}));
        run_words(cfg, words);
        expect_that(observed.size() == 1 && observed[0].trigger && observed[0].trig_pos == 6,
                    "counter limit 2 from the arming");
      end
    endtask

    task directed_time_holdoff();
      // Trigger at 5, holdoff SPC + 3, re-arm sample R = SPC + 8
      for (int delta = -1; delta <= 1; delta++) begin
        cfg_t cfg;
        word_t words[$];
        int rearm_sample;
        int match_sample;
        int trig_word;
        int rearm_word;
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 0, ACT_TRIGGER);
        cfg.holdoff.length = TimeW'(SPC + 3);
        rearm_sample = 5 + SPC + 3;
        match_sample = rearm_sample + delta;
        for (int i = 0; i < 4; i++) words.push_back(quiet_word());
        words[0].fire[0][5] = 1;
        words[match_sample/SPC].fire[0][match_sample%SPC] = 1;
        run_words(cfg, words);
        trig_word  = -1;
        rearm_word = -1;
        foreach (observed[i]) begin
          if (observed[i].trigger && i > 0 && trig_word < 0) trig_word = i;
          if (observed[i].rearm && rearm_word < 0) rearm_word = i;
        end
        expect_that(observed.size() == 4 && observed[0].trigger && observed[0].trig_pos == 5,
                    "time holdoff: first trigger");
        expect_that(
            rearm_word == rearm_sample / SPC && observed[rearm_word].rearm_pos == rearm_sample % SPC,
            $sformatf("time holdoff: re-arm position (match %0d)", delta));
        if (delta < 0) begin
          expect_that(trig_word == -1, "time holdoff: match one sample early is lost");
        end else begin
          expect_that(
              trig_word == match_sample / SPC && observed[trig_word].trig_pos == match_sample % SPC,
              $sformatf("time holdoff: match at re-arm offset %0d triggers", delta));
        end
      end
    endtask

    task directed_event_holdoff();
      // Event N = 1 after the time floor: the event does not trigger, the next one does
      begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 1, ACT_TRIGGER);
        cfg.holdoff.by_events = 1'b1;
        cfg.holdoff.cond = CondW'(1);
        cfg.holdoff.events = LimitW'(1);
        words.push_back(fire_at(1, {2}));
        words.push_back(fire_at(1, {5, 7}));
        words.push_back(quiet_word());
        run_words(cfg, words);
        expect_that(
            observed.size() == 3 && observed[0].trigger && observed[0].trig_pos == 2
                    && observed[1].rearm && observed[1].rearm_pos == 6 && observed[1].trigger
                    && observed[1].trig_pos == 7,
            "event holdoff 1: ends mid-word");
      end

      // N-th event inside the time floor: re-arm at trigger + SPC
      begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 1, ACT_TRIGGER);
        cfg.holdoff.by_events = 1'b1;
        cfg.holdoff.cond = CondW'(1);
        cfg.holdoff.events = LimitW'(1);
        words.push_back(fire_at(1, {2, 4}));
        words.push_back(fire_at(1, {1, 2}));
        run_words(cfg, words);
        expect_that(
            observed.size() == 2 && observed[1].rearm && observed[1].rearm_pos == 2
                    && observed[1].trigger && observed[1].trig_pos == 2,
            "event holdoff 1: floor at trigger + SPC");
      end

      // N-th event on the last position: re-arm at sample 0 of the next word
      begin
        cfg_t  cfg;
        word_t words[$];
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 1, ACT_TRIGGER);
        cfg.holdoff.by_events = 1'b1;
        cfg.holdoff.cond = CondW'(1);
        cfg.holdoff.events = LimitW'(2);
        words.push_back(fire_at(1, {0}));
        words.push_back(fire_at(1, {3, SPC - 1}));
        words.push_back(fire_at(1, {0}));
        run_words(cfg, words);
        expect_that(
            observed.size() == 3 && !observed[1].trigger && !observed[1].rearm
                    && observed[2].rearm && observed[2].rearm_pos == 0 && observed[2].trigger
                    && observed[2].trig_pos == 0,
            "event holdoff 2: ends on the last position");
      end
    endtask

    task directed_min_holdoff();
      for (int by_events = 0; by_events <= 1; by_events++) begin
        cfg_t cfg;
        word_t words[$];
        bit ok;
        cfg = new();
        cfg.clear();
        cfg.set_branch(0, 0, BR_COND, 0, ACT_TRIGGER);
        cfg.holdoff.by_events = by_events[0];
        cfg.holdoff.cond = '0;
        cfg.holdoff.length = TimeW'(SPC);
        cfg.holdoff.events = LimitW'(1);
        for (int i = 0; i < 6; i++) begin
          word_t w;
          w = new();
          words.push_back(w);
          words[i].clear();
          words[i].valid = 1;
          for (int p = 0; p < SPC; p++) words[i].fire[0][p] = 1;
        end
        run_words(cfg, words);
        ok = observed.size() == 6;
        foreach (observed[i]) begin
          ok &= observed[i].trigger && observed[i].trig_pos == 0;
          if (i > 0) ok &= observed[i].rearm && observed[i].rearm_pos == 0;
        end
        expect_that(ok, $sformatf("minimum holdoff SPC (by events %0d)", by_events));
      end
    endtask

    task directed_wide();
      cfg_t cfg;
      word_t words[$];
      bit any_trigger;
      cfg = new();
      cfg.clear();
      cfg.set_branch(0, 0, BR_COUNTER, 0, ACT_TRIGGER);
      cfg.set_branch(0, 1, BR_TIMEOUT, 0, ACT_TRIGGER);
      cfg.set_branch(0, 2, BR_COND, 1, ACT_TRIGGER, 0, WIN_AFTER, 0);
      cfg.counter[0].state = '0;
      cfg.counter[0].cond  = '0;
      cfg.counter[0].limit = LimitMax;
      cfg.timer[0].state   = '0;
      cfg.timer[0].length  = '1;
      for (int i = 0; i < 200; i++) begin
        word_t w;
        w = new();
        words.push_back(w);
        words[i].clear();
        words[i].valid = 1;
        for (int p = 0; p < SPC; p++) begin
          words[i].fire[0][p] = 1;
          words[i].fire[1][p] = 1;
        end
      end
      run_words(cfg, words);
      any_trigger = 0;
      foreach (observed[i]) any_trigger |= observed[i].trigger;
      expect_that(observed.size() == 200 && !any_trigger,
                  "limit 2^24 and length 2^40-1 never hit early");
    endtask

    // Timer 0 times out before the window on timer 1 opens, so branch 0 must never be taken
    task directed_passed_timeout();
      cfg_t  cfg;
      word_t words[$];
      bit    early_trigger;
      if (NT < 2) return;
      cfg = new();
      cfg.clear();
      cfg.set_branch(0, 0, BR_TIMEOUT, 0, ACT_TRIGGER, 0, WIN_AFTER, 1);
      cfg.set_branch(0, 1, BR_COND, 0, ACT_TRIGGER, 0, WIN_AFTER, 1);
      cfg.timer[0].state  = '0;
      cfg.timer[0].length = TimeW'(SPC + 3);
      cfg.timer[1].state  = '0;
      cfg.timer[1].length = TimeW'(3 * SPC + 5);
      for (int i = 0; i < 5; i++) words.push_back(quiet_word());
      words[4].fire[0][9] = 1;
      run_words(cfg, words);
      early_trigger = 0;
      for (int i = 0; i < 4 && i < observed.size(); i++) early_trigger |= observed[i].trigger;
      expect_that(
          observed.size() == 5 && !early_trigger && observed[4].trigger && observed[4].trig_pos == 9
                  && observed[4].trig_state == 0 && observed[4].trig_source == 0
                  && observed[4].trig_field == 9,
          "passed timeout never fires in the after window");
    endtask

    // Timer 0 is bound to state 1, so neither its timeout nor its windows may
    // satisfy a branch of state 0
    task directed_foreign_timer();
      cfg_t  cfg;
      word_t words[$];
      bit    early_trigger;
      cfg = new();
      cfg.clear();
      cfg.set_branch(0, 0, BR_TIMEOUT, 0, ACT_TRIGGER);
      cfg.set_branch(0, 1, BR_COND, 0, ACT_TRIGGER, 0, WIN_WITHIN, 0);
      cfg.set_branch(0, 2, BR_COND, 2, ACT_TRIGGER, 0, WIN_AFTER, 0);
      cfg.set_branch(0, 3, BR_COND, 1, ACT_TRIGGER);
      cfg.timer[0].state  = 1;
      cfg.timer[0].length = TimeW'(SPC + 3);
      for (int i = 0; i < 6; i++) words.push_back(quiet_word());
      words[0].fire[0][2] = 1;
      words[1].fire[0][1] = 1;
      words[3].fire[2][4] = 1;
      words[5].fire[1][6] = 1;
      run_words(cfg, words);
      early_trigger = 0;
      for (int i = 0; i < 5 && i < observed.size(); i++) early_trigger |= observed[i].trigger;
      expect_that(
          observed.size() == 6 && !early_trigger && observed[5].trigger && observed[5].trig_pos == 6
                  && observed[5].trig_state == 0 && observed[5].trig_source == 1,
          "timer bound to another state satisfies no branch");
    endtask

    // SLOT CONTROLLER CASES

    // Slots in the mask are referenced by condition 0, and slot 0 is switched off by its protocol
    // when it is left out, so both kinds of idle slot occur.
    function void plan_slots(bit [NUM_SLOTS-1:0] used);
      plan_slot_cfg = '0;
      plan_cond_cfg = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        plan_slot_cfg[s].proto = (s == 0 && !used[s]) ? PROTO_OFF : PROTO_SPI;
      end
      plan_cond_cfg[0].enable = 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        plan_cond_cfg[0].slot_mask[s] = 1'b1;
        plan_cond_cfg[0].cmp_mask[s]  = used[s] ? 4'b0010 : 4'b0000;
      end
    endfunction

    task settle(int clocks);
      repeat (clocks) tick(idle_word(1), 0, 0, null);
    endtask

    function void clear_slot_logs();
      slot_restart_log.delete();
      slot_enable_log.delete();
      slot_run_log.delete();
      line_valid_log.delete();
    endfunction

    function int restarts_of(int s);
      int count = 0;
      foreach (slot_restart_log[i]) count += int'(slot_restart_log[i][s]);
      return count;
    endfunction

    // Index of the first logged clock with a restart, or -1
    function int first_restart();
      foreach (slot_restart_log[i]) begin
        if (slot_restart_log[i] != '0) return i;
      end
      return -1;
    endfunction

    // Logged words whose result left with slot s out of RUN
    function int run_gaps_of(int s);
      int count = 0;
      for (int k = slot_model_t::RunLag; k < slot_run_log.size(); k++) begin
        count += int'(!slot_run_log[k][s] && line_valid_log[k-slot_model_t::RunLag]);
      end
      return count;
    endfunction

    task directed_slots();
      cfg_t cfg;
      bit [NUM_SLOTS-1:0] first, second;
      int restart_at;
      bit every_once;
      if (NUM_SLOTS < 2) return;
      cfg = new();
      cfg.clear();
      line_bubble_pct = 30;
      first = NUM_SLOTS'(1);
      second = NUM_SLOTS'(2);

      plan_slots(first);
      do_commit(cfg);
      settle(20);
      expect_that(slot_enable_o == first && slot_run_o == first, "slots: first commit runs slot 0");

      // Commit while armed: slot 1 wakes from idle and slot 0 goes to idle. Both restart at
      // the same word, slot 0 with its enable low, and so does every slot that stays idle.
      plan_slots(second);
      clear_slot_logs();
      do_commit(cfg);
      settle(20);
      restart_at = first_restart();
      expect_that(restarts_of(1) == 1, "slots: wake restarts slot 1 once");
      expect_that(restarts_of(0) == 1, "slots: slot 0 restarts once as it goes idle");
      expect_that(
          restart_at >= 0 && slot_restart_log[restart_at] == '1
                  && slot_enable_log[restart_at] == second,
          "slots: every slot restarts at the first word of the epoch");
      expect_that(slot_enable_o == second && slot_run_o == second,
                  "slots: slot 1 runs, slot 0 idles");
      expect_that(slot_enable_log[$] == second, "slots: enables follow the commit");

      // Commit with no change: the running slot restarts and misses RUN for one word, and the
      // idle slots restart with it
      clear_slot_logs();
      do_commit(cfg);
      settle(20);
      every_once = 1;
      for (int s = 0; s < NUM_SLOTS; s++) every_once &= restarts_of(s) == 1;
      expect_that(every_once, "slots: unchanged commit restarts every slot once");
      expect_that(run_gaps_of(1) == 1 && slot_run_o == second, "slots: one word out of RUN");

      // DISARM leaves the slots alone
      clear_slot_logs();
      do_disarm();
      settle(20);
      expect_that(restarts_of(0) + restarts_of(1) == 0 && run_gaps_of(1
                  ) == 0 && slot_enable_o == second, "slots: DISARM changes nothing");
      line_bubble_pct = 20;
    endtask

    // The RESYNC word of a commit reaches the bitrec input alone, its successor after a stall
    // of 1 to 12 clocks. The RUN bits must stay low until the successor's result is at the
    // outputs, RunLag clocks after the successor is on the bitrec input.
    task directed_run_bubbles();
      cfg_t cfg;
      int   restart_at;
      int   lag;
      bit   ok;
      cfg = new();
      cfg.clear();
      lag = slot_model_t::RunLag;
      plan_slots('1);
      do_commit(cfg);
      settle(20);
      for (int gap = 1; gap <= 12; gap++) begin
        // The commit clock and the old-epoch tags go by as bubbles
        line_plan.delete();
        repeat (7) line_plan.push_back(1'b0);
        line_plan.push_back(1'b1);
        repeat (gap) line_plan.push_back(1'b0);
        repeat (lag + 4) line_plan.push_back(1'b1);
        do_commit(cfg);
        clear_slot_logs();
        settle(line_plan.size());
        restart_at = first_restart();
        ok = restart_at >= 0 && slot_restart_log[restart_at] == '1;
        for (int k = restart_at + lag; ok && k <= restart_at + gap + lag; k++) begin
          ok &= slot_run_log[k] == '0;
        end
        ok &= slot_run_log[restart_at+gap+1+lag] == '1;
        expect_that(ok, $sformatf("run bits: low through a %0d-clock stall after RESYNC", gap));
      end
    endtask

    // SELF-TEST SESSION CASES
    // In a session every slot is in TEST whatever its activity, restarts at the first word of
    // each commit and is never in RUN. Single shot is off, so the reference model runs the
    // session with single shot cleared while the DUT sees it set.

    function bit all_logged(bit [NUM_SLOTS-1:0] log_entries[$], bit [NUM_SLOTS-1:0] value,
                            int from = 0);
      for (int i = from; i < log_entries.size(); i++) begin
        if (log_entries[i] != value) return 0;
      end
      return 1;
    endfunction

    task session_commit(cfg_t cfg);
      do_commit(cfg);
      tick(idle_word(0), 0, 0, null);
      single_shot_i = 1'b1;
    endtask

    task directed_session();
      cfg_t cfg;
      word_t words[$];
      bit [NUM_SLOTS-1:0] first;
      bit [NUM_SLOTS-1:0] every;
      bit restarts_ok;
      bit ok;
      int overruns_before;
      int restart_at;
      first = NUM_SLOTS'(1);
      every = '1;
      line_bubble_pct = 30;

      // State s advances on condition 0, and state 0 also triggers on condition 1
      cfg = new();
      cfg.clear();
      for (int st = 0; st < NS; st++) cfg.set_branch(st, 0, BR_COND, 0, ACT_ADVANCE, (st + 1) % NS);
      cfg.set_branch(0, 1, BR_COND, 1, ACT_TRIGGER);

      plan_slots(first);
      do_commit(cfg);
      settle(20);

      // Session commit: every slot restarts once into TEST
      session_test = 1'b1;
      clear_slot_logs();
      session_commit(cfg);
      settle(24);
      restarts_ok = 1;
      for (int s = 0; s < NUM_SLOTS; s++) restarts_ok &= restarts_of(s) == 1;
      expect_that(restarts_ok, "session: every slot restarts once at the session commit");
      expect_that(slot_enable_o == every && all_logged(slot_enable_log, every, 12),
                  "session: every slot enabled, active or not");
      expect_that(slot_run_o == '0 && all_logged(slot_run_log, '0, 18),
                  "session: no slot reported in RUN");

      // Single shot is off: a second trigger follows the holdoff
      flush_pipe();
      observed.delete();
      words.delete();
      words.push_back(fire_at(1, {3}));
      words.push_back(quiet_word());
      words.push_back(fire_at(1, {5}));
      words.push_back(quiet_word());
      foreach (words[i]) begin
        words[i].epoch = epoch;
        tick(words[i], 0, 0, null);
      end
      flush_pipe();
      expect_that(
          observed.size() == 4 && observed[0].trigger && observed[0].arm == ARM_HOLDOFF
                      && observed[2].trigger && observed[2].trig_pos == 5,
          "session: single shot off, re-armed after the trigger");

      // Step overrun in a session word: five advances in one word
      overruns_before = step_overruns_seen;
      observed.delete();
      words.delete();
      words.push_back(fire_at(0, {0, 1, 2, 3, 4}));
      words.push_back(quiet_word());
      foreach (words[i]) begin
        words[i].epoch = epoch;
        tick(words[i], 0, 0, null);
      end
      flush_pipe();
      expect_that(
          observed.size() == 2 && observed[0].overrun && !observed[1].overrun
                      && step_overruns_seen == overruns_before + 1,
          "session: step overrun on the fifth branch of a word");

      // Second commit of the session: every slot restarts again and stays enabled throughout
      clear_slot_logs();
      session_commit(cfg);
      settle(20);
      restarts_ok = 1;
      for (int s = 0; s < NUM_SLOTS; s++) restarts_ok &= restarts_of(s) == 1;
      expect_that(restarts_ok, "session: every slot restarts at the next session commit");
      expect_that(all_logged(slot_enable_log, every),
                  "session: slots stay enabled across a commit");

      // End of the session: DISARM while the session runs, then the flag falls. The DISARM
      // opens an epoch, whose first word restarts every slot without waking it.
      clear_slot_logs();
      do_disarm();
      session_test  = 1'b0;
      single_shot_i = 1'b0;
      settle(20);
      expect_that(all_logged(slot_enable_log, '0, 1),
                  "session end: every slot idle from the clock after the DISARM");
      restart_at  = first_restart();
      restarts_ok = restart_at > 1 && slot_restart_log[restart_at] == '1;
      for (int s = 0; s < NUM_SLOTS; s++) restarts_ok &= restarts_of(s) == 1;
      expect_that(restarts_ok, "session end: every slot restarts once at the next epoch");
      expect_that(slot_run_o == '0, "session end: no slot in RUN");

      // The next commit restarts every slot and wakes them by their activity
      clear_slot_logs();
      do_commit(cfg);
      settle(20);
      ok = 1;
      for (int s = 0; s < NUM_SLOTS; s++) ok &= restarts_of(s) == 1;
      expect_that(ok && slot_enable_o == first && slot_run_o == first,
                  "after the session: the commit runs the active slot only");

      // A session that ends with its flag alone
      session_test = 1'b1;
      session_commit(cfg);
      settle(20);
      expect_that(slot_enable_o == every, "second session: every slot enabled");
      clear_slot_logs();
      session_test  = 1'b0;
      single_shot_i = 1'b0;
      settle(20);
      expect_that(all_logged(slot_enable_log, '0), "flag falls: every slot idle");
      do_disarm();
      clear_slot_logs();
      do_commit(cfg);
      settle(20);
      expect_that(slot_enable_o == first && slot_run_o == first, "after the flag: slot 0 runs");
      line_bubble_pct = 20;
    endtask

    // A counter of state 0 with limit 2^24 on a condition that fires at every sample. The
    // reference is the specification's count: the hit is the 2^24-th firing after the arming.
    task full_count();
      cfg_t cfg;
      int   words;
      int   word_index;
      int   hits;
      int   hit_word;
      int   hit_pos;
      cfg = new();
      cfg.clear();
      cfg.set_branch(0, 0, BR_COUNTER, 0, ACT_TRIGGER);
      cfg.counter[0].state = '0;
      cfg.counter[0].cond = '0;
      cfg.counter[0].limit = LimitMax;
      line_bubble_pct = 0;
      do_commit(cfg);
      settle(8);
      @(negedge clk_i);
      check_outputs();
      have_expected = 0;
      words = int'(LimitMax) / SPC;
      hits = 0;
      hit_word = -1;
      hit_pos = -1;
      tag_i.valid = 1'b1;
      tag_i.epoch = epoch;
      fire_i = '0;
      for (word_index = 0; word_index < words + 2; word_index++) begin
        fire_i[0] = (word_index < words) ? '1 : '0;
        @(negedge clk_i);
        if (trigger_o) begin
          hits++;
          hit_word = word_index - 1;
          hit_pos  = int'(trig_pos_o);
        end
      end
      tag_i.valid = 1'b0;
      fire_i = '0;
      expect_that(hits == 1 && hit_word == words - 1 && hit_pos == SPC - 1, $sformatf(
                  "counter limit 2^24: %0d hits, last in word %0d at %0d", hits, hit_word, hit_pos
                  ));
      $display("full count: %0d words, %0d hits", words, hits);
    endtask

    // RANDOM TRAFFIC

    // Slot and condition configuration for the next commit
    task random_slots();
      for (int s = 0; s < NUM_SLOTS; s++) plan_slot_cfg[s].proto = proto_e'($urandom_range(0, 5));
      for (int k = 0; k < NC; k++) begin
        plan_cond_cfg[k] = '0;
        plan_cond_cfg[k].enable = $urandom_range(0, 3) != 0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          plan_cond_cfg[k].slot_mask[s] = $urandom_range(0, 2) == 0;
          plan_cond_cfg[k].cmp_mask[s] = ($urandom_range(0, 1) == 0) ? 4'($urandom_range(0, 15)) :
              '0;
        end
      end
    endtask

    task random_config(int words_per_config);
      cfg_t cfg;
      int unsigned density[NC];
      int unsigned bubble_pct;
      cfg = new();
      if (!cfg.randomize()) $fatal(1, "randomize failed");
      for (int c = 0; c < NC; c++) begin
        unique case ($urandom_range(
            0, 5
        ))
          0: density[c] = 0;
          1: density[c] = 2;
          2: density[c] = 10;
          3: density[c] = 30;
          4: density[c] = 60;
          default: density[c] = 95;
        endcase
      end
      bubble_pct = $urandom_range(0, 3) * 10;
      line_bubble_pct = $urandom_range(0, 3) * 20;
      random_slots();
      do_commit(cfg, $urandom_range(0, 3));
      for (int i = 0; i < words_per_config; i++) begin
        word_t w;
        int unsigned roll;
        w = idle_word($urandom_range(0, 99) >= bubble_pct);
        w.randomize_word(density);
        roll = $urandom_range(0, 999);
        if (roll == 999 && $urandom_range(0, 3) == 0) begin
          do_reset(cfg);
        end else if (roll < 2) begin
          tick(w, 0, 1, null);
        end else if (roll < 5) begin
          // Commit while armed, same configuration
          tick(w, 1, 0, cfg);
          stale_epoch = epoch;
          stale_left  = $urandom_range(0, 3);
        end else begin
          tick(w, 0, 0, null);
        end
      end
    endtask

    // MAIN
    task main();
      int configs;
      int words_per_config;
      model = new();
      epoch = '0;
      errors = 0;
      slot_errors = 0;
      directed_failures = 0;
      field_i = {(NUM_CONDITIONS * SPC) {FIELD_NONE}};
      if (!$value$plusargs("configs=%d", configs)) configs = 200;
      if (!$value$plusargs("words=%d", words_per_config)) words_per_config = 300;

      slot_ref = new();
      line_bubble_pct = 20;
      plan_slot_cfg = '0;
      plan_cond_cfg = '0;
      for (int s = 0; s < NUM_SLOTS; s++) plan_slot_cfg[s].proto = PROTO_UART;
      for (int k = 0; k < NC; k++) begin
        plan_cond_cfg[k].enable = 1'b1;
        plan_cond_cfg[k].slot_mask[k%NUM_SLOTS] = 1'b1;
        plan_cond_cfg[k].cmp_mask[k%NUM_SLOTS] = 4'b0001;
      end

      repeat (3) @(negedge clk_i);
      rst_ni = 1'b1;

      directed_steps();
      directed_counters();
      directed_time_holdoff();
      directed_event_holdoff();
      directed_min_holdoff();
      directed_wide();
      directed_passed_timeout();
      directed_foreign_timer();
      directed_slots();
      directed_run_bubbles();
      directed_session();
      $display("directed cases: %0d failed, %0d mismatches so far", directed_failures, errors);

      for (int i = 0; i < configs; i++) random_config(words_per_config);
      do_disarm();
      flush_pipe();
      if ($test$plusargs("full_count")) full_count();

      $display("words checked %0d, triggers %0d, re-arms %0d, overruns %0d, resets %0d",
               checked_words, triggers_seen, rearms_seen, overruns_seen, resets_done);
      $display("model: %s", model.tallies());
      $display("slot controllers: %0d restarts, %0d mismatches", slot_restarts_seen, slot_errors);
      $display("observation fold: %0d moves outside a session", obs_errors);
      if (errors == 0 && slot_errors == 0 && directed_failures == 0 && obs_errors == 0)
        $display("tb_seq PASS");
      else begin
        $display(
            "tb_seq FAIL: %0d mismatches, %0d slot mismatches, %0d directed failures, %0d observation moves",
            errors, slot_errors, directed_failures, obs_errors);
      end
      $finish;
    endtask
  endclass

  initial begin
    bench run;
    run = new();
    run.main();
  end

endmodule
