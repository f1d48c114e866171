module tb_bitrec_i2c
  import lvt_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
);

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic valid;
  logic restart;
  logic [SPC-1:0] scl_level, scl_edge, sda_level, sda_edge;
  logic scl_last, sda_last;
  decision_t [DECISION_LANES-1:0] decision;
  marker_t [NumMarkers-1:0] marker;

  lvt_bitrec_i2c #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .valid_i(valid),
      .restart_i(restart),
      .scl_level_i(scl_level),
      .scl_edge_i(scl_edge),
      .sda_level_i(sda_level),
      .sda_edge_i(sda_edge),
      .scl_last_i(scl_last),
      .sda_last_i(sda_last),
      .decision_o(decision),
      .marker_o(marker)
  );

  // BUS STREAM
  bit scl_stream[$];
  bit sda_stream[$];
  bit scl_now, sda_now;

  function automatic void hold(int unsigned samples);
    repeat (samples) begin
      scl_stream.push_back(scl_now);
      sda_stream.push_back(sda_now);
    end
  endfunction

  function automatic void drive(bit scl, bit sda, int unsigned samples);
    scl_now = scl;
    sda_now = sda;
    hold(samples);
  endfunction

  function automatic void align(int unsigned pos);
    while (scl_stream.size() % SPC != pos) hold(1);
  endfunction

  // Half-bit timing of the current transfer
  int unsigned fast;

  function automatic int unsigned span();
    if (fast != 0) return $urandom_range(1, 4);
    return $urandom_range(3, 12);
  endfunction

  // One bit, entered and left with SCL low
  function automatic void send_bit(bit value);
    drive(0, value, span());
    drive(1, value, span());
    drive(0, value, span());
  endfunction

  function automatic void send_start();
    if (!scl_now || !sda_now) begin
      if (scl_now) drive(0, sda_now, span());
      drive(0, 1, span());
      drive(1, 1, span());
    end
    drive(1, 0, span());
    drive(0, 0, span());
  endfunction

  function automatic void send_stop();
    if (scl_now) drive(0, sda_now, span());
    drive(0, 0, span());
    drive(1, 0, span());
    drive(1, 1, span());
  endfunction

  function automatic void send_transfer();
    int unsigned bytes;
    fast = int'($urandom_range(0, 5) == 0);
    send_start();
    bytes = $urandom_range(1, 4);
    for (int b = 0; b < int'(bytes); b++) begin
      bit [7:0] data;
      data = 8'($urandom());
      for (int k = 7; k >= 0; k--) send_bit(data[k]);
      send_bit(1'($urandom_range(0, 1)));
      if ($urandom_range(0, 9) == 0) begin
        // repeated START, sometimes right after a clock rise
        if ($urandom_range(0, 1) == 0) begin
          drive(0, 1, span());
          drive(1, 1, 1);
          drive(1, 0, span());
          drive(0, 0, span());
        end else begin
          send_start();
        end
      end
    end
    if ($urandom_range(0, 5) == 0) drive(scl_now, sda_now, span());
    else send_stop();
    drive(scl_now, sda_now, $urandom_range(0, 20));
  endfunction

  // Free toggling of both lines, simultaneous edges included
  function automatic void send_noise();
    repeat ($urandom_range(5, 40)) drive(1'($urandom()), 1'($urandom()), $urandom_range(1, 6));
  endfunction

  function automatic void directed();
    // START and repeated START in one word, the restart right after an SCL rise
    drive(1, 1, SPC + 4);
    align(0);
    drive(1, 1, 1);
    drive(1, 0, 1);  // START at 1
    drive(0, 0, 1);  // fall with no bit captured
    drive(0, 1, 1);
    drive(1, 1, 1);  // rise captures 1
    drive(1, 0, 2);  // repeated START at 5 discards it
    drive(0, 0, 3);  // fall gives no decision

    // address byte acknowledged, then STOP
    fast = 0;
    for (int k = 7; k >= 0; k--) send_bit(1'(8'hA4 >> k));
    send_bit(0);
    drive(0, 0, 3);
    drive(1, 0, 3);
    drive(1, 1, 4);  // STOP right after the acknowledge

    // data bits, then a repeated START and a STOP one sample after a rise
    send_start();
    send_bit(1);
    drive(0, 1, 2);
    drive(1, 1, 1);  // rise captures 1
    drive(1, 0, 2);  // repeated START discards it
    drive(0, 0, 2);
    send_bit(1);
    drive(0, 0, 2);
    drive(1, 0, 1);  // rise captures 0
    drive(1, 1, 2);  // STOP discards it

    // SCL falls exactly 6 samples apart, then 5 apart
    drive(0, 0, 3);
    repeat (10) begin
      drive(1, sda_now, 3);
      drive(0, 1'($urandom()), 3);
    end
    repeat (6) begin
      drive(1, sda_now, 2);
      drive(0, 1'($urandom()), 3);
    end

    // SDA edges on SCL edges, which are data changes
    drive(1, 1, 4);
    drive(0, 0, 3);  // SCL and SDA fall together
    drive(1, 1, 3);  // and rise together
    drive(1, 0, 3);  // START
    drive(0, 1, 3);
    drive(1, 0, 3);  // rise with SDA falling in the same sample
    drive(0, 0, 3);
    drive(1, 0, 3);
    drive(1, 1, 6);  // STOP
  endfunction

  // REFERENCE
  // Sample by sample from the bus rules, with the floor kept as an absolute
  // sample distance.
  typedef struct {
    bit           is_marker;
    int unsigned  pos;
    bit           value;
    marker_kind_e kind;
  } ref_event_t;

  bit ref_open, ref_captured, ref_value, ref_any_kept;
  longint ref_last_kept;
  bit prev_scl, prev_sda;

  function automatic void ref_restart();
    ref_open = 0;
    ref_captured = 0;
    ref_value = 0;
    ref_any_kept = 0;
  endfunction

  function automatic void ref_sample(longint index, int unsigned pos, bit scl, bit sda,
                                     ref ref_event_t events[$]);
    ref_event_t ev;
    bit scl_edge_now, sda_edge_now;
    scl_edge_now = scl != prev_scl;
    sda_edge_now = sda != prev_sda;
    ev.pos = pos;
    ev.value = 0;
    ev.kind = MARK_NONE;
    if (sda_edge_now && !scl_edge_now && scl) begin
      ev.is_marker = 1;
      if (!sda) begin
        ev.kind  = ref_open ? MARK_RESTART : MARK_START;
        ref_open = 1;
      end else begin
        ev.kind  = MARK_STOP;
        ref_open = 0;
      end
      ref_captured = 0;
      events.push_back(ev);
    end
    if (scl_edge_now && scl) begin
      ref_captured = 1;
      ref_value = sda;
    end
    if (scl_edge_now && !scl) begin
      if (ref_captured) begin
        if (ref_any_kept && index - ref_last_kept < longint'(DecisionFloor)) begin
          ev.is_marker = 1;
          ev.kind = MARK_RATE_ERR;
        end else begin
          ev.is_marker = 0;
          ev.value = ref_value;
          ref_any_kept = 1;
          ref_last_kept = index;
        end
        events.push_back(ev);
      end
      ref_captured = 0;
    end
    prev_scl = scl;
    prev_sda = sda;
  endfunction

  // CHECKS
  // The decoder testbench instantiates this one and waits for done, so both
  // share one compile.
  bit done = 0;
  int unsigned errors, words, decisions_seen, markers_seen, floor_pairs;
  int unsigned count[marker_kind_e];
  int unsigned start_restart_words, restart_after_rise, lost_markers;

  function automatic void report(string text);
    errors++;
    if (errors <= 20) $display("MISMATCH word %0d: %s", words, text);
  endfunction

  function automatic void check_word(ref_event_t events[$]);
    int unsigned lane, index;
    bit has_start, has_restart;
    decision_t want_decision;
    marker_t   want_marker;
    lane = 0;
    index = 0;
    has_start = 0;
    has_restart = 0;
    for (int e = 0; e < events.size(); e++) begin
      if (!events[e].is_marker) begin
        if (lane >= DECISION_LANES) $fatal(1, "reference has too many decisions in a word");
        want_decision = '0;
        want_decision.valid = 1;
        want_decision.value = events[e].value;
        want_decision.pos = PosW'(events[e].pos);
        if (decision[lane] != want_decision) begin
          report($sformatf("decision %0d %p, expected %p", lane, decision[lane], want_decision));
        end
        lane++;
        decisions_seen++;
      end else if (index < NumMarkers) begin
        want_marker = '0;
        want_marker.valid = 1;
        want_marker.kind = events[e].kind;
        want_marker.pos = PosW'(events[e].pos);
        if (marker[index] != want_marker) begin
          report($sformatf("marker %0d %p, expected %p", index, marker[index], want_marker));
        end
        if (events[e].kind == MARK_START) has_start = 1;
        if (events[e].kind == MARK_RESTART) has_restart = 1;
        if (count.exists(events[e].kind)) count[events[e].kind]++;
        else count[events[e].kind] = 1;
        index++;
        markers_seen++;
      end else begin
        lost_markers++;
      end
    end
    for (int l = lane; l < DECISION_LANES; l++) begin
      if (decision[l].valid) report($sformatf("extra decision %0d %p", l, decision[l]));
    end
    for (int m = index; m < NumMarkers; m++) begin
      if (marker[m].valid) report($sformatf("extra marker %0d %p", m, marker[m]));
    end
    if (has_start && has_restart) start_restart_words++;
  endfunction

  // STIMULUS
  initial begin
    int unsigned num_transfers;
    longint index;
    bit last_rise;
    longint last_fall;

    if (!$value$plusargs("transfers=%d", num_transfers)) num_transfers = 300;
    scl_now = 1;
    sda_now = 1;
    fast = 0;
    directed();
    for (int t = 0; t < int'(num_transfers); t++) begin
      if ($urandom_range(0, 7) == 0) send_noise();
      else send_transfer();
    end
    drive(1, 1, 2 * SPC);
    align(0);

    errors = 0;
    words = 0;
    decisions_seen = 0;
    markers_seen = 0;
    floor_pairs = 0;
    start_restart_words = 0;
    restart_after_rise = 0;
    lost_markers = 0;
    enable = 1;
    valid = 0;
    restart = 0;
    scl_level = '0;
    scl_edge = '0;
    sda_level = '0;
    sda_edge = '0;
    scl_last = 1;
    sda_last = 1;
    prev_scl = 1;
    prev_sda = 1;
    ref_restart();
    last_rise = 0;
    last_fall = -100;
    repeat (3) #5 clk = ~clk;
    rst_n = 1;

    index = 0;
    while (index < scl_stream.size()) begin
      ref_event_t events[$];
      bit word_restart;
      events.delete();
      #5 clk = 1'b0;

      // bubbles carry junk and change nothing
      if ($urandom_range(0, 9) == 0) begin
        valid   = 0;
        restart = $urandom_range(0, 5) == 0;
        if (restart) ref_restart();
        scl_level = SPC'($urandom());
        scl_edge  = SPC'($urandom());
        sda_level = SPC'($urandom());
        sda_edge  = SPC'($urandom());
        #1;
        for (int l = 0; l < DECISION_LANES; l++) if (decision[l].valid) report("bubble decision");
        for (int m = 0; m < NumMarkers; m++) if (marker[m].valid) report("bubble marker");
        #4 clk = 1'b1;
        continue;
      end

      // the next valid word, sometimes with a restart
      word_restart = $urandom_range(0, 199) == 0;
      if (word_restart) ref_restart();
      valid = 1;
      restart = word_restart;
      scl_last = prev_scl;
      sda_last = prev_sda;
      for (int pos = 0; pos < SPC; pos++) begin
        bit scl, sda, scl_before, sda_before;
        scl = scl_stream[index+pos];
        sda = sda_stream[index+pos];
        scl_before = pos == 0 ? prev_scl : scl_stream[index+pos-1];
        sda_before = pos == 0 ? prev_sda : sda_stream[index+pos-1];
        scl_level[pos] = scl;
        sda_level[pos] = sda;
        scl_edge[pos] = scl != scl_before;
        sda_edge[pos] = sda != sda_before;
      end
      for (int pos = 0; pos < SPC; pos++) begin
        bit was_rise;
        was_rise = last_rise;
        ref_sample(index + pos, pos, scl_stream[index+pos], sda_stream[index+pos], events);
        if (events.size() > 0 && events[$].pos == pos && events[$].kind == MARK_RESTART
            && was_rise) begin
          restart_after_rise++;
        end
        last_rise = scl_edge[pos] && scl_level[pos];
        if (scl_edge[pos] && !scl_level[pos]) begin
          if (index + longint'(pos) - last_fall == longint'(DecisionFloor)) floor_pairs++;
          last_fall = index + pos;
        end
      end
      #1;
      check_word(events);
      words++;
      index += SPC;
      #4 clk = 1'b1;
    end

    $display("tb_bitrec_i2c SPC=%0d DECISION_LANES=%0d: %0d words, %0d decisions, %0d markers",
             SPC, DECISION_LANES, words, decisions_seen, markers_seen);
    foreach (count[kind]) $display("tb_bitrec_i2c:   %-16s %0d", kind.name(), count[kind]);
    $display("tb_bitrec_i2c:   START and RESTART in one word %0d, RESTART after a rise %0d",
             start_restart_words, restart_after_rise);
    $display("tb_bitrec_i2c:   SCL falls 6 apart %0d, markers past 2 in a word %0d", floor_pairs,
             lost_markers);
    if (start_restart_words == 0 || restart_after_rise == 0 || floor_pairs == 0 || !count.exists(
            MARK_RATE_ERR
        ) || !count.exists(
            MARK_STOP
        )) begin
      report("a directed case was not reached");
    end
    if (errors != 0) $display("tb_bitrec_i2c FAIL: %0d mismatches", errors);
    else $display("tb_bitrec_i2c PASS");
    done = 1;
  end

endmodule
