module tb_bitrec;
  import lvt_pkg::*;
  import bitrec_tb_pkg::*;

  parameter int unsigned SPC = 16;
  parameter int unsigned DECISION_LANES = 3;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic restart;
  slot_cfg_t cfg;
  word_tag_t tag_in, tag_out;
  logic [NumLines-1:0][SPC-1:0] level, edges;
  decision_t [DECISION_LANES-1:0] decision;
  marker_t [NumMarkers-1:0] marker;

  lvt_bitrec #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .restart_i(restart),
      .cfg_i(cfg),
      .tag_i(tag_in),
      .level_i(level),
      .edge_i(edges),
      .tag_o(tag_out),
      .decision_o(decision),
      .marker_o(marker)
  );

  // TESTBENCH
  // The stimulus and checks are class methods, because Verilator inlines every
  // task of a module into its caller and the C++ compiler then spends most of
  // the build on one coroutine.
  class bench;

    // The driver makes the clock itself, so a word costs one process wakeup,
    // which sets the pace of the long-period tests.
    task tick();
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    endtask

    // EXPECTED WORDS
    // The output for an old-epoch word after a commit is not specified,
    // because the sequencer drops it, so only its tag is checked.
    typedef struct {
      word_tag_t tag;
      bit old_epoch;
      longint first_sample;
      ref_decision_t decisions[$];
      ref_marker_t markers[$];
    } expected_t;

    expected_t pipeline[$];
    bitrec_config config_now;
    bitrec_generator generator;
    bitrec_ref model;
    longint now;  // next sample index
    longint idle_until;  // UART traffic starts after the idle wait of a restart
    logic [EpochW-1:0] epoch;
    bit restart_pending;  // the next accepted word of an active slot restarts it
    int bubble_permille;
    int unsigned errors, words_checked, full_words, marker_overflows, decisions_checked;
    int unsigned markers_checked, break_markers, old_epoch_decisions;
    string test_name;
    ref_decision_t seen[$];  // every decision of the reference, for directed checks
    bit long_run;  // +long runs the full lengths
    bitrec_config commit_next;  // configuration that the next clock commits

    function void report_error(string text);
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, text);
    endfunction

    function void check_word(expected_t expected);
      int lanes_expected;
      if (tag_out !== expected.tag) begin
        report_error($sformatf("tag %p, expected %p", tag_out, expected.tag));
        return;
      end
      for (int index = 0; index < NumMarkers; index++)
      if (marker[index].valid && marker[index].kind == MARK_BREAK_END) break_markers++;
      if (expected.old_epoch) begin
        for (int lane = 0; lane < int'(DECISION_LANES); lane++)
        if (decision[lane].valid) old_epoch_decisions++;
        return;
      end
      words_checked++;
      lanes_expected = expected.decisions.size();
      if (lanes_expected > int'(DECISION_LANES))
        report_error($sformatf(
                     "model has %0d decisions in word at %0d", lanes_expected, expected.first_sample
                     ));
      if (lanes_expected == int'(DECISION_LANES)) full_words++;
      for (int lane = 0; lane < int'(DECISION_LANES); lane++) begin
        if (lane < lanes_expected) begin
          ref_decision_t want = expected.decisions[lane];
          decisions_checked++;
          if (!decision[lane].valid || decision[lane].value != want.value
              || decision[lane].sof != want.sof
              || longint'(decision[lane].pos) != want.sample - expected.first_sample)
            report_error($sformatf(
                         "lane %0d: got v%0d val%0d sof%0d pos%0d, expected sample %0d val%0d sof%0d (word at %0d)",
                         lane,
                         decision[lane].valid,
                         decision[lane].value,
                         decision[lane].sof,
                         decision[lane].pos,
                         want.sample,
                         want.value,
                         want.sof,
                         expected.first_sample
                         ));
        end else if (decision[lane].valid) begin
          report_error($sformatf(
                       "lane %0d: unexpected decision at pos %0d val%0d (word at %0d)",
                       lane,
                       decision[lane].pos,
                       decision[lane].value,
                       expected.first_sample
                       ));
        end
      end
      if (expected.markers.size() > NumMarkers) marker_overflows++;
      for (int index = 0; index < NumMarkers; index++) begin
        if (index < expected.markers.size()) begin
          ref_marker_t want = expected.markers[index];
          markers_checked++;
          if (!marker[index].valid || marker[index].kind != want.kind
              || longint'(marker[index].pos) != want.sample - expected.first_sample)
            report_error($sformatf(
                         "marker %0d: got v%0d %s pos%0d, expected %s at %0d (word at %0d)",
                         index,
                         marker[index].valid,
                         marker[index].kind.name(),
                         marker[index].pos,
                         want.kind.name(),
                         want.sample,
                         expected.first_sample
                         ));
        end else if (marker[index].valid) begin
          report_error($sformatf(
                       "marker %0d: unexpected %s at pos %0d (word at %0d)",
                       index,
                       marker[index].kind.name(),
                       marker[index].pos,
                       expected.first_sample
                       ));
        end
      end
    endfunction

    function bit quiet_word();
      for (int line = 0; line < NumLines; line++) begin
        if (!generator.lines[line].quiet_before(now + SPC)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // DRIVER
    // One call is one clock: the outputs of the word driven two clocks earlier
    // are checked, then the next word or bubble is driven. The reference sees
    // no old-epoch word.
    task clock_word(bit valid, bit active, bit old_epoch = 1'b0);
      expected_t entry;
      bit line_level[NumLines];
      bit line_changed[NumLines];
      bit modelled = active && !old_epoch;
      tick();
      if (pipeline.size() == 2) check_word(pipeline.pop_front());
      if (commit_next != null) begin
        cfg = commit_next.packed_cfg();
        commit_next = null;
      end
      entry.tag = '{valid: valid, epoch: epoch};
      entry.old_epoch = old_epoch;
      entry.first_sample = now;
      tag_in = entry.tag;
      enable = active;
      restart = valid && active && restart_pending;
      if (restart) restart_pending = 1'b0;
      if (valid && quiet_word() && (!modelled || model.next_action() >= now + SPC)) begin
        // Fast path for long periods, nothing can happen in this word
        for (int line = 0; line < NumLines; line++) begin
          level[line] = {SPC{generator.lines[line].level}};
          edges[line] = '0;
        end
        if (modelled) model.quiet_word(SPC, generator.lines[LineData].level);
        now += SPC;
      end else if (valid) begin
        for (int pos = 0; pos < int'(SPC); pos++) begin
          for (int line = 0; line < NumLines; line++) begin
            generator.lines[line].read(now + pos, line_level[line], line_changed[line]);
            level[line][pos] = line_level[line];
            edges[line][pos] = line_changed[line];
          end
          if (modelled) model.sample(now + pos, line_level, line_changed);
        end
        while (model.decisions.size() != 0) begin
          seen.push_back(model.decisions[0]);
          entry.decisions.push_back(model.decisions.pop_front());
        end
        while (model.markers.size() != 0) entry.markers.push_back(model.markers.pop_front());
        now += SPC;
      end else begin
        for (int line = 0; line < NumLines; line++) begin
          level[line] = SPC'($urandom());
          edges[line] = SPC'($urandom());
        end
      end
      pipeline.push_back(entry);
    endtask

    task run_until(longint stop_sample);
      while (now < stop_sample) begin
        bit bubble = bubble_permille != 0 && $urandom_range(999) < bubble_permille;
        if (bubble && $urandom_range(99) == 0) begin
          // a burst of bubbles
          repeat ($urandom_range(2, 6)) clock_word(1'b0, 1'b1);
        end
        clock_word(!bubble, 1'b1);
      end
    endtask

    task drain();
      repeat (3) clock_word(1'b0, 1'b1);
    endtask

    // The slot controller restarts an active slot at the first accepted word of
    // a new epoch
    task new_epoch();
      epoch = epoch + 1'b1;
      restart_pending = 1'b1;
      model.restart_from(now);
      idle_until = now + config_now.idle_samples() + 1;
    endtask

    // Commit a configuration: flush, new epoch, optional idle gap with the slot off
    task apply_config(bitrec_config next, int idle_words);
      drain();
      config_now = next;
      cfg = next.packed_cfg();
      model.cfg = next;
      epoch = epoch + 1'b1;
      repeat (idle_words) clock_word(1'b1, 1'b0);
      restart_pending = 1'b1;
      model.restart_from(now);
      idle_until = now + config_now.idle_samples() + 1;
    endtask

    task do_reset();
      tick();
      rst_n   = 1'b0;
      tag_in  = '0;
      restart = 1'b0;
      pipeline.delete();
      repeat (2) tick();
      rst_n = 1'b1;
      restart_pending = 1'b1;
      model.restart_from(now);
      idle_until = now + config_now.idle_samples() + 1;
    endtask

    // STREAMS
    function real rate_error();
      return ($urandom_range(600) / 10000.0) - 0.03;
    endfunction

    task uart_traffic(int frames, real bit_time, int gap_max, int false_permille,
                      int break_permille, int tail_bits = 2);
      real start = real'(now) + $urandom_range(0, 40);
      if (start < real'(idle_until)) start = real'(idle_until) + $urandom_range(0, 40);
      for (int index = 0; index < frames; index++) begin
        int kind = 0;
        if ($urandom_range(999) < false_permille) kind = 2;
        else if ($urandom_range(999) < break_permille) kind = 1;
        start = generator.uart_frame(start, bit_time, int'(config_now.data_bits), config_now.parity,
                                     config_now.stop2, kind);
        if (kind == 1) begin
          generator.lines[LineData].drive(generator.place(start + bit_time * $urandom_range(0, 3)),
                                          1'b1, generator.planned[LineData]);
          start += 4 * bit_time;
        end
        start += bit_time * $urandom_range(0, gap_max) + $urandom_range(0, 3);
      end
      run_until(longint'(start) + longint'(tail_bits) * longint'(bit_time) + 4 * SPC);
    endtask

    task spi_traffic(int frames, real half);
      real start = real'(now) + $urandom_range(0, 40);
      for (int index = 0; index < frames; index++) begin
        int bits = $urandom_range(1, 20);
        start = generator.spi_frame(start, half, bits, config_now.cpol, config_now.cpha,
                                    config_now.cs_high);
      end
      run_until(longint'(start) + 4 * SPC);
    endtask

    // Park the lines at their idle levels for the configuration
    task park_lines(bitrec_config next);
      longint at = now;
      if (next.proto == PROTO_SPI) begin
        generator.lines[LineClock].drive(at, next.cpol, generator.planned[LineClock]);
        generator.lines[LineSelect].drive(at, ~next.cs_high, generator.planned[LineSelect]);
      end else begin
        generator.lines[LineData].drive(at, 1'b1, generator.planned[LineData]);
      end
    endtask

    // TESTS
    function bitrec_config fixed_uart(longint period, longint point, int sjw, int data_bits);
      bitrec_config next = new();
      next.proto = PROTO_UART;
      next.period_int = 25'(period >> 8);
      next.period_frac = 8'(period);
      next.point_int = 25'(point >> 8);
      next.point_frac = 8'(point);
      next.sjw = 24'(sjw);
      next.data_bits = 4'(data_bits);
      next.parity = PARITY_NONE;
      next.stop2 = 1'b0;
      return next;
    endfunction

    task random_config(proto_e proto, int idle_words);
      bitrec_config next = new();
      if (!next.randomize() with {proto == local:: proto;}) $fatal(1, "randomize failed");
      park_lines(next);
      apply_config(next, idle_words);
      $display("config %s", next.describe());
    endtask

    task test_uart_random(int configs);
      for (int index = 0; index < configs; index++) begin
        int  frames;
        real period;
        random_config(PROTO_UART, $urandom_range(3) == 0 ? $urandom_range(1, 4) : 0);
        period = real'(config_now.period_fixed()) / 256.0;
        frames = period > 5000.0 ? 1 : (period > 300.0 ? 3 : 12);
        bubble_permille = $urandom_range(2) * 100;
        generator.glitch_permille = $urandom_range(2) * 40;
        generator.jitter = $urandom_range(1) ? real'($urandom_range(0, 20)) / 10.0 : 0.0;
        uart_traffic(frames, period * (1.0 + rate_error()), 2, 60, 60);
        if (index == configs / 2) begin
          do_reset();
          uart_traffic(2, period, 1, 0, 0);
        end
        if ($urandom_range(3) == 0) begin
          new_epoch();
          uart_traffic(frames / 2 + 1, period * (1.0 + rate_error()), 2, 0, 0);
        end
      end
    endtask

    task test_spi_random(int configs, bit fast);
      for (int index = 0; index < configs; index++) begin
        real half;
        random_config(PROTO_SPI, $urandom_range(3) == 0 ? $urandom_range(1, 4) : 0);
        half = fast ? 1.5 + $urandom_range(300) / 100.0 : 2.5 + $urandom_range(6000) / 100.0;
        bubble_permille = $urandom_range(2) * 100;
        generator.glitch_permille = $urandom_range(2) * 30;
        generator.jitter = $urandom_range(1) ? real'($urandom_range(0, 10)) / 10.0 : 0.0;
        spi_traffic($urandom_range(2, 8), half);
        if (index == configs / 2) begin
          do_reset();
          spi_traffic(2, half);
        end
        if ($urandom_range(3) == 0) begin
          new_epoch();
          spi_traffic(2, half);
        end
      end
    endtask

    // Back-to-back 8N1 frames at 8 samples per bit with the line 3% off
    task test_boundary();
      bitrec_config next;
      for (int round = 0; round < 8; round++) begin
        longint point = 256 + longint'($urandom_range(6 * 256));
        next = fixed_uart(8 * 256, point, $urandom_range(0, 2), 8);
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = (round % 2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        uart_traffic(60, round < 4 ? 8.24 : 7.76, 0, 0, 0);
      end
    endtask

    task test_period8();
      bitrec_config next;
      for (int round = 0; round < 6; round++) begin
        next = fixed_uart(
            8 * 256,
            256 + longint'($urandom_range(
                6 * 256 + 255
            )),
            $urandom_range(
                0, 2
            ),
            $urandom_range(
                5, 9)
        );
        next.parity = parity_e'($urandom_range(4));
        next.stop2 = 1'($urandom_range(1));
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = 100;
        generator.jitter = 0.5;
        generator.glitch_permille = 20;
        uart_traffic(20, 8.0 * (1.0 + rate_error()), 1, 50, 50);
      end
    endtask

    // GLITCHES BEFORE A UART START BIT
    // 8N1 0x41 frame pairs at exactly 8 samples per bit, SJW 2. The stop
    // decision of the first frame lands at word position 0 to 2 (0 to 1 in the
    // small build), one-sample low glitches follow it at the given offsets, and
    // the second frame starts at the start offset. Its start and data bit 0
    // decisions are worked out by hand from the rules: false starts where each
    // glitch is sampled high, and a merged start where the first glitch
    // candidate reads the start bit and B0 is the glitch edge. In the last two
    // the first glitch is sampled high and the second, which comes before
    // that start sample, reads the start bit.
    typedef struct {
      int unsigned point;
      int unsigned glitches[$];
      int unsigned start_offset;
      int unsigned start_decision;
      int unsigned data_decision;
    } glitch_case_t;

    function bit seen_at(longint sample, bit value, bit sof);
      foreach (seen[i]) begin
        if (seen[i].sample == sample) return seen[i].value == value && seen[i].sof == sof;
      end
      return 1'b0;
    endfunction

    task test_uart_glitch();
      glitch_case_t cases[$];
      bitrec_config next;
      longint first;
      longint stop;
      longint second;
      int unsigned positions = (SPC >= 16) ? 3 : 2;
      cases.push_back('{2, '{1}, 7, 9, 17});
      cases.push_back('{2, '{1, 3, 5}, 8, 10, 18});
      cases.push_back('{2, '{1}, 3, 6, 13});
      cases.push_back('{4, '{1}, 7, 11, 19});
      cases.push_back('{4, '{1, 3, 5}, 10, 14, 22});
      cases.push_back('{4, '{1}, 3, 6, 15});
      cases.push_back('{4, '{1, 3}, 5, 6, 15});
      cases.push_back('{2, '{1, 5}, 7, 7, 17});
      cases.push_back('{4, '{1, 3}, 7, 7, 17});
      foreach (cases[c]) begin
        next = fixed_uart(8 * 256, cases[c].point * 256, 2, 8);
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = 0;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        seen.delete();
        first = idle_until + 8;
        for (int unsigned position = 0; position < positions; position++) begin
          while ((first + 72 + cases[c].point) % SPC != position) first++;
          stop   = first + 72 + cases[c].point;
          second = stop + cases[c].start_offset;
          void'(generator.bit_stream(real'(first), 8.0, '{0, 1, 0, 0, 0, 0, 0, 1, 0, 1}));
          foreach (cases[c].glitches[g]) begin
            generator.lines[LineData].drive(stop + cases[c].glitches[g], 1'b0,
                                            generator.planned[LineData]);
            generator.lines[LineData].drive(stop + cases[c].glitches[g] + 1, 1'b1,
                                            generator.planned[LineData]);
          end
          void'(generator.bit_stream(real'(second), 8.0, '{0, 1, 0, 0, 0, 0, 0, 1, 0, 1}));
          run_until(second + 120);
          if (!seen_at(
                  stop, 1'b1, 1'b0
              ) || !seen_at(
                  stop + cases[c].start_decision, 1'b0, 1'b1
              ) || !seen_at(
                  stop + cases[c].data_decision, 1'b1, 1'b0
              ))
            report_error($sformatf(
                         "glitch case %0d position %0d: stop %0d, start %0d, data bit 0 %0d not all decided",
                         c,
                         position,
                         stop,
                         stop + cases[c].start_decision,
                         stop + cases[c].data_decision
                         ));
          first = second + 200;
        end
      end
    endtask

    // The top of the period range. The short run uses CAN, which has no idle
    // wait after the commit, and the long run a UART frame after its idle wait.
    task test_period_max();
      bitrec_config next;
      longint period = longint'(1) << 32;
      if (long_run) next = fixed_uart(period, period / 2 + 77, 24'hfffff0, 5);
      else next = fixed_async(PROTO_CAN, period, period / 2 + 77, 24'hfffff0);
      park_lines(next);
      apply_config(next, 0);
      bubble_permille = 20;
      generator.jitter = 3.0;
      generator.glitch_permille = 0;
      if (long_run) begin
        uart_traffic(1, real'(1 << 24) * 1.01, 0, 0, 0, 2);
      end else begin
        bit bits[$] = '{1'b0, 1'b1, 1'b0};
        send_bits(bits, real'(1 << 24) * 1.01, 0);
      end
    endtask

    task test_sjw_clamp();
      bitrec_config next;
      for (int round = 0; round < 10; round++) begin
        longint period = longint'($urandom_range(20 * 256, 60 * 256));
        next = fixed_uart(period, period / 2, $urandom_range(0, 2), 8);
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = 50;
        generator.jitter = 4.0;
        generator.glitch_permille = 100;
        uart_traffic(20, real'(period) / 256.0 * (round % 2 ? 1.03 : 0.97), 1, 0, 0);
      end
    endtask

    // Nothing is committed here, so the epoch stays 0. After the reset the slot
    // is restarted as a commit would, and an idle line must give no decision.
    task test_reset_idle();
      real period = real'(config_now.period_fixed()) / 256.0;
      real start;
      bubble_permille = 0;
      run_until(now + 40 * SPC);
      uart_traffic(4, period, 1, 0, 0);

      // reset inside a break
      start = generator.uart_frame(
          real'(now) + 5.0,
          period,
          int'(config_now.data_bits),
          config_now.parity,
          config_now.stop2,
          1
      );
      generator.lines[LineData].drive(longint'(start), 1'b1, generator.planned[LineData]);
      run_until(now + 5 + longint'(3.5 * period));
      do_reset();
      run_until(longint'(start) + 40 * SPC);
      uart_traffic(4, period, 1, 0, 0);
    endtask

    // CAN AND LIN STREAMS
    // Base-format data frame from SOF to the end of EOF, stuffed, with the ACK
    // slot driven dominant
    function void can_frame(int id, int data_bytes, ref bit bits[$]);
      bit raw[$];
      logic [14:0] crc;
      int run;
      bit last;
      raw.push_back(1'b0);
      for (int index = 10; index >= 0; index--) raw.push_back(id[index]);
      repeat (3) raw.push_back(1'b0);
      for (int index = 3; index >= 0; index--) raw.push_back(data_bytes[index]);
      for (int count = 0; count < data_bytes; count++) begin
        logic [7:0] value = 8'($urandom_range(255));
        for (int index = 7; index >= 0; index--) raw.push_back(value[index]);
      end
      crc = '0;
      foreach (raw[index]) begin
        bit next = raw[index] ^ crc[14];
        crc = crc << 1;
        if (next) crc = crc ^ 15'h4599;
      end
      for (int index = 14; index >= 0; index--) raw.push_back(crc[index]);
      run  = 0;
      last = 1'b1;
      foreach (raw[index]) begin
        bits.push_back(raw[index]);
        if (raw[index] == last) run++;
        else begin
          run  = 1;
          last = raw[index];
        end
        if (run == 5) begin
          bits.push_back(~last);
          last = ~last;
          run  = 1;
        end
      end
      bits.push_back(1'b1);
      bits.push_back(1'b0);
      bits.push_back(1'b1);
      repeat (7) bits.push_back(1'b1);
    endfunction

    // A frame cut by a stuff error: six dominant bits, error flag, delimiter
    function void can_error_frame(int id, ref bit bits[$]);
      bit frame[$];
      int cut;
      can_frame(id, $urandom_range(1, 8), frame);
      cut = $urandom_range(14, frame.size() - 12);
      for (int index = 0; index < cut; index++) bits.push_back(frame[index]);
      repeat (6 + $urandom_range(0, 6)) bits.push_back(1'b0);
      repeat (8) bits.push_back(1'b1);
    endfunction

    // Send bits at a bit time and run until they are decided
    task send_bits(bit bits[$], real bit_time, int tail_bits);
      real start = real'(now) + $urandom_range(0, 15);
      real stop_time = generator.bit_stream(start, bit_time, bits);
      run_until(longint'(stop_time) + longint'(tail_bits) * longint'(bit_time) + 4 * SPC);
    endtask

    function bitrec_config fixed_async(proto_e proto, longint period, longint point, int sjw);
      bitrec_config next = fixed_uart(period, point, sjw, 8);
      next.proto = proto;
      return next;
    endfunction

    function bitrec_config random_can();
      longint period = longint'($urandom_range(8 * 256, 48 * 256));
      int sjw_max = int'((period - 6 * 256) >> 8);
      if ($urandom_range(4) == 0) period = longint'($urandom_range(49 * 256, 4000 * 256));
      sjw_max = int'((period - 6 * 256) >> 8);
      return fixed_async(
          PROTO_CAN,
          period,
          period * longint'($urandom_range(
              55, 88
          )) / 100,
          $urandom_range(
              0, sjw_max < 4 ? sjw_max : 4)
      );
    endfunction

    // Frames with a stuff bit after the last identifier bit, random frames and
    // SOF in the second or third intermission bit
    task test_can_frames(int rounds);
      for (int round = 0; round < rounds; round++) begin
        bitrec_config next = random_can();
        real bit_time;
        bit bits[$];
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = $urandom_range(2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = $urandom_range(1) ? 0.5 : 0.0;
        bit_time = real'(next.period_fixed()) / 256.0 * (1.0 + rate_error());
        for (int frame = 0; frame < 4; frame++) begin
          can_frame(frame == 0 ? 'h7e0 : $urandom_range(0, 'h7ff), $urandom_range(0, 8), bits);
          repeat ($urandom_range(1, 3)) bits.push_back(1'b1);
        end
        repeat (12) bits.push_back(1'b1);
        send_bits(bits, bit_time, 2);
      end
    endtask

    // Stuff error mid-frame, then back-to-back frames with SOF in the second
    // and third intermission bits, at +3% and -3%
    task test_can_error();
      for (int round = 0; round < 8; round++) begin
        bitrec_config next = random_can();
        real bit_time;
        bit bits[$];
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = (round % 2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        bit_time = real'(next.period_fixed()) / 256.0 * (round % 4 < 2 ? 1.03 : 0.97);
        can_frame($urandom_range(0, 'h7ff), 2, bits);
        bits.push_back(1'b1);
        can_error_frame($urandom_range(0, 'h7ff), bits);
        for (int frame = 0; frame < 3; frame++) begin
          // intermission bits before the next SOF: 1 or 2
          repeat (1 + (frame + round) % 2) bits.push_back(1'b1);
          can_frame($urandom_range(0, 'h7ff), $urandom_range(0, 8), bits);
        end
        repeat (12) bits.push_back(1'b1);
        send_bits(bits, bit_time, 2);
      end
    endtask

    // 8 samples per bit with an edge near the word boundary between two
    // decisions
    task test_can_boundary();
      for (int round = 0; round < 16; round++) begin
        bitrec_config next = fixed_async(
            PROTO_CAN, 8 * 256, longint'($urandom_range(4 * 256, 6 * 256)), $urandom_range(1, 2)
        );
        bit bits[$];
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = (round % 2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        for (int frame = 0; frame < 3; frame++) begin
          can_frame($urandom_range(0, 'h7ff), $urandom_range(0, 8), bits);
          repeat (3) bits.push_back(1'b1);
        end
        send_bits(bits, round % 2 ? 8.24 : 7.76, 2);
      end
    endtask

    // LIN header and response as 8N1 bytes after a break of a given length
    function void lin_bytes(int count, ref bit bits[$]);
      for (int index = 0; index < count; index++) begin
        logic [7:0] value = (index == 0) ? 8'h55 : 8'($urandom_range(255));
        bits.push_back(1'b0);
        for (int bit_index = 0; bit_index < 8; bit_index++) bits.push_back(value[bit_index]);
        bits.push_back(1'b1);
        if ($urandom_range(3) == 0) bits.push_back(1'b1);
      end
    endfunction

    task lin_frame(longint break_length, real bit_time);
      bit bits[$];
      longint fall = now + longint'($urandom_range(3, 30));
      real start;
      generator.lines[LineData].drive(fall, 1'b0, generator.planned[LineData]);
      generator.lines[LineData].drive(fall + break_length, 1'b1, generator.planned[LineData]);
      start = real'(fall + break_length) + bit_time * (1.0 + $urandom_range(0, 10) / 10.0);
      lin_bytes($urandom_range(2, 10), bits);
      start = generator.bit_stream(start, bit_time, bits);
      run_until(longint'(start) + 2 * longint'(bit_time) + 4 * SPC);
    endtask

    // Breaks of exactly ceil(11 T) and one sample less, then frames at 3% mismatch
    task test_lin(int rounds);
      for (int round = 0; round < rounds; round++) begin
        longint period = round < 2 ? longint'($urandom_range(
            8 * 256, 24 * 256
        )) : longint'($urandom_range(
            8 * 256, 400 * 256
        ));
        bitrec_config next = fixed_async(PROTO_LIN, period, period / 2, $urandom_range(0, 2));
        real bit_time = real'(period) / 256.0;
        park_lines(next);
        apply_config(next, 0);
        bubble_permille = (round % 2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        lin_frame(next.break_samples(), bit_time * (1.0 + rate_error()));
        lin_frame(next.break_samples() - 1, bit_time * (1.0 + rate_error()));
        lin_frame(next.break_samples() + longint'($urandom_range(0, 40)), bit_time * 1.03);
        lin_frame(next.break_samples() + longint'($urandom_range(0, 40)), bit_time * 0.97);
      end
    endtask

    // Breaks of 13 bus bits from a bus 1%, 2% and 3% faster than a slot of
    // T = 16, three frames each. Every break must end in a marker.
    task test_lin_fast();
      bitrec_config next = fixed_async(PROTO_LIN, 16 * 256, 8 * 256, 2);
      real bit_times[3] = '{15.84, 15.68, 15.52};
      int unsigned breaks_before;
      park_lines(next);
      apply_config(next, 0);
      bubble_permille = 0;
      generator.glitch_permille = 0;
      generator.jitter = 0.0;
      breaks_before = break_markers;
      foreach (bit_times[rate]) begin
        repeat (3) lin_frame(longint'($floor(13.0 * bit_times[rate])), bit_times[rate]);
      end
      drain();
      if (break_markers - breaks_before != 9)
        report_error($sformatf("%0d break markers for 9 breaks of 13 bus bits",
                               break_markers - breaks_before));
    endtask

    // COMMITS WITH WORDS IN FLIGHT
    // The slot is committed alternately to CAN (T = 8, SJW 3) and SPI (CPOL 0,
    // CPHA 0, select active low) with the clock line toggling every 3 samples,
    // the data line high and the select line low. As at the top level, the
    // configuration changes with the first of 1 to 4 old-epoch words that
    // still reach the unit before the restart word.
    function bitrec_config mode_config(bit can);
      longint point = longint'($urandom_range(1, 6)) * 256;
      bitrec_config next = fixed_async(PROTO_CAN, 8 * 256, point, 3);
      if (!can) begin
        next.proto = PROTO_SPI;
        next.cpol = 1'b0;
        next.cpha = 1'b0;
        next.cs_high = 1'b0;
      end
      return next;
    endfunction

    // With bubbles on, about a third of the clocks in flight are bubbles, and
    // the change can come with one.
    task commit_in_flight(bitrec_config next, int in_flight);
      config_now = next;
      commit_next = next;
      model.cfg = next;
      repeat (in_flight) begin
        while (bubble_permille != 0 && $urandom_range(2) == 0) clock_word(1'b0, 1'b1, 1'b1);
        clock_word(1'b1, 1'b1, 1'b1);
      end
      new_epoch();
    endtask

    task test_commit_in_flight(int commits);
      longint stop_sample;
      generator.lines[LineSelect].drive(now, 1'b0, generator.planned[LineSelect]);
      generator.lines[LineData].drive(now, 1'b1, generator.planned[LineData]);
      stop_sample = now + longint'(commits + 1) * 64 * SPC;
      for (longint at = now + 3; at < stop_sample; at += 3)
      generator.lines[LineClock].toggle_at(at);
      apply_config(mode_config(1'b1), 0);
      bubble_permille = 0;
      generator.glitch_permille = 0;
      generator.jitter = 0.0;
      for (int index = 0; index < commits; index++) begin
        int in_flight = $urandom_range(1, 4);
        run_until(now + longint'($urandom_range(20, 60) - in_flight) * SPC);
        commit_in_flight(mode_config(index % 2 == 1), in_flight);
      end
      run_until(now + 20 * SPC);
    endtask

    // PROTOCOL CHANGES WITH WORDS IN FLIGHT
    // Each change reaches the unit with 1 to 10 old-epoch words before the
    // restart word. A return round takes the slot from LIN, with its data line
    // held low past a break, to SPI with the data line toggling every 7 samples
    // and the clock every 3, and back to LIN, UART or CAN (T = 16, SP = 8,
    // SJW 2). A change round commits a new period, another asynchronous
    // protocol or another UART frame format in the middle of the traffic.
    function void toggle_line(int line, longint from, longint stop_sample, int step);
      for (longint at = from; at < stop_sample; at += longint'(step))
      generator.lines[line].drive(at, ~generator.planned[line], generator.planned[line]);
    endfunction

    // Frames of the current setting on the data line from time start, returns
    // their end
    function real async_frames(real start, real bit_time, int frames);
      bit bits[$];
      if (config_now.proto == PROTO_UART && start < real'(idle_until)) start = real'(idle_until);
      for (int frame = 0; frame < frames; frame++) begin
        case (config_now.proto)
          PROTO_UART: begin
            bit line_break = $urandom_range(9) == 0;
            start = generator.uart_frame(start, bit_time, int'(config_now.data_bits),
                                         config_now.parity, config_now.stop2, int'(line_break));
            if (line_break) begin
              generator.lines[LineData].drive(generator.place(start + bit_time), 1'b1,
                                              generator.planned[LineData]);
              start += 2 * bit_time;
            end
          end
          PROTO_LIN: begin
            longint fall = generator.place(start);
            longint rise = fall + config_now.break_samples() + longint'($urandom_range(0, 40));
            generator.lines[LineData].drive(fall, 1'b0, generator.planned[LineData]);
            generator.lines[LineData].drive(rise, 1'b1, generator.planned[LineData]);
            bits.delete();
            lin_bytes($urandom_range(2, 6), bits);
            start = generator.bit_stream(real'(rise) + bit_time, bit_time, bits);
          end
          default: begin
            bits.delete();
            repeat (12) bits.push_back(1'b1);
            can_frame($urandom_range(0, 'h7ff), $urandom_range(0, 8), bits);
            start = generator.bit_stream(start, bit_time, bits);
          end
        endcase
        start += bit_time * $urandom_range(0, 2);
      end
      return start;
    endfunction

    task async_traffic(int frames);
      real bit_time = real'(config_now.period_fixed()) / 256.0 * (1.0 + rate_error());
      real stop = async_frames(real'(now) + $urandom_range(0, 20), bit_time, frames);
      run_until(longint'(stop + 2 * bit_time) + 4 * SPC);
    endtask

    function bitrec_config return_config(proto_e proto);
      return fixed_async(proto, 16 * 256, 8 * 256, 2);
    endfunction

    task return_round(proto_e proto);
      longint start = now;
      longint back_at = start + longint'($urandom_range(1200, 1600));
      longint quiet_at = back_at + 10 * SPC + longint'($urandom_range(16, 80));

      // clock every 3 samples, select low, data low from 400 and toggling from 800
      generator.lines[LineSelect].drive(start, 1'b0, generator.planned[LineSelect]);
      generator.lines[LineData].drive(start, 1'b1, generator.planned[LineData]);
      toggle_line(LineClock, start + 3, quiet_at, 3);
      generator.lines[LineData].drive(start + 400, 1'b0, generator.planned[LineData]);
      toggle_line(LineData, start + 800, quiet_at, 7);
      generator.lines[LineData].drive(quiet_at, 1'b1, generator.planned[LineData]);

      commit_in_flight(return_config(PROTO_LIN), $urandom_range(1, 10));
      run_until(start + longint'($urandom_range(680, 720)));
      commit_in_flight(return_config(PROTO_SPI), $urandom_range(1, 10));
      run_until(back_at);
      $display("return to %s", proto.name());
      commit_in_flight(return_config(proto), $urandom_range(1, 10));
      run_until(quiet_at + SPC);
      async_traffic(2);
    endtask

    // Next setting: 0 a new period, 1 another protocol, 2 another UART format
    function bitrec_config changed_config(int kind);
      bitrec_config next = new();
      proto_e protocols[3] = '{PROTO_UART, PROTO_LIN, PROTO_CAN};
      proto_e target = config_now.proto;
      bit [24:0] old_period = config_now.period_int;
      if (kind == 1) begin
        target = protocols[$urandom_range(2)];
        while (target == config_now.proto) target = protocols[$urandom_range(2)];
      end
      if (kind == 2) begin
        next.proto = PROTO_UART;
        next.period_int = config_now.period_int;
        next.period_frac = config_now.period_frac;
        next.point_int = config_now.point_int;
        next.point_frac = config_now.point_frac;
        next.sjw = config_now.sjw;
        do begin
          next.data_bits = 4'($urandom_range(5, 9));
          next.parity = parity_e'($urandom_range(4));
          next.stop2 = 1'($urandom_range(1));
        end while (config_now.proto == PROTO_UART && next.data_bits == config_now.data_bits &&
                   next.parity == config_now.parity && next.stop2 == config_now.stop2);
        return next;
      end
      if (!next.randomize() with {proto == local:: target;}) $fatal(1, "randomize failed");

      // short periods only, with the sample point and SJW drawn again
      do begin
        next.period_int = 25'($urandom_range(8, 40));
      end while (kind == 0 && next.period_int == old_period);
      next.period_frac = 8'($urandom_range(255));
      next.post_randomize();
      if (kind == 0) begin
        next.data_bits = config_now.data_bits;
        next.parity = config_now.parity;
        next.stop2 = config_now.stop2;
      end
      return next;
    endfunction

    task change_round(int kind);
      bitrec_config next = changed_config(kind);
      real bit_time = real'(config_now.period_fixed()) / 256.0 * (1.0 + rate_error());
      real start = real'(now) + $urandom_range(0, 20);
      real stop = async_frames(start, bit_time, 2);
      longint change_at = longint'(start) + longint'($urandom_range(0, int'(stop - start)));
      run_until(change_at);
      $display("change to %s", next.describe());
      commit_in_flight(next, $urandom_range(1, 10));
      run_until(longint'(stop + 2 * bit_time) + 4 * SPC);
    endtask

    task test_proto_return(int rounds);
      proto_e returns[3] = '{PROTO_LIN, PROTO_UART, PROTO_CAN};
      int kinds[4] = '{0, 1, 2, 1};
      generator.glitch_permille = 0;
      generator.jitter = 0.0;
      bubble_permille = 0;
      run_until(now + 8 * SPC);
      for (int round = 0; round < rounds; round++) begin
        bubble_permille = (round / 3) % 2 * 100;
        return_round(returns[round % 3]);
      end
      for (int round = 0; round < 3 * rounds; round++) begin
        bubble_permille = (round / 3) % 2 * 100;
        change_round(kinds[round % 4]);
      end
    endtask

    // A restart in mid-frame, frames without the idle gap, then after it
    task test_uart_restart(int rounds);
      for (int round = 0; round < rounds; round++) begin
        real period;
        real start;
        longint restart_at;
        random_config(PROTO_UART, 0);
        period = real'(config_now.period_fixed()) / 256.0;
        bubble_permille = (round % 2) * 50;
        generator.glitch_permille = 0;
        generator.jitter = 0.0;
        uart_traffic(1, period, 0, 0, 0);

        // restart a few bits into a frame, which is followed by close frames
        start = real'(now) + 5.0;
        restart_at = longint'(start + period * $urandom_range(1, config_now.frame_bits() - 1));
        for (int frame = 0; frame < 3; frame++)
        start = generator.uart_frame(start, period, int'(config_now.data_bits), config_now.parity,
                                     config_now.stop2, 0) + period * $urandom_range(0, 1);
        run_until(restart_at);
        new_epoch();
        run_until(longint'(start) + 4 * SPC);
        uart_traffic(3, period * (1.0 + rate_error()), 1, 0, 0);
      end
    endtask

    // MAIN
    task main();
      int seed;
      bit coverage_ok;
      if (!$value$plusargs("test=%s", test_name)) test_name = "uart_random";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      long_run = $test$plusargs("long");
      void'($urandom(seed));
      generator = new();
      model = new();
      model.spc = SPC;
      config_now = fixed_uart(16 * 256, 8 * 256, 1, 8);
      model.cfg = config_now;
      model.restart_from(0);
      cfg = config_now.packed_cfg();
      now = 0;
      idle_until = config_now.idle_samples() + 1;
      epoch = '0;
      restart_pending = 1'b1;
      bubble_permille = 0;
      enable = 1'b0;
      restart = 1'b0;
      tag_in = '0;
      level = '0;
      edges = '0;
      errors = 0;
      repeat (3) tick();
      rst_n = 1'b1;

      case (test_name)
        "uart_random": test_uart_random(long_run ? 30 : 12);
        "spi_random": test_spi_random(long_run ? 30 : 12, 1'b0);
        "spi_fast": test_spi_random(long_run ? 20 : 10, 1'b1);
        "boundary": test_boundary();
        "period8": test_period8();
        "period_max": test_period_max();
        "sjw_clamp": test_sjw_clamp();
        "reset_idle": test_reset_idle();
        "can_frames": test_can_frames(long_run ? 40 : 12);
        "can_error": test_can_error();
        "can_boundary": test_can_boundary();
        "lin": test_lin(long_run ? 24 : 8);
        "lin_fast": test_lin_fast();
        "commit_in_flight": test_commit_in_flight(long_run ? 40 : 12);
        "proto_return": test_proto_return(long_run ? 18 : 6);
        "uart_restart": test_uart_restart(long_run ? 20 : 6);
        "uart_glitch": test_uart_glitch();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
      drain();
      drain();

      // Each directed test must have reached the case it was written for
      coverage_ok = 1'b1;
      case (test_name)
        "boundary": coverage_ok = full_words > 0;
        "sjw_clamp":
        coverage_ok = model.clamp_late > 0 && model.clamp_early > 0 && model.resync_inside > 0;
        "spi_fast": coverage_ok = model.rate_errors > 0 && marker_overflows > 0;
        "uart_random":
        coverage_ok = model.false_starts > 0 && model.breaks > 0 && model.clamp_early > 0;
        "can_error": coverage_ok = model.can_rehard > 0;
        "can_boundary": coverage_ok = model.boundary_resyncs > 0 && full_words > 0;
        "lin": coverage_ok = model.break_marks > 0 && model.break_misses > 0 && markers_checked > 0;
        "lin_fast": coverage_ok = model.break_marks >= 9 && markers_checked > 0;
        "commit_in_flight": coverage_ok = old_epoch_decisions > 0 && decisions_checked > 0;
        "proto_return":
        coverage_ok = old_epoch_decisions > 0 && model.break_marks > 0 && decisions_checked > 0;
        "uart_restart": coverage_ok = model.idle_blocked > 0 && decisions_checked > 0;
        "uart_glitch": coverage_ok = model.false_starts > 0 && full_words > 0;
        default: coverage_ok = decisions_checked > 0;
      endcase

      $display(
          "%s seed %0d: words %0d, decisions %0d, markers %0d, full words %0d, marker overflow %0d, break markers %0d, old-epoch decisions %0d",
          test_name, seed, words_checked, decisions_checked, markers_checked, full_words,
          marker_overflows, break_markers, old_epoch_decisions);
      $display(
          "  model: hard sync %0d, resync %0d, clamp late %0d, clamp early %0d, floor %0d, false start %0d, break %0d, rate err %0d, cs %0d/%0d",
          model.hard_syncs, model.resync_inside, model.clamp_late, model.clamp_early,
          model.floor_raised, model.false_starts, model.breaks, model.rate_errors,
          model.cs_asserts, model.cs_releases);
      $display(
          "  model: idle blocked %0d, break marks %0d, break misses %0d, CAN hard resync %0d, boundary resync %0d",
          model.idle_blocked, model.break_marks, model.break_misses, model.can_rehard,
          model.boundary_resyncs);
      if (errors != 0 || !coverage_ok || decisions_checked == 0) begin
        $display("FAIL %s seed %0d: %0d errors, coverage %s", test_name, seed, errors,
                 coverage_ok ? "ok" : "missed");
        $fatal(1);
      end
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    endtask
  endclass

  initial begin
    bench run;
    run = new();
    run.main();
  end

endmodule
