module tb_dec
  import lvt_pkg::*;
  import dec_tb_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // HARNESS
  logic                            enable;
  slot_cfg_t                       cfg;
  word_tag_t                       tag;
  decision_t  [DECISION_LANES-1:0] decision;
  marker_t    [    NumMarkers-1:0] marker;

  fe_lane_t   [DECISION_LANES-1:0] async_lane;
  fe_marker_t [    NumMarkers-1:0] async_marker;
  fe_lane_t   [DECISION_LANES-1:0] sync_lane;
  fe_marker_t [    NumMarkers-1:0] sync_marker;
  word_tag_t                       async_tag_q;
  fe_lane_t   [DECISION_LANES-1:0] async_lane_q;
  fe_marker_t [    NumMarkers-1:0] async_marker_q;
  word_tag_t                       sync_tag_q;
  fe_lane_t   [DECISION_LANES-1:0] sync_lane_q;
  fe_marker_t [    NumMarkers-1:0] sync_marker_q;

  // The slot controller restarts a slot at the first word of a new epoch, so
  // the testbench restarts the decoders at every epoch change.
  logic [EpochW-1:0] seen_epoch_q;
  logic              restart_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_epoch_q <= '0;
    else seen_epoch_q <= tag.epoch;
  end

  assign restart_word = tag.epoch != seen_epoch_q;

  lvt_dec_async #(
      .DECISION_LANES(DECISION_LANES)
  ) u_async (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .restart_i (restart_word),
      .cfg_i     (cfg),
      .tag_i     (tag),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (async_lane),
      .marker_o  (async_marker)
  );

  lvt_fe_reg #(
      .DECISION_LANES(DECISION_LANES)
  ) u_async_reg (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tag_i   (tag),
      .lane_i  (async_lane),
      .marker_i(async_marker),
      .mode_i      (lvt_bist_pkg::FE_NORMAL),
      .step_i      (1'b0),
      .gen_lane_i  ('0),
      .gen_marker_i('0),
      .serial_o    (),
      .tag_o   (async_tag_q),
      .lane_o  (async_lane_q),
      .marker_o(async_marker_q)
  );

  lvt_dec_sync #(
      .DECISION_LANES(DECISION_LANES)
  ) u_sync (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .restart_i (restart_word),
      .cfg_i     (cfg),
      .tag_i     (tag),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (sync_lane),
      .marker_o  (sync_marker)
  );

  lvt_fe_reg #(
      .DECISION_LANES(DECISION_LANES)
  ) u_sync_reg (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tag_i   (tag),
      .lane_i  (sync_lane),
      .marker_i(sync_marker),
      .mode_i      (lvt_bist_pkg::FE_NORMAL),
      .step_i      (1'b0),
      .gen_lane_i  ('0),
      .gen_marker_i('0),
      .serial_o    (),
      .tag_o   (sync_tag_q),
      .lane_o  (sync_lane_q),
      .marker_o(sync_marker_q)
  );

  // I2C BIT RECOVERY
  tb_bitrec_i2c #(
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES)
  ) i2c_bench ();

  // EXPECTED WORD
  typedef struct {
    bit                            sync;
    word_tag_t                     tag;
    fe_lane_t [DECISION_LANES-1:0] lane;
    fe_marker_t [NumMarkers-1:0]   marker;
  } expect_t;

  expect_t expected;
  int unsigned errors;
  int unsigned checked_words;
  int unsigned checked_lanes;
  int unsigned checked_markers;
  int unsigned two_start_words;  // words with two expected frame starts
  int unsigned resets;
  int unsigned commits;
  logic [EpochW-1:0] epoch;
  int unsigned seen_id[field_id_e];  // expected events per id

  function automatic void report(string what);
    errors++;
    if (errors <= 20) $display("[%0t] MISMATCH %s", $time, what);
  endfunction

  function automatic string lane_text(fe_lane_t lane);
    return $sformatf(
        "{v%0d %s occ%0d val%0d w%0d wm%0d f%0d l%0d msb%0d e%0d %s pos%0d}",
        lane.valid,
        lane.field.name(),
        lane.occurrence,
        lane.value,
        lane.weight,
        lane.width_m1,
        lane.first,
        lane.last,
        lane.msb_first,
        lane.err_valid,
        lane.err_field.name(),
        lane.pos
    );
  endfunction

  function automatic string marker_text(fe_marker_t marker);
    return $sformatf(
        "{v%0d start%0d abort%0d %s pos%0d}",
        marker.valid,
        marker.frame_start,
        marker.abort,
        marker.field.name(),
        marker.pos
    );
  endfunction

  function automatic void count_id(field_id_e id);
    if (seen_id.exists(id)) seen_id[id]++;
    else seen_id[id] = 1;
  endfunction

  function automatic bit lane_equal(fe_lane_t got, fe_lane_t want);
    if (got.valid != want.valid || got.err_valid != want.err_valid) return 0;
    if (want.valid || want.err_valid) begin
      if (got.pos != want.pos) return 0;
    end
    if (want.valid) begin
      if (got.field != want.field || got.occurrence != want.occurrence) return 0;
      if (got.value != want.value || got.weight != want.weight) return 0;
      if (got.width_m1 != want.width_m1 || got.first != want.first) return 0;
      if (got.last != want.last || got.msb_first != want.msb_first) return 0;
    end
    if (want.err_valid && got.err_field != want.err_field) return 0;
    return 1;
  endfunction

  function automatic bit marker_equal(fe_marker_t got, fe_marker_t want);
    if (got.valid != want.valid) return 0;
    if (!want.valid) return 1;
    return got.frame_start == want.frame_start && got.abort == want.abort
        && got.field == want.field && got.pos == want.pos;
  endfunction

  // Compares the register outputs with the word driven one clock earlier.
  task automatic check_outputs();
    fe_lane_t   [DECISION_LANES-1:0] lane;
    fe_marker_t [    NumMarkers-1:0] mark;
    fe_lane_t   [DECISION_LANES-1:0] other_lane;
    fe_marker_t [    NumMarkers-1:0] other_mark;
    word_tag_t                       got_tag;

    lane = expected.sync ? sync_lane_q : async_lane_q;
    mark = expected.sync ? sync_marker_q : async_marker_q;
    other_lane = expected.sync ? async_lane_q : sync_lane_q;
    other_mark = expected.sync ? async_marker_q : sync_marker_q;
    got_tag = expected.sync ? sync_tag_q : async_tag_q;
    checked_words++;

    if (got_tag != expected.tag) begin
      report($sformatf("tag %p, expected %p", got_tag, expected.tag));
    end
    for (int i = 0; i < int'(DECISION_LANES); i++) begin
      if (expected.lane[i].valid || expected.lane[i].err_valid) checked_lanes++;
      if (expected.lane[i].valid && expected.lane[i].first) count_id(expected.lane[i].field);
      if (expected.lane[i].err_valid) count_id(expected.lane[i].err_field);
      if (!lane_equal(lane[i], expected.lane[i])) begin
        report($sformatf(
               "lane %0d %s, expected %s", i, lane_text(lane[i]), lane_text(expected.lane[i])));
      end
      if (other_lane[i].valid || other_lane[i].err_valid) begin
        report($sformatf("unselected decoder lane %0d %s", i, lane_text(other_lane[i])));
      end
    end
    if (expected.marker[0].frame_start && expected.marker[1].frame_start) two_start_words++;
    for (int m = 0; m < int'(NumMarkers); m++) begin
      if (expected.marker[m].valid) checked_markers++;
      if (expected.marker[m].valid && expected.marker[m].field != FIELD_NONE) begin
        count_id(expected.marker[m].field);
      end
      if (!marker_equal(mark[m], expected.marker[m])) begin
        report(
            $sformatf(
            "marker %0d %s, expected %s", m, marker_text(mark[m]), marker_text(expected.marker[m])
            ));
      end
      if (other_mark[m].valid) begin
        report($sformatf("unselected decoder marker %0d %s", m, marker_text(other_mark[m])));
      end
    end
  endtask

  // One clock: check what the previous word produced, then drive the next.
  task automatic cycle(input logic next_enable, input word_tag_t next_tag,
                       input decision_t [DECISION_LANES-1:0] next_decision,
                       input marker_t [NumMarkers-1:0] next_marker, input expect_t next_expected);
    @(negedge clk);
    if (rst_n) check_outputs();
    enable   = next_enable;
    tag      = next_tag;
    decision = next_decision;
    marker   = next_marker;
    expected = next_expected;
  endtask

  function automatic expect_t empty_expect(bit sync);
    expect_t e;
    e.sync = sync;
    e.tag = tag;
    e.tag.valid = 1'b0;
    e.lane = '0;
    e.marker = '0;
    return e;
  endfunction

  task automatic bubble(bit sync, bit next_enable);
    word_tag_t                      bubble_tag;
    decision_t [DECISION_LANES-1:0] no_decision;
    marker_t   [    NumMarkers-1:0] no_marker;
    expect_t                        e;
    bubble_tag = '0;
    bubble_tag.epoch = epoch;
    no_decision = '0;
    no_marker = '0;
    e = empty_expect(sync);
    e.tag = bubble_tag;
    // A bubble carries junk that must be ignored.
    for (int i = 0; i < int'(DECISION_LANES); i++) begin
      no_decision[i].valid = 1'($urandom_range(0, 1));
      no_decision[i].pos   = PosW'($urandom_range(0, SPC - 1));
    end
    no_marker[0].valid = 1'($urandom_range(0, 1));
    no_marker[0].kind  = MARK_CS_ASSERT;
    cycle(next_enable, bubble_tag, no_decision, no_marker, e);
  endtask

  task automatic apply_reset(bit sync);
    @(negedge clk);
    if (rst_n) check_outputs();
    rst_n = 1'b0;
    epoch = '0;
    enable = 1'b0;
    tag = '0;
    decision = '0;
    marker = '0;
    expected = empty_expect(sync);
    expected.tag = '0;
    repeat ($urandom_range(
        1, 3
    )) begin
      @(negedge clk);
      if (sync_tag_q != '0 || async_tag_q != '0 || sync_lane_q != '0 || async_lane_q != '0
          || sync_marker_q != '0 || async_marker_q != '0) begin
        report("field-event register not cleared in reset");
      end
    end
    rst_n = 1'b1;
    resets++;
  endtask

  // STIMULUS
  initial begin
    dec_gen          gen;
    int unsigned     num_phases;
    int unsigned     next_event;
    int unsigned     phase_index;
    phase_cfg        phase;
    longint unsigned last;

    if (!$value$plusargs("phases=%d", num_phases)) num_phases = 40;
    gen = new(SPC);
    gen.build(num_phases);
    last = gen.last_word();
    $display("tb_dec SPC=%0d DECISION_LANES=%0d: %0d phases, %0d frames, %0d events, %0d words",
             SPC, DECISION_LANES, num_phases, gen.frame_count, gen.events.size(), last);

    errors = 0;
    checked_words = 0;
    checked_lanes = 0;
    checked_markers = 0;
    two_start_words = 0;
    resets = 0;
    commits = 0;
    epoch = '0;
    cfg = gen.phases[0].slot_cfg();
    phase = gen.phases[0];
    enable = 1'b0;
    tag = '0;
    decision = '0;
    marker = '0;
    expected = empty_expect(0);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    next_event = 0;
    phase_index = 0;
    for (longint unsigned word = 0; word <= last; word++) begin
      bit                               restart;
      bit                               has_events;
      bit                               word_enable;
      int unsigned                      lanes_used;
      int unsigned                      markers_used;
      int unsigned                      expected_markers;
      word_tag_t                        word_tag;
      decision_t   [DECISION_LANES-1:0] word_decision;
      marker_t     [    NumMarkers-1:0] word_marker;
      expect_t                          e;

      // phase start and restarts
      restart = 1'b0;
      if (phase_index < gen.phases.size() && gen.phases[phase_index].start_word == word) begin
        phase = gen.phases[phase_index];
        cfg   = phase.slot_cfg();
        phase_index++;
        restart = 1'b1;
      end
      if (gen.reset_at.exists(word)) apply_reset(phase.sync);
      if (gen.cut_at.exists(word)) restart = 1'b1;
      if (restart) commits++;

      // bubbles, which may carry the new epoch
      if ($urandom_range(0, 9) < (restart ? 6 : 2)) begin
        repeat ($urandom_range(
            1, 3
        )) begin
          if (restart && $urandom_range(0, 1) == 1) begin
            epoch   = epoch + 1'b1;
            restart = 1'b0;
          end
          bubble(phase.sync, 1'($urandom_range(0, 3) != 0));
        end
      end
      if (restart) epoch = epoch + 1'b1;

      // the accepted word
      word_tag = '0;
      word_tag.valid = 1'b1;
      word_tag.epoch = epoch;
      word_decision = '0;
      word_marker = '0;
      e = empty_expect(phase.sync);
      e.tag = word_tag;
      lanes_used = 0;
      markers_used = 0;
      expected_markers = 0;
      has_events = 1'b0;
      while (next_event < gen.events.size() && gen.word_of(
          gen.events[next_event].sample
      ) == word) begin
        dec_event ev;
        ev = gen.events[next_event];
        has_events = 1'b1;
        if (ev.is_marker) begin
          if (markers_used >= NumMarkers)
            $fatal(1, "more than %0d markers in word %0d", NumMarkers, word);
          word_marker[markers_used].valid = 1'b1;
          word_marker[markers_used].kind  = ev.kind;
          word_marker[markers_used].pos   = PosW'(gen.pos_of(ev.sample));
          markers_used++;
        end else begin
          if (lanes_used >= DECISION_LANES)
            $fatal(1, "more than %0d decisions in word %0d", DECISION_LANES, word);
          word_decision[lanes_used].valid = 1'b1;
          word_decision[lanes_used].value = ev.value;
          word_decision[lanes_used].sof = ev.sof;
          word_decision[lanes_used].pos = PosW'(gen.pos_of(ev.sample));
          e.lane[lanes_used] = ev.exp_lane;
          lanes_used++;
        end
        if (ev.exp_marker.valid) begin
          if (expected_markers >= NumMarkers)
            $fatal(1, "more than %0d expected markers", NumMarkers);
          e.marker[expected_markers] = ev.exp_marker;
          expected_markers++;
        end
        next_event++;
      end

      // An idle word may be dropped by the slot enable.
      word_enable = has_events || $urandom_range(0, 7) != 0;
      cycle(word_enable, word_tag, word_decision, word_marker, e);
    end

    bubble(phase.sync, 1'b1);
    bubble(phase.sync, 1'b1);

    $display("tb_dec: %0d words, %0d lanes and %0d markers expected, %0d commits, %0d resets",
             checked_words, checked_lanes, checked_markers, commits, resets);
    $display("tb_dec: %0d words with two frame starts", two_start_words);
    foreach (seen_id[id]) $display("tb_dec:   %-16s %0d", id.name(), seen_id[id]);
    $display("tb_dec: CAN starts of frame %0d, %0d of them after a short idle", gen.can_starts,
             gen.can_short_starts);
    $display("tb_dec: CAN flags on %0d dominant and %0d recessive decisions in frames",
             gen.can_flags_open[0], gen.can_flags_open[1]);
    $display("tb_dec: CAN flags on %0d recessive decisions while idle", gen.can_flags_idle);
    $display("tb_dec: CAN unflagged dominant decisions after the idle %0d", gen.can_glitches);
    if (gen.can_starts == 0 || gen.can_short_starts == 0 || gen.can_flags_open[0] == 0
        || gen.can_flags_idle == 0 || gen.can_glitches == 0)
      report("a case of the CAN frame-start flag was never drawn");
    wait (i2c_bench.done);
    if (i2c_bench.errors != 0) report("I2C bit recovery testbench failed");
    if (errors != 0) begin
      $display("tb_dec FAIL: %0d mismatches", errors);
      $fatal(1, "tb_dec failed");
    end
    $display("tb_dec PASS");
    $finish;
  end

endmodule
