module tb_can
  import lvt_pkg::*;
  import can_tb_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
);

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic restart;
  decision_t [DECISION_LANES-1:0] decision;
  fe_lane_t [DECISION_LANES-1:0] lane;
  fe_marker_t [NumMarkers-1:0] marker;

  lvt_dec_can #(
      .DECISION_LANES(DECISION_LANES)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .restart_i (restart),
      .decision_i(decision),
      .lane_o    (lane),
      .marker_o  (marker)
  );

  // EXPECTED OUTPUT OF ONE DECISION
  typedef struct {
    fe_lane_t   lane;
    bit         marked;
    fe_marker_t marker;
  } expect_t;

  int unsigned errors;
  int unsigned words;
  int unsigned lanes_checked;
  int unsigned markers_checked;
  int unsigned field_seen[field_id_e];
  int unsigned words_with[int];
  int unsigned restarts_in_frame;

  function automatic void report(string text);
    errors++;
    if (errors <= 20) $display("MISMATCH word %0d: %s", words, text);
  endfunction

  function automatic string lane_text(fe_lane_t value);
    return $sformatf(
        "{v%0d %s occ%0d val%0d w%0d wm%0d f%0d l%0d msb%0d e%0d %s pos%0d}",
        value.valid,
        value.field.name(),
        value.occurrence,
        value.value,
        value.weight,
        value.width_m1,
        value.first,
        value.last,
        value.msb_first,
        value.err_valid,
        value.err_field.name(),
        value.pos
    );
  endfunction

  function automatic bit lane_equal(fe_lane_t got, fe_lane_t want);
    if (got.valid != want.valid || got.err_valid != want.err_valid) return 0;
    if ((want.valid || want.err_valid) && got.pos != want.pos) return 0;
    if (want.valid) begin
      if (got.field != want.field || got.occurrence != want.occurrence) return 0;
      if (got.value != want.value || got.weight != want.weight) return 0;
      if (got.width_m1 != want.width_m1 || got.first != want.first) return 0;
      if (got.last != want.last || got.msb_first != want.msb_first) return 0;
    end
    if (want.err_valid && got.err_field != want.err_field) return 0;
    return 1;
  endfunction

  function automatic void count(field_id_e id);
    field_seen[id] = field_seen.exists(id) ? field_seen[id] + 1 : 1;
  endfunction

  // STIMULUS AND CHECK
  initial begin
    can_builder builder;
    can_receiver receiver;
    int unsigned num_frames;
    int unsigned next;
    int unsigned restart_gap;
    int unsigned dlc_seen[16];
    int unsigned ending_seen[end_e];
    int unsigned standard, extended, remote, content_errors, start_errors;
    longint restart_at[$];
    bit reached;
    int recessive_run;  // recessive decisions since the last dominant one or a restart
    bit flag;

    if (!$value$plusargs("frames=%d", num_frames)) num_frames = 600;
    builder  = new;
    receiver = new;

    // bus traffic
    builder.put(1, $urandom_range(11, 20));
    for (int f = 0; f < int'(num_frames); f++) begin
      fault_e fault;
      int draw;
      draw = $urandom_range(0, 99);
      fault = draw < 55 ? FAULT_NONE : draw < 65 ? FAULT_STUFF : draw < 73 ? FAULT_CRC
            : draw < 78 ? FAULT_CRC_DELIM : draw < 84 ? FAULT_ACK : draw < 88 ? FAULT_ACK_DELIM
            : draw < 94 ? FAULT_EOF : FAULT_OVERLOAD;
      builder.add_frame(fault, $urandom_range(0, 5) == 0);
    end
    builder.put(1, 12);

    errors = 0;
    words = 0;
    lanes_checked = 0;
    markers_checked = 0;
    restarts_in_frame = 0;
    enable = 1;
    restart = 0;
    decision = '0;
    repeat (2) #5 clk = ~clk;
    rst_n = 1;
    recessive_run = 0;

    // words of 0 to DECISION_LANES decisions, with a restart now and then
    next = 0;
    restart_gap = $urandom_range(500, 3000);
    while (next < builder.bus.size()) begin
      int unsigned take;
      int unsigned positions[$];
      expect_t want[$];
      fe_marker_t want_marker[$];

      #5 clk = 1'b0;
      positions.delete();
      want.delete();
      want_marker.delete();
      take = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, DECISION_LANES);
      if (take > builder.bus.size() - next) take = builder.bus.size() - next;
      words_with[take] = words_with.exists(take) ? words_with[take] + 1 : 1;

      // distinct positions in order
      while (positions.size() < take) begin
        int unsigned pos;
        bit used;
        pos  = $urandom_range(0, SPC - 1);
        used = 0;
        foreach (positions[i]) if (positions[i] == pos) used = 1;
        if (!used) positions.push_back(pos);
      end
      positions.sort();

      restart = 0;
      if (restart_gap == 0) begin
        restart = 1;
        if (receiver.in_frame) restarts_in_frame++;
        receiver.restart();
        recessive_run = 0;
        restart_gap = $urandom_range(500, 3000);
        restart_at.push_back(next);
      end else begin
        restart_gap--;
      end

      decision = '0;
      for (int i = 0; i < int'(take); i++) begin
        expect_t e;
        decision[i].valid = 1;
        decision[i].value = builder.bus[next+i];
        // Dominant decisions carry the flag as bit recovery sets it, and
        // recessive ones at random, since the decoder must ignore those.
        flag = builder.bus[next+i] ? 1'($urandom()) : recessive_run >= IdleBits;
        recessive_run = builder.bus[next+i] ? recessive_run + 1 : 0;
        decision[i].sof   = flag;
        decision[i].pos   = PosW'(positions[i]);
        receiver.step(builder.bus[next+i], flag, e.lane, e.marked, e.marker);
        e.lane.pos   = PosW'(positions[i]);
        e.marker.pos = PosW'(positions[i]);
        want.push_back(e);
        if (e.marked) want_marker.push_back(e.marker);
      end
      // junk in unused lanes must be ignored
      for (int i = take; i < int'(DECISION_LANES); i++) begin
        decision[i].value = 1'($urandom());
        decision[i].pos   = PosW'($urandom_range(0, SPC - 1));
      end
      next += take;

      #1;
      for (int i = 0; i < int'(DECISION_LANES); i++) begin
        if (i < int'(take)) begin
          lanes_checked++;
          if (want[i].lane.valid && want[i].lane.first) count(want[i].lane.field);
          if (want[i].lane.err_valid) count(want[i].lane.err_field);
          if (!lane_equal(lane[i], want[i].lane)) begin
            report($sformatf(
                   "lane %0d %s, expected %s", i, lane_text(lane[i]), lane_text(want[i].lane)));
          end
        end else if (lane[i].valid || lane[i].err_valid) begin
          report($sformatf("lane %0d %s without a decision", i, lane_text(lane[i])));
        end
      end
      if (want_marker.size() > NumMarkers) $fatal(1, "more than %0d markers in a word", NumMarkers);
      for (int m = 0; m < int'(NumMarkers); m++) begin
        fe_marker_t expected_marker;
        expected_marker = m < want_marker.size() ? want_marker[m] : '0;
        if (expected_marker.valid) markers_checked++;
        if (marker[m] != expected_marker) begin
          report($sformatf("marker %0d %p, expected %p", m, marker[m], expected_marker));
        end
      end
      words++;
      #4 clk = 1'b1;
    end

    // the reference against the builder
    content_errors = 0;
    start_errors = 0;
    standard = 0;
    extended = 0;
    remote = 0;
    begin
      int unsigned r, next_restart;
      bit resync;
      r = 0;
      next_restart = 0;
      resync = 0;
      foreach (builder.sent[f]) begin
        frame_t sent;
        bit taken, skip;
        sent = builder.sent[f];
        // After a restart the receiver needs ten recessive bits, so it may miss
        // back-to-back frames until one is taken again. The frame cut by the
        // restart and those missed are not compared with the builder.
        skip = resync;
        while (next_restart < restart_at.size() && (f + 1 == builder.sent.size()
               || builder.sent[f+1].sof > restart_at[next_restart])) begin
          skip   = 1;
          resync = 1;
          next_restart++;
        end
        while (r < receiver.received.size() && receiver.received[r].sof < sent.sof) r++;
        taken = r < receiver.received.size() && receiver.received[r].sof == sent.sof;
        if (!skip && taken != builder.sent_expected[f]) begin
          start_errors++;
          if (start_errors <= 5) begin
            $display("tb_can: frame %0d at decision %0d taken %0d, builder expected %0d", f,
                     sent.sof, taken, builder.sent_expected[f]);
          end
        end
        if (taken && resync && next_restart > 0 && sent.sof >= restart_at[next_restart-1]) begin
          resync = 0;
        end
        if (!taken) continue;
        ending_seen[receiver.received[r].ending] = ending_seen.exists(receiver.received[r].ending) ?
            ending_seen[receiver.received[r].ending] + 1 : 1;
        if (receiver.received[r].ending != sent.ending) content_errors++;
        if (sent.ending != END_CLEAN) continue;
        if (receiver.received[r].extended != sent.extended || receiver.received[r].id != sent.id
            || receiver.received[r].rtr != sent.rtr || receiver.received[r].dlc != sent.dlc) begin
          content_errors++;
        end
        for (int b = 0; b < (sent.rtr ? 0 : (sent.dlc > 8 ? 8 : int'(sent.dlc))); b++) begin
          if (receiver.received[r].data[b] != sent.data[b]) content_errors++;
        end
        dlc_seen[sent.dlc]++;
        if (sent.extended) extended++;
        else standard++;
        if (sent.rtr) remote++;
      end
    end

    $display("tb_can SPC=%0d DECISION_LANES=%0d: %0d words, %0d lanes, %0d markers, %0d frames",
             SPC, DECISION_LANES, words, lanes_checked, markers_checked, builder.sent.size());
    $display("tb_can:   received clean: %0d standard, %0d extended, %0d remote", standard,
             extended, remote);
    foreach (ending_seen[e]) $display("tb_can:   ending %-10s %0d", e.name(), ending_seen[e]);
    foreach (field_seen[id]) $display("tb_can:   %-14s %0d", id.name(), field_seen[id]);
    $display("tb_can:   stuff bit after the last identifier bit %0d, after the last CRC bit %0d",
             builder.stuff_after_id, builder.stuff_after_crc);
    $display("tb_can:   recessive before a start of frame: 9 (%0d), 10 (%0d), 11 (%0d)",
             builder.gap_count.exists(9) ? builder.gap_count[9] : 0, builder.gap_count.exists(10
             ) ? builder.gap_count[10] : 0, builder.gap_count.exists(11
             ) ? builder.gap_count[11] : 0);
    $display("tb_can:   dominant seventh EOF bits %0d", builder.overloads);
    $display("tb_can:   short gaps after an error %0d, restarts %0d, inside a frame %0d",
             builder.short_gap_after_error, restart_at.size(), restarts_in_frame);
    foreach (words_with[n]) $display("tb_can:   words with %0d decisions %0d", n, words_with[n]);

    if (content_errors != 0) report($sformatf("%0d frames decoded unlike sent", content_errors));
    if (start_errors != 0)
      report($sformatf("%0d starts of frame unlike the builder", start_errors));
    foreach (dlc_seen[d]) if (dlc_seen[d] == 0) report($sformatf("no clean frame with DLC %0d", d));
    reached = standard > 0 && extended > 0 && remote > 0 && builder.stuff_after_id > 0;
    reached &= ending_seen.exists(END_STUFF) && ending_seen.exists(END_CRC);
    reached &= ending_seen.exists(END_FORM) && ending_seen.exists(END_ACK);
    reached &= builder.gap_count.exists(9) && builder.gap_count.exists(10);
    reached &= builder.gap_count.exists(11) && builder.overloads > 0;
    reached &= builder.short_gap_after_error > 0 && words_with.exists(DECISION_LANES);
    if (!reached) report("a required case was not reached");
    if (errors != 0) $fatal(1, "tb_can FAIL: %0d mismatches", errors);
    $display("tb_can PASS");
    $finish;
  end

endmodule
