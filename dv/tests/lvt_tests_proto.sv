  // GENERATORS FOR DIRECTED PROTOCOL TESTS

  // Every frame carries one of two identifiers, standard or extended, and
  // picks its own payload.
  class lvt_can_id_gen extends lvt_can_gen;
    bit [10:0] standard_id;
    bit [28:0] extended_id;
    int unsigned cross_percent;  // the other format with the same identifier bits
    int unsigned force_fault;  // percent of frames with a stuff error
    longint unsigned expected;
    longint unsigned stuff_faults;
    longint unsigned clean;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void next_frame();
      bit swapped;
      super.next_frame();
      frame.overload = 0;
      frame.fault = CAN_FRAME_OK;
      swapped = (frame.fill_seed[15:9] % 100) < cross_percent;
      if (frame.fill_seed[0]) begin
        frame.extended = 0;
        frame.base_id  = swapped ? extended_id[28:18] : standard_id;
        frame.ext_id   = '0;
      end else begin
        frame.extended = 1;
        {frame.base_id, frame.ext_id} = swapped ? {standard_id, 18'(frame.fill_seed[31:14])} : extended_id;
      end
      if ((frame.fill_seed[22:16] % 100) < force_fault) frame.fault = CAN_FRAME_STUFF;
      frame.build();
      if (frame.fault == CAN_FRAME_STUFF) stuff_faults++;
      if (frame.fault == CAN_FRAME_OK) clean++;
      if (frame.fault == CAN_FRAME_OK &&
          (frame.extended ? frame.full_id() == extended_id : frame.base_id == standard_id))
        expected++;
    endfunction
  endclass

  // SPI frames of two or more words, counted for the pair of patterns
  class lvt_spi_pair_gen extends lvt_spi_gen;
    longint unsigned expected;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      bit [31:0] mask;
      super.emit_frame();
      mask = setup.width_mask();
      if (frame.words >= 2 && !frame.drop && !frame.fast &&
          frame.values[0] == (32'(setup.pattern[0]) & mask) &&
          frame.values[1] == (32'(setup.pattern[1]) & mask))
        expected++;
    endfunction
  endclass

  // 7-bit transfers to one address, some cut by a repeated START inside
  // their address byte
  class lvt_i2c_cut_gen extends lvt_i2c_gen;
    bit [6:0] target;
    int unsigned cut_percent;
    longint unsigned expected;
    longint unsigned cuts;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void next_frame();
      super.next_frame();
      frame.ten_bit = 0;
      frame.address = {3'b000, target};
      if (frame.second_address == target) frame.second_address = target ^ 7'h01;
      if ((frame.fill_seed[15:9] % 100) < cut_percent) begin
        frame.kind = I2C_CUT_RESTART;
        frame.cut_spot = 1 + frame.fill_seed[4:0] % 6;
        cuts++;
      end else begin
        frame.kind = I2C_PLAIN;
        expected++;
      end
      frame.build();
    endfunction
  endclass

  // Transfers of both address formats, most of them to the two targets
  class lvt_i2c_target_gen extends lvt_i2c_gen;
    bit [6:0] short_target;
    bit [9:0] long_target;
    int unsigned target_percent;
    longint unsigned expected;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void next_frame();
      super.next_frame();
      if ((frame.fill_seed[15:9] % 100) < target_percent) begin
        frame.address = frame.ten_bit ? long_target : {3'b000, short_target};
        frame.build();
      end
      if (frame.ten_bit ? frame.address == long_target : frame.address[6:0] == short_target)
        expected++;
    endfunction
  endclass

  // LIN frames with a break of exactly 13 bus bits, a one-bit delimiter,
  // identifier 5, data 0x12 0x34, the classic checksum, no space between
  // bytes and 30 idle bits. Each group of frames runs at the next bus bit
  // time of the list.
  class lvt_lin_short_break_gen extends lvt_lin_gen;
    real bus_periods[$];
    int unsigned group_frames = 1;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      keep_frames = 1;
    endfunction

    virtual function int unsigned min_break(real period);
      return LinBreakBits;
    endfunction

    virtual function void next_frame();
      frame.error_percent = 0;
      frame.pattern_percent = 100;
      frame.pattern = '{8'h12, 8'h34};
      frame.enhanced = 0;
      frame.id = 6'd5;
      frame.fill_seed = 0;
      frame.byte_space_roll = 50;  // no extra stop bit after any byte
      frame.post_randomize();
      frame.break_bits = LinBreakBits;
      frame.delimiter_bits = 1;
      frame.response_space = 0;
      frame.idle_bits = 30;
      setup.bus_period_fixed = bus_periods[(frames_sent / group_frames) % bus_periods.size()];
    endfunction
  endclass

  // PROTOCOL TESTS
  // CAN ERROR FRAME AND OVERLOAD FLAGS
  // Every other frame has a form error. Its error flag and delimiter are
  // followed by an overload flag in the first intermission bit, then one in
  // the second, and the next frame starts in the third intermission bit.
  // Frames are drawn until no two falling edges from the start of frame to
  // the ACK slot are more than 4 bits apart, because the 75% sample point
  // at -3% lies outside the CAN envelope for longer gaps and would lose
  // frames for a reason this test does not look at.
  class lvt_can_overload_gen extends lvt_can_gen;
    localparam int unsigned LongestGap = 4;
    localparam bit [7:0] BusyBytes[8] = '{8'h55, 8'hAA, 8'h5A, 8'hA5, 8'h69, 8'h96, 8'h4A, 8'hB5};

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    // bus bits of a clean frame up to its ACK slot
    function int unsigned longest_gap();
      int unsigned last;
      int unsigned gap;
      last = 0;
      gap = 0;
      for (int unsigned i = 1; i + 11 < frame.bus_bits.size(); i++) begin
        if (frame.bus_bits[i] || !frame.bus_bits[i-1]) continue;
        if (i - last > gap) gap = i - last;
        last = i;
      end
      if (frame.bus_bits.size() - 11 - last > gap) gap = frame.bus_bits.size() - 11 - last;
      return gap;
    endfunction

    virtual function void next_frame();
      int unsigned tries;
      super.next_frame();
      frame.extended = 0;
      frame.remote = 0;
      frame.overload = 0;
      frame.idle_bits = 0;
      frame.intermission = CanIntermission;
      frame.fault = CAN_FRAME_OK;
      tries = 0;
      do begin
        frame.base_id = 11'($urandom);
        frame.dlc = 4'($urandom_range(0, 8));
        frame.data = new[frame.data_bytes()];
        foreach (frame.data[i]) frame.data[i] = BusyBytes[$urandom_range(0, 7)];
        frame.build();
        tries++;
      end while (longest_gap() > LongestGap && tries < 100000);
      if (tries >= 100000) $fatal(1, "no CAN frame with short gaps found");
      if (frames_sent[0]) return;

      // form error, then overload flags in place of the error tail intermission
      frame.fault = CAN_FRAME_FORM;
      frame.build();
      repeat (CanIntermission) begin
        void'(frame.bus_bits.pop_back());
        void'(frame.stuff.pop_back());
      end
      frame.push_run(1'b0, CanErrorFlag);
      frame.push_run(1'b1, CanErrorDelimiter + 1);
      frame.push_run(1'b0, CanErrorFlag);
      frame.push_run(1'b1, CanErrorDelimiter + 2);
      frame.idle_bits = 0;
    endfunction
  endclass

  // UART GLITCHES BEFORE A START BIT
  // Frame pairs of 0x41 at exactly 8 samples per bit. The stop decision of
  // the first frame is placed at a chosen position of its word, one-sample
  // low glitches follow it, and then the second frame starts. Each pattern
  // gives the glitch offsets and the start edge offset from the stop
  // decision. The first patterns give false starts only (every glitch is
  // sampled high), and the merged ones let the first glitch candidate read
  // the start bit, so the stop, start and data bit 0 decisions share the
  // stop word. In the last pattern the first glitch is sampled high and the
  // second, which comes before that start sample, reads the start bit, so
  // the frame starts at the second glitch edge.
  class lvt_uart_glitch_gen extends lvt_uart_gen;
    int unsigned pattern;
    int unsigned stop_positions;
    int unsigned merged_pairs;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    function void put_frame(longint unsigned start, bit [7:0] data);
      bit bits[$];
      bits.push_back(1'b0);
      for (int j = 0; j < 8; j++) bits.push_back(data[j]);
      bits.push_back(1'b1);
      line_put(LineData, start, 1'b0);
      for (int i = 1; i < bits.size(); i++) begin
        if (bits[i] != bits[i-1]) line_put(LineData, start + 8 * i, bits[i]);
      end
    endfunction

    virtual function void emit_frame();
      int unsigned glitches[$];
      int unsigned start_offset;
      longint unsigned first;
      longint unsigned stop;
      longint unsigned second;
      int unsigned position;

      // patterns for SP 2 and SP 4, with SJW 2
      case ({setup.sample_int == 4, 3'(pattern % 5)})
        4'b0000: begin glitches = '{1}; start_offset = 7; end
        4'b0001: begin glitches = '{1, 3, 5}; start_offset = 8; end
        4'b0010, 4'b0011: begin glitches = '{1}; start_offset = 3; end
        4'b0100: begin glitches = '{1, 5}; start_offset = 7; end
        4'b1000: begin glitches = '{1}; start_offset = 7; end
        4'b1001: begin glitches = '{1, 3, 5}; start_offset = 10; end
        4'b1010: begin glitches = '{1}; start_offset = 3; end
        4'b1011: begin glitches = '{1, 3}; start_offset = 5; end
        default: begin glitches = '{1, 3}; start_offset = 7; end
      endcase
      if (start_offset < 6) merged_pairs++;
      pattern++;

      position = (frames_sent / 5) % stop_positions;
      first = horizon;
      while ((first + 72 + setup.sample_int) % stim.spc != position) first++;
      stop = first + 72 + setup.sample_int;
      second = stop + start_offset;
      put_frame(first, 8'h41);
      foreach (glitches[i]) begin
        line_put(LineData, stop + glitches[i], 1'b0);
        line_put(LineData, stop + glitches[i] + 1, 1'b1);
      end
      put_frame(second, 8'h41);
      horizon = second + 80 + 8 * pick(10, 30);
      flush_line(LineData, horizon);
      frames_sent++;
      note_frame(PROTO_UART);
    endfunction
  endclass

  class lvt_proto_tests;
    lvt_tests base;
    lvt_env env;
    lvt_build_t build;

    // Waveform check of the focus slot
    int unsigned probe_limit;
    longint unsigned probed_frames;
    longint unsigned probe_errors;
    longint unsigned boundary_edges;
    longint unsigned focus_records;
    bit step_phase;  // for CAN generators of run_probed
    bit short_gaps;  // CAN frames may start in the second intermission bit
    bit probe_raw[NumLines][$];
    bit probe_level[NumLines][$];  // members, since a queue argument is copied on every call
    longint unsigned probe_first;

    function new(lvt_tests base);
      this.base = base;
      env = base.env;
      build = base.build;
    endfunction

    function longint unsigned frames_of(proto_e proto);
      if (!lvt_bus_gen::frames_by_proto.exists(int'(proto))) return 0;
      return lvt_bus_gen::frames_by_proto[int'(proto)];
    endfunction

    function void error(string text);
      probe_errors++;
      env.error(text);
    endfunction

    function lvt_config new_config(proto_e focus, bit mix_all);
      lvt_config configuration;
      configuration = new(build);
      configuration.srandom($urandom);
      configuration.mix_all = mix_all;
      configuration.period_log2_max = base.plusarg("PERIOD_LOG2", 12);
      for (int s = 0; s < MaxSlots; s++) begin
        configuration.slots[s].srandom($urandom);
      end
      if (!configuration.draw(focus, 0)) $fatal(1, "configuration draw failed");
      return configuration;
    endfunction

    // Slot 0 alone, no errors, no glitches
    function lvt_config quiet_config(proto_e focus);
      lvt_config configuration;
      configuration = new_config(focus, 0);
      for (int unsigned s = 1; s < MaxSlots; s++) configuration.slots[s].proto = PROTO_OFF;
      configuration.slots[0].error_percent  = 0;
      configuration.slots[0].drop_percent   = 0;
      configuration.slots[0].glitch_percent = 0;
      configuration.slots[0].can_gap_data = 0;
      if (configuration.slots[0].period_int > 64) begin
        configuration.slots[0].period_int = pick(8, 64);
        configuration.slots[0].sample_int = configuration.slots[0].period_int / 2;
        configuration.slots[0].sjw = pick(1, 2);
      end
      if (configuration.slots[0].asynchronous()) centre_timing(configuration.slots[0]);
      return configuration;
    endfunction

    // Sample point in the middle of the bit, and an SJW that takes up a 3%
    // drift over the ten bits between CAN resync edges. A sample point near
    // either end of the bit leaves the bit within a frame at the drawn
    // mismatch, and such frames are lost for a reason these tests do not
    // look at.
    function void centre_timing(lvt_slot_setup setup);
      int unsigned half;
      half = (setup.period_int * 256 + setup.period_frac) / 2;
      setup.sample_int = half / 256;
      setup.sample_frac = half % 256;
      setup.sjw = (setup.period_int * 35 + 99) / 100;
      if (setup.sjw + 5 > setup.period_int) setup.sjw = setup.period_int - 5;
    endfunction

    // Condition 0 is the AND or OR of the given comparators of slot 0, and
    // it triggers with a holdoff of one word.
    function void only_comparators(lvt_config configuration, bit [NumComparators-1:0] mask,
                                   bit slot_and);
      base.frequent_trigger(configuration, build.spc);
      for (int unsigned c = 0; c < NumComparators; c++) configuration.cmp[0][c] = '0;
      configuration.cond[0].slot_mask = 1;
      configuration.cond[0].cmp_mask = '0;
      configuration.cond[0].cmp_mask[0] = mask;
      configuration.cond[0].slot_and = '0;
      configuration.cond[0].slot_and[0] = slot_and;
      configuration.cond[0].qual_mask = '0;
    endfunction

    function cmp_cfg_t equal(field_id_e field, bit [31:0] value, bit [31:0] mask, bit format = 0,
                             int occurrence = -1);
      cmp_cfg_t entry;
      entry = '0;
      entry.enable = 1;
      entry.kind = CMP_MASK_EQ;
      entry.field = field;
      entry.format = format;
      entry.occ_any = occurrence < 0;
      entry.occurrence = OccW'((occurrence < 0) ? 0 : occurrence);
      entry.a = value;
      entry.b = mask;
      return entry;
    endfunction

    function int unsigned glitch_of(lvt_config configuration, int unsigned line);
      return configuration.glitch[configuration.slots[0].channel[line]];
    endfunction

    // A generator made before the commit starts its frames after it, with
    // the idle lead of a restarted slot
    function lvt_bus_gen attach(lvt_config configuration, lvt_bus_gen gen, int unsigned frames);
      if (gen.horizon < env.stim.now + gen.idle_lead()) gen.horizon = env.stim.now + gen.idle_lead();
      for (int l = 0; l < NumLines; l++) begin
        if (env.stim.last_time(gen.setup.channel[l]) >= gen.horizon)
          gen.horizon = env.stim.last_time(gen.setup.channel[l]) + 1;
      end
      gen.frames_left = frames;
      env.gens.push_back(gen);
      return gen;
    endfunction

    function void glitch_lines(lvt_config configuration, output int unsigned glitch_n[NumLines]);
      for (int l = 0; l < NumLines; l++) glitch_n[l] = glitch_of(configuration, l);
    endfunction

    // Records the model predicts and the design drives over one directed run
    task expect_records(string what, longint unsigned start_predicted,
                        longint unsigned start_captured, longint unsigned expected);
      longint unsigned predicted;
      longint unsigned captured;

      // A frame can end in bits without an edge (CAN EOF, a stop bit), which
      // pass after the line queue has emptied.
      foreach (env.gens[i]) begin
        if (env.gens[i].setup.proto == PROTO_OFF) continue;
        while (env.stim.now <= env.gens[i].horizon) env.tick();
      end
      env.drain();
      predicted = env.scoreboard.predicted - start_predicted;
      captured  = env.acq.captured - start_captured;
      $display("%s: %0d records expected, %0d predicted by the model, %0d driven", what, expected,
               predicted, captured);
      if (predicted != expected || captured != expected) begin
        error($sformatf(
              "%s: %0d records expected from the frames sent, model %0d, design %0d",
              what,
              expected,
              predicted,
              captured
              ));
      end
    endtask

    // WAVEFORM PROBE
    // Raw samples of slot 0 are kept while the run is probed, then filtered
    // and decoded here with code of its own and compared with the frames
    // that the generator logged.
    function void probe_start();
      foreach (probe_raw[l]) probe_raw[l].delete();
      probe_first = env.stim.now;
    endfunction

    function void probe_take(lvt_config configuration);
      int unsigned channel;
      for (int l = 0; l < NumLines; l++) begin
        channel = configuration.slots[0].channel[l];
        for (int unsigned k = 0; k < build.spc; k++)
        probe_raw[l].push_back(env.driver.word[channel][k]);
      end
    endfunction

    // Filtered, inverted line levels, indexed from probe_first
    function void probe_levels(lvt_config configuration, int unsigned line);
      int unsigned n;
      bit level;
      bit steady;
      // The line was idle for many samples before the capture, so the filter
      // starts from the first raw sample.
      n = glitch_of(configuration, line);
      level = (probe_raw[line].size() > 0) ? probe_raw[line][0] : 1'b0;
      probe_level[line].delete();
      for (int i = 0; i < probe_raw[line].size(); i++) begin
        steady = 1;
        for (int j = 1; j < int'(n) && i + j < probe_raw[line].size(); j++) begin
          if (probe_raw[line][i+j] != probe_raw[line][i]) steady = 0;
        end
        if (steady || n < 2) level = probe_raw[line][i];
        probe_level[line].push_back(level ^ configuration.slots[0].invert_of(line));
      end
    endfunction

    task run_probed(lvt_config configuration, int unsigned frames, bit probe,
                    output lvt_bus_gen gen);
      longint unsigned words;
      longint unsigned captured;
      lvt_can_gen can;
      captured = env.acq.captured;
      env.settle(configuration);
      env.write_config(configuration, 0);
      env.arm();
      env.run_words(2);
      env.apply_knobs(configuration);
      env.start_traffic(configuration, frames, 1);
      gen = env.gens[0];
      for (int i = 1; i < env.gens.size(); i++) begin
        if (env.gens[i].setup.proto != PROTO_OFF)
          env.gens[i].frames_left = affordable(env.gens[i].setup, env.gens[i].frames_left);
      end
      if ($cast(can, gen)) begin
        can.plain_frames = $test$plusargs("CAN_PLAIN");
        can.step_phase = step_phase;
        if (short_gaps) can.shortest_intermission = 1;
      end
      if (probe) begin
        void'(keep(gen));
        probe_start();
      end
      while (!env.traffic_done() || (probe && gen.horizon + build.spc >= env.stim.now)) begin
        words = env.scoreboard.words;
        env.tick();
        if (probe && env.scoreboard.words != words) begin
          if (probe_raw[0].size() == 0) probe_first = env.stim.now - build.spc;
          probe_take(configuration);
        end
      end
      env.run_traffic();
      if (probe) check_waveforms(configuration, gen);
      focus_records += focus_count(configuration.slots[0].proto, captured);
    endtask

    // Records of the design from slot 0 with a field of its protocol, among
    // those captured since the given count. The scoreboard has matched each
    // of them with the model.
    function longint unsigned focus_count(proto_e proto, longint unsigned since);
      longint unsigned count;
      int unsigned field;
      count = 0;
      for (int i = env.acq.entries.size() - 1; i >= 0; i--) begin
        if (env.acq.captured - longint'(env.acq.entries.size() - i) < since) break;
        if (env.acq.entries[i].record.source != 0) continue;
        field = env.acq.entries[i].record.field;
        case (proto)
          PROTO_CAN: if (field >= CAN_SOF && field <= CAN_SRR) count++;
          PROTO_LIN: if (field >= LIN_BREAK && field <= LIN_FRAME_ERR) count++;
          PROTO_I2C: if ((field >= I2C_START && field <= I2C_DATA) || field == BITRATE_ERR) count++;
          default: count++;
        endcase
      end
      return count;
    endfunction

    function bit keep(lvt_bus_gen gen);
      lvt_can_gen can;
      lvt_lin_gen lin;
      lvt_i2c_gen i2c;
      if ($cast(can, gen)) can.keep_frames = 1;
      else if ($cast(lin, gen)) lin.keep_frames = 1;
      else if ($cast(i2c, gen)) i2c.keep_frames = 1;
      else return 0;
      return 1;
    endfunction

    // Line levels as VCD, one 1 ps tick per sample, and the frames sent,
    // for a cross-check with sigrok-cli's decoders
    function void write_vcd(lvt_config configuration, lvt_bus_gen gen);
      string path;
      int file;
      lvt_can_gen can;
      lvt_lin_gen lin;
      lvt_i2c_gen i2c;
      if (!$value$plusargs("PROBE_VCD=%s", path)) return;
      file = $fopen({path, ".vcd"}, "w");
      if (file == 0) $fatal(1, "cannot write %s.vcd", path);
      $fwrite(file, "$timescale 1 ps $end\n$scope module probe $end\n");
      $fwrite(file, "$var wire 1 ! scl $end\n$var wire 1 \" data $end\n");
      $fwrite(file, "$upscope $end\n$enddefinitions $end\n");
      foreach (probe_level[LineData][n]) begin
        if (n != 0 && level_at(
                LineData, probe_first + n
            ) == level_at(
                LineData, probe_first + n - 1
            ) && level_at(
                LineClock, probe_first + n
            ) == level_at(
                LineClock, probe_first + n - 1
            ))
          continue;
        $fwrite(file, "#%0d\n%0d!\n%0d\"\n", n, level_at(LineClock, probe_first + n), level_at(
                LineData, probe_first + n));
      end
      $fwrite(file, "#%0d\n", probe_level[LineData].size());
      $fclose(file);
      file = $fopen({path, ".txt"}, "w");
      $fwrite(file, "bus period %f, first sample %0d\n", configuration.slots[0].bus_period(),
              probe_first);
      if ($cast(can, gen)) begin
        foreach (can.log[i]) begin
          $fwrite(file, "%0d %s data", can.log[i].start - probe_first, can.log[i].describe());
          foreach (can.log[i].data[b]) $fwrite(file, " %02h", can.log[i].data[b]);
          $fwrite(file, " crc %04h\n", can.log[i].crc);
        end
      end else if ($cast(lin, gen)) begin
        foreach (lin.log[i]) begin
          $fwrite(file, "%0d %s data", lin.log[i].start - probe_first, lin.log[i].describe());
          foreach (lin.log[i].data[b]) $fwrite(file, " %02h", lin.log[i].data[b]);
          $fwrite(file, "\n");
        end
      end else if ($cast(i2c, gen)) begin
        foreach (i2c.log[i]) begin
          $fwrite(file, "%0d %s data", i2c.log[i].start - probe_first, i2c.log[i].describe());
          foreach (i2c.log[i].data[b]) $fwrite(file, " %02h", i2c.log[i].data[b]);
          $fwrite(file, "\n");
        end
      end
      $fclose(file);
    endfunction

    function void check_waveforms(lvt_config configuration, lvt_bus_gen gen);
      lvt_can_gen can;
      lvt_lin_gen lin;
      lvt_i2c_gen i2c;
      probe_levels(configuration, LineData);
      probe_level[LineClock].delete();
      if (configuration.slots[0].proto == PROTO_I2C) probe_levels(configuration, LineClock);
      if (probed_frames == 0) write_vcd(configuration, gen);
      if ($cast(can, gen)) begin
        foreach (can.log[i]) check_can(can.log[i], configuration.slots[0].bus_period());
      end else if ($cast(lin, gen)) begin
        foreach (lin.log[i]) check_lin(lin.log[i], configuration.slots[0]);
      end else if ($cast(i2c, gen)) begin
        foreach (i2c.log[i]) begin
          if (i + 1 < i2c.log.size() && !check_i2c(i2c.log[i], i2c.log[i+1].start))
            $display(
                "  after %s\n  SCL %s\n  SDA %s",
                (i > 0) ? i2c.log[i-1].describe() : "nothing",
                trace(
                    LineClock, i2c.log[i].start - 8
                ),
                trace(
                    LineData, i2c.log[i].start - 8
                )
            );
        end
      end
    endfunction

    function bit level_at(int unsigned line, longint unsigned sample);
      if (sample < probe_first || sample - probe_first >= probe_level[line].size()) return 1'b1;
      return probe_level[line][sample-probe_first];
    endfunction

    // Bit values at bit centres, realigned on every edge
    function void sample_bits(longint unsigned start, real period, int unsigned count,
                              output bit bits[$]);
      longint unsigned last_edge;
      longint unsigned at;
      longint unsigned scan;
      int unsigned since;
      last_edge = start;
      since = 0;
      scan = start + 1;
      bits.delete();
      while (bits.size() < count) begin
        at = last_edge + longint'($floor((real'(since) + 0.5) * period));
        while (scan <= at) begin
          if (level_at(
                  LineData, scan
              ) != level_at(
                  LineData, scan - 1
              ) && real'(scan - last_edge) > 0.5 * period) begin
            last_edge = scan;
            since = 0;
            at = last_edge + longint'($floor(0.5 * period));
          end
          scan++;
        end
        bits.push_back(level_at(LineData, at));
        since++;
      end
    endfunction

    function bit [14:0] crc_of(bit bits[$]);
      bit [15:0] remainder;
      remainder = '0;
      foreach (bits[i]) begin
        remainder = {remainder[14:0], bits[i]};
        if (remainder[15]) remainder = remainder ^ 16'hC599;
      end
      for (int i = 0; i < 15; i++) begin
        remainder = {remainder[14:0], 1'b0};
        if (remainder[15]) remainder = remainder ^ 16'hC599;
      end
      return remainder[14:0];
    endfunction

    function void check_can(lvt_can_frame frame, real period);
      bit bus_bits[$];
      bit plain[$];
      bit body[$];
      int unsigned run;
      int unsigned at;
      int unsigned dlc;
      int unsigned count;
      int unsigned total;
      bit [28:0] id;
      bit [14:0] crc;
      if (frame.start + longint'($ceil(
              real'(frame.bus_bits.size() + 1) * period
          )) >= probe_first + probe_level[LineData].size())
        return;
      probed_frames++;
      if (level_at(
              LineData, frame.start - 1
          ) != 1'b1 || level_at(
              LineData, frame.start
          ) != 1'b0) begin
        error($sformatf("CAN probe: no SOF edge at sample %0d", frame.start));
        return;
      end
      sample_bits(frame.start, period, frame.bus_bits.size(), bus_bits);
      foreach (bus_bits[i]) begin
        if (bus_bits[i] != frame.bus_bits[i]) begin
          error($sformatf(
                "CAN probe: bus_bits bit %0d is %0d, frame %s", i, bus_bits[i], frame.describe()));
          return;
        end
      end
      if (frame.faulty()) return;

      // Destuff up to the last CRC bit and a stuff bit after it
      run = 0;
      at = 0;
      count = 0;
      total = bus_bits.size();
      while (at < bus_bits.size()) begin
        if (run == 5) begin
          if (bus_bits[at] == bus_bits[at-1]) begin
            error($sformatf("CAN probe: missing stuff bit at %0d", at));
            return;
          end
          run = 1;
          at++;
          if (plain.size() == total) break;
          continue;
        end
        run = (at > 0 && bus_bits[at] == bus_bits[at-1]) ? run + 1 : 1;
        plain.push_back(bus_bits[at]);
        at++;
        if (plain.size() == 19 && !plain[13]) begin
          dlc   = {plain[15], plain[16], plain[17], plain[18]};
          count = plain[12] ? 0 : ((dlc > 8) ? 8 : dlc);
          total = 19 + 8 * count + 15;
        end
        if (plain.size() == 39 && plain[13]) begin
          dlc   = {plain[35], plain[36], plain[37], plain[38]};
          count = plain[32] ? 0 : ((dlc > 8) ? 8 : dlc);
          total = 39 + 8 * count + 15;
        end
        if (plain.size() == total && run < 5) break;
      end
      id = '0;
      for (int i = 0; i < 11; i++) id[28-i] = plain[1+i];
      if (plain[13]) begin
        for (int i = 0; i < 18; i++) id[17-i] = plain[14+i];
      end
      for (int i = 0; i < 15; i++) crc[14-i] = plain[plain.size()-15+i];
      body = plain[0:plain.size()-16];
      if (plain[13] != frame.extended || id != (frame.extended ? frame.full_id() : {frame.base_id, 18'b0})
          || dlc != frame.dlc || crc != crc_of(
              body
          )) begin
        error($sformatf(
              "CAN probe: decoded id 0x%0h dlc %0d crc 0x%0h (computed 0x%0h), frame %s",
              id,
              dlc,
              crc,
              crc_of(
                  body
              ),
              frame.describe()
              ));
        return;
      end
      for (int b = 0; b < int'(count); b++) begin
        for (int i = 0; i < 8; i++) begin
          if (body[body.size()-8*count+8*b+i] != frame.data[b][7-i]) begin
            error($sformatf("CAN probe: data byte %0d differs, frame %s", b, frame.describe()));
            return;
          end
        end
      end
      if (!bus_bits[at] || bus_bits[at+1] || !bus_bits[at+2]) begin
        error($sformatf(
              "CAN probe: delimiters or ACK wrong after bit %0d, frame %s", at, frame.describe()));
      end
    endfunction

    function void check_lin(lvt_lin_frame frame, lvt_slot_setup setup);
      longint unsigned rise;
      longint unsigned edge_at;
      bit bits[$];
      bit [7:0] value;
      bit [7:0] expected;
      int unsigned index;
      real period;
      period = setup.bus_period();
      if (frame.start + longint'($ceil(
              real'(frame.bus_bits.size() + 1) * period
          )) >= probe_first + probe_level[LineData].size())
        return;
      probed_frames++;
      rise = frame.start;
      while (level_at(
          LineData, rise
      ) == 1'b0 && rise < probe_first + probe_level[LineData].size())
      rise++;
      if (frame.fault != LIN_FRAME_SHORT_BREAK &&
          real'(rise - frame.start) < real'(LinBreakBits) * setup.period_real()) begin
        error($sformatf(
              "LIN probe: break of %0d samples, frame %s", rise - frame.start, frame.describe()));
        return;
      end
      if (frame.fault == LIN_FRAME_SHORT_BREAK || frame.fault == LIN_FRAME_STOP) return;

      // Bytes in UART framing, each found by its start edge
      edge_at = rise;
      for (index = 0; index < frame.byte_count(); index++) begin
        while (level_at(LineData, edge_at) == 1'b1) edge_at++;
        sample_bits(edge_at, period, 10, bits);
        for (int i = 0; i < 8; i++) value[i] = bits[1+i];
        expected = frame.byte_at(index);
        if (bits[0] != 1'b0 || bits[9] != 1'b1 || value != expected) begin
          error($sformatf(
                "LIN probe: byte %0d is 0x%02h, expected 0x%02h, frame %s",
                index,
                value,
                expected,
                frame.describe()
                ));
          return;
        end
        edge_at = edge_at + longint'($floor(9.5 * period));
      end
      if (frame.fault == LIN_FRAME_OK) begin
        if (frame.pid[6] != ^{frame.id[0], frame.id[1], frame.id[2], frame.id[4]} ||
            frame.pid[7] == ^{frame.id[1], frame.id[3], frame.id[4], frame.id[5]})
          error($sformatf("LIN probe: parity bits wrong, frame %s", frame.describe()));
      end
    endfunction

    // Tokens from SCL and SDA: START or repeated START, STOP, and the SDA
    // value at each SCL rise
    function string trace(int unsigned line, longint unsigned from);
      string text;
      text = "";
      for (longint unsigned t = from; t < from + 100; t++)
      text = {text, level_at(line, t) ? "1" : "0"};
      return text;
    endfunction

    function bit check_i2c(lvt_i2c_frame frame, longint unsigned stop_at);
      i2c_token_e seen[$];
      bit open;
      // Fast transfers have pulses that the glitch filter may remove
      if (stop_at >= probe_first + probe_level[LineData].size() || frame.kind == I2C_FAST) return 1;
      probed_frames++;
      open = 0;
      for (longint unsigned t = frame.start; t < stop_at; t++) begin
        if (level_at(LineClock, t) && level_at(LineClock, t - 1)) begin
          if (!level_at(LineData, t) && level_at(LineData, t - 1)) begin
            seen.push_back(open ? I2C_TOKEN_RESTART : I2C_TOKEN_START);
            open = 1;
          end else if (level_at(LineData, t) && !level_at(LineData, t - 1)) begin
            seen.push_back(I2C_TOKEN_STOP);
            open = 0;
          end
        end else if (level_at(LineClock, t) && !level_at(LineClock, t - 1)) begin
          if (level_at(LineData, t) != level_at(LineData, t - 1))
            error($sformatf("I2C probe: SDA moves with SCL at sample %0d", t));
          seen.push_back(level_at(LineData, t) ? I2C_BIT1 : I2C_BIT0);
        end
      end

      // A STOP or repeated START follows an SCL rise that carries no bit
      for (int i = seen.size() - 1; i > 0; i--) begin
        if ((seen[i] == I2C_TOKEN_STOP || seen[i] == I2C_TOKEN_RESTART) &&
            (seen[i-1] == I2C_BIT0 || seen[i-1] == I2C_BIT1)) begin
          seen.delete(i - 1);
          i--;
        end
      end
      if (seen.size() != frame.tokens.size()) begin
        error($sformatf(
              "I2C probe: %0d tokens decoded, %0d sent, frame %s",
              seen.size(),
              frame.tokens.size(),
              frame.describe()
              ));
        return 0;
      end
      foreach (seen[i]) begin
        if (seen[i] != frame.tokens[i]) begin
          error($sformatf(
                "I2C probe: token %0d is %s, sent %s, frame %s",
                i,
                seen[i].name(),
                frame.tokens[i].name(),
                frame.describe()
                ));
          return 0;
        end
      end
      return 1;
    endfunction

    // RANDOM RUNS
    // Every slot's frames per configuration are capped by a clock budget, so
    // a rare long period costs no more than a short one and most frames
    // come from short periods.
    task random_run(proto_e focus);
      lvt_config configuration;
      lvt_bus_gen gen;
      int unsigned target;
      int unsigned frames;
      bit probe;
      target = base.plusarg("FRAMES", 1000);
      probe_limit = base.plusarg("PROBE_FRAMES", 300);
      short_gaps = 1;
      budget = base.plusarg("BUDGET", 10000);
      while (frames_of(
          focus
      ) < target) begin
        configuration = new_config(focus, 1);
        configuration.finish();
        frames = affordable(configuration.slots[0], configuration.frames);
        if (frames_of(focus) + frames > target) frames = target - int'(frames_of(focus));
        probe = probed_frames < probe_limit && configuration.slots[0].period_int < 200;
        run_probed(configuration, frames, probe, gen);
      end
      $display(
          "METRIC test=%s_random frames_uart=%0d frames_spi=%0d frames_lin=%0d frames_can=%0d frames_i2c=%0d probed=%0d probe_errors=%0d focus_records=%0d",
          focus == PROTO_CAN ? "can" : (focus == PROTO_LIN ? "lin" : "i2c"), frames_of(PROTO_UART),
          frames_of(PROTO_SPI), frames_of(PROTO_LIN), frames_of(PROTO_CAN), frames_of(PROTO_I2C),
          probed_frames, probe_errors, focus_records);
      if (probed_frames == 0) error("no frame went through the waveform check");
      if (focus_records == 0) error("no record came from the slot under test");
    endtask

    int unsigned budget = 10000;  // clocks of traffic per slot and configuration

    // Frames of one slot that fit the clock budget, at least one
    function int unsigned affordable(lvt_slot_setup setup, int unsigned frames);
      real samples;
      longint unsigned fit;
      case (setup.proto)
        PROTO_CAN: samples = 130.0 * setup.period_real();
        PROTO_LIN: samples = 140.0 * setup.period_real();
        PROTO_UART: samples = 13.0 * setup.period_real();
        PROTO_SPI: samples = 8.0 * real'(setup.half_max * setup.word_bits);
        default: samples = 80.0 * real'(setup.half_max);
      endcase
      fit = longint'(real'(budget) * real'(build.spc) / samples) + 1;
      return (fit < frames) ? int'(fit) : frames;
    endfunction

    // CAN DIRECTED TESTS

    // Identifiers whose last bit completes a run of five, so a stuff bit
    // follows it, in both formats
    task can_stuff_id();
      lvt_config configuration;
      lvt_can_frame trial;
      lvt_can_id_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      bit [10:0] standard_id;
      bit [28:0] extended_id;
      trial = new();
      trial.srandom($urandom);
      for (int format = 0; format < 2; format++) begin
        do begin
          void'(trial.randomize());
          trial.fault = CAN_FRAME_OK;
          trial.extended = format;
          trial.build();
        end while (!trial.stuff[trial.id_last+1]);
        if (format == 0) standard_id = trial.base_id;
        else extended_id = trial.full_id();
      end
      $display("stuff bit after the identifier: standard 0x%03h, extended 0x%08h", standard_id,
               extended_id);
      configuration = quiet_config(PROTO_CAN);
      configuration.finish();
      only_comparators(configuration, 4'b0011, 0);
      configuration.cmp[0][0] = equal(CAN_ID, 32'(standard_id), 32'h7FF, 0);
      configuration.cmp[0][1] = equal(CAN_ID, 32'(extended_id), 32'h1FFF_FFFF, 1);
      base.arm_config(configuration);
      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, configuration.slots[0], glitch_n);
      gen.standard_id = standard_id;
      gen.extended_id = extended_id;
      start_predicted = env.scoreboard.predicted;
      start_captured = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 60)));
      env.run_traffic();
      expect_records("stuff bit after the identifier", start_predicted, start_captured,
                     gen.expected);
    endtask

    // Half the frames break a stuff bit. The stuff error and the EOF of a
    // clean frame are both events, so every frame gives one record. The next
    // frame starts in the intermission right after the error delimiter.
    task can_stuff_error();
      lvt_config configuration;
      lvt_can_id_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      configuration = quiet_config(PROTO_CAN);
      configuration.finish();
      only_comparators(configuration, 4'b0011, 0);
      configuration.cmp[0][0] = equal(CAN_STUFF_ERR, 32'h1, 32'h1);
      configuration.cmp[0][1] = equal(CAN_EOF, 32'h7F, 32'h7F);
      base.arm_config(configuration);
      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, configuration.slots[0], glitch_n);
      gen.standard_id = 11'($urandom);
      gen.extended_id = 29'($urandom);
      gen.force_fault = 50;
      gen.error_idle = 0;
      start_predicted = env.scoreboard.predicted;
      start_captured = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 80)));
      env.run_traffic();
      $display("%0d frames, %0d with a stuff error", gen.frames_sent, gen.stuff_faults);
      if (gen.stuff_faults == 0) error("no stuff error was sent");
      expect_records("stuff error mid-frame", start_predicted, start_captured,
                     gen.stuff_faults + gen.clean);
    endtask

    // CAN at 8 samples per bit. With the NCO 3% slow and an SJW of 2 the
    // resync on each recessive-to-dominant edge packs three decisions into
    // one word of the large build.
    task can_boundary(bit three);
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_bus_gen gen;
      longint unsigned start_predicted;
      longint unsigned start_captured;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 4); index++) begin
        configuration = quiet_config(PROTO_CAN);
        setup = configuration.slots[0];
        setup.period_int = 8;
        setup.period_frac = three ? 61 : 0;
        setup.sample_int = three ? 4 : pick(3, 6);
        setup.sample_frac = three ? 31 : pick(0, 255);
        setup.sjw = three ? 2 : pick(0, 2);
        setup.jitter = 0;
        setup.bus_period_fixed = 8.0;
        configuration.finish();
        only_comparators(configuration, 4'b0001, 0);
        configuration.cmp[0][0] = equal(CAN_EOF, 32'h7F, 32'h7F);
        start_predicted = env.scoreboard.predicted;
        start_captured = env.acq.captured;
        boundary_edges = 0;
        step_phase = 1;
        run_probed(configuration, base.plusarg("FRAMES", 40), 1, gen);
        count_boundary_edges(configuration);
        expect_records(three ? "CAN three decisions a word" : "CAN two decisions a word",
                       start_predicted, start_captured, complete_frames(gen));
      end
    endtask

    // Logged CAN frames that reach an EOF of seven recessive bits. An
    // overload flag makes the seventh bit dominant.
    function longint unsigned complete_frames(lvt_bus_gen gen);
      lvt_can_gen can;
      longint unsigned count;
      count = 0;
      if ($cast(can, gen)) begin
        foreach (can.log[i]) begin
          if (!can.log[i].faulty() && !can.log[i].overload) count++;
        end
      end
      return count;
    endfunction

    function void count_boundary_edges(lvt_config configuration);
      probe_levels(configuration, LineData);
      for (int i = 1; i < probe_level[LineData].size(); i++) begin
        if (probe_level[LineData][i] != probe_level[LineData][i-1] && (probe_first + i) % build.spc == 0)
          boundary_edges++;
      end
      $display("edges at position 0: %0d", boundary_edges);
      if (boundary_edges == 0) error("no bit edge at the word boundary");
    endfunction

    // Back-to-back frames at 3%, each starting in the third intermission
    // bit after the last, with data bytes that leave ten bits between
    // falling edges. The sample point sits at either edge of the CAN
    // envelope of the specification (0.27 T + 1 to 0.7 T - 1 samples) and
    // SJW at ceil(0.3 T), at T = 8 and at a longer period.
    task can_back_to_back();
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_can_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      int unsigned sample_fixed;
      for (int unsigned index = 0; index < 8; index++) begin
        configuration = quiet_config(PROTO_CAN);
        setup = configuration.slots[0];
        setup.mismatch_ppm = index[0] ? MismatchMaxPpm : -MismatchMaxPpm;
        setup.period_int = index[2] ? pick(16, 64) : 8;
        setup.period_frac = 0;
        setup.jitter = 0;
        if (index[1]) sample_fixed = setup.period_int * 17920 / 100 - 256;
        else sample_fixed = (setup.period_int * 6912 + 99) / 100 + 256;
        setup.sample_int = sample_fixed / 256;
        setup.sample_frac = sample_fixed % 256;
        setup.sjw = (setup.period_int * 3 + 9) / 10;
        setup.can_gap_data = 1;
        configuration.finish();
        only_comparators(configuration, 4'b0001, 0);
        configuration.cmp[0][0] = equal(CAN_EOF, 32'h7F, 32'h7F);
        base.arm_config(configuration);
        glitch_lines(configuration, glitch_n);
        gen = new(env.stim, setup, glitch_n);
        gen.force_intermission = 2;
        start_predicted = env.scoreboard.predicted;
        start_captured = env.acq.captured;
        void'(attach(configuration, gen, base.plusarg("FRAMES", 20)));
        env.run_traffic();
        expect_records($sformatf(
                       "back to back, T %0d, SP %0d + %0d/256, SJW %0d, mismatch %0d ppm",
                       setup.period_int,
                       setup.sample_int,
                       setup.sample_frac,
                       setup.sjw,
                       setup.mismatch_ppm
                       ), start_predicted, start_captured, gen.frames_sent);
      end
    endtask

    // CAN at T = 8, SP 4 and SJW 3, bus 3% fast and 3% slow, every frame
    // with data bytes 0x07, 0x87, ... so a falling edge comes only every ten
    // bits through the data field.
    task can_sjw_gap();
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_can_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      for (int unsigned index = 0; index < 2; index++) begin
        configuration = quiet_config(PROTO_CAN);
        setup = configuration.slots[0];
        setup.mismatch_ppm = index[0] ? MismatchMaxPpm : -MismatchMaxPpm;
        setup.period_int = 8;
        setup.period_frac = 0;
        setup.sample_int = 4;
        setup.sample_frac = 0;
        setup.sjw = 3;
        setup.jitter = 0;
        setup.can_gap_data = 1;
        configuration.finish();
        only_comparators(configuration, 4'b0011, 0);
        configuration.cmp[0][0] = equal(CAN_EOF, 32'h7F, 32'h7F);
        configuration.cmp[0][1] = equal(CAN_DATA, 32'h87, 32'hFF, 0, 7);
        base.arm_config(configuration);
        glitch_lines(configuration, glitch_n);
        gen = new(env.stim, setup, glitch_n);
        gen.plain_frames = 1;
        start_predicted = env.scoreboard.predicted;
        start_captured = env.acq.captured;
        void'(attach(configuration, gen, base.plusarg("FRAMES", 40)));
        env.run_traffic();
        expect_records($sformatf("SJW 3 over ten-bit gaps, mismatch %0d ppm", setup.mismatch_ppm),
                       start_predicted, start_captured, 2 * gen.frames_sent);
      end
    endtask

    // Error frame, overload flags in the first and second intermission bits,
    // and a frame starting in the third, at -3%, 0 and +3% with sample points
    // of 50% and 75%, at T = 8 and at a longer period. Every start of frame
    // and every clean EOF is an event: 3 records per faulty and clean pair.
    // An overload flag taken as a start of frame would add one.
    task can_overload();
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_can_overload_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      int unsigned sample_fixed;
      int rates[3] = '{-MismatchMaxPpm, 0, MismatchMaxPpm};
      for (int unsigned index = 0; index < 12; index++) begin
        configuration = quiet_config(PROTO_CAN);
        setup = configuration.slots[0];
        setup.mismatch_ppm = rates[index%3];
        setup.period_int = (index >= 6) ? pick(16, 64) : 8;
        setup.period_frac = 0;
        setup.jitter = 0;
        sample_fixed = setup.period_int * 256 * (((index / 3) % 2 == 0) ? 50 : 75) / 100;
        setup.sample_int = sample_fixed / 256;
        setup.sample_frac = sample_fixed % 256;
        setup.sjw = (setup.period_int * 3 + 9) / 10;
        if (setup.sjw + 5 > setup.period_int) setup.sjw = setup.period_int - 5;
        configuration.finish();
        only_comparators(configuration, 4'b0011, 0);
        configuration.cmp[0][0] = equal(CAN_EOF, 32'h7F, 32'h7F);
        configuration.cmp[0][1] = equal(CAN_SOF, 32'h0, 32'h1);
        base.arm_config(configuration);
        glitch_lines(configuration, glitch_n);
        gen = new(env.stim, setup, glitch_n);
        start_predicted = env.scoreboard.predicted;
        start_captured = env.acq.captured;
        void'(attach(configuration, gen, 2 * base.plusarg("FRAMES", 10)));
        env.run_traffic();
        expect_records($sformatf(
                       "overload flags after an error frame, T %0d, SP %0d + %0d/256, mismatch %0d ppm",
                       setup.period_int,
                       setup.sample_int,
                       setup.sample_frac,
                       setup.mismatch_ppm
                       ), start_predicted, start_captured, 3 * (gen.frames_sent / 2));
      end
    endtask

    // UART GLITCHES BEFORE A START BIT
    // T = 8, SP 2 and 4, SJW 2, glitch filter off on the data line. The stop
    // decision of each first frame is placed at positions 0 to 2 in the
    // large build and 0 to 1 in the small one, so the merged patterns put
    // three decisions (stop, start, data bit 0) into one word of the large
    // build and two into one word of the small build.
    task uart_glitch_start();
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_uart_glitch_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      for (int unsigned index = 0; index < 2; index++) begin
        configuration = quiet_config(PROTO_UART);
        setup = configuration.slots[0];
        setup.period_int = 8;
        setup.period_frac = 0;
        setup.sample_int = index ? 4 : 2;
        setup.sample_frac = 0;
        setup.sjw = 2;
        setup.jitter = 0;
        setup.data_bits = 8;
        setup.parity = PARITY_NONE;
        setup.stop2 = 0;
        setup.data_invert = 0;
        configuration.finish();
        configuration.glitch[setup.channel[LineData]] = 0;
        only_comparators(configuration, 4'b0001, 0);
        configuration.cmp[0][0] = equal(UART_DATA, 32'h41, 32'hFF);
        base.arm_config(configuration);
        glitch_lines(configuration, glitch_n);
        gen = new(env.stim, setup, glitch_n);
        gen.stop_positions = (build.spc == 16) ? 3 : 2;
        start_predicted = env.scoreboard.predicted;
        start_captured = env.acq.captured;
        void'(attach(configuration, gen, base.plusarg("FRAMES", 30)));
        env.run_traffic();
        $display("%0d frame pairs, %0d with the glitch merged into the start bit", gen.frames_sent,
                 gen.merged_pairs);
        expect_records($sformatf("UART after glitches, SP %0d", setup.sample_int), start_predicted,
                       start_captured, 2 * gen.frames_sent);
      end
    endtask

    // Identifier comparators of both formats against frames of both
    // formats, including the other format with the same identifier bits
    task can_id_format();
      lvt_config configuration;
      lvt_can_id_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      configuration = quiet_config(PROTO_CAN);
      configuration.finish();
      only_comparators(configuration, 4'b0011, 0);
      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, configuration.slots[0], glitch_n);
      gen.standard_id = 11'($urandom);
      gen.extended_id = 29'($urandom);
      gen.cross_percent = 40;
      configuration.cmp[0][0] = equal(CAN_ID, 32'(gen.standard_id), 32'h7FF, 0);
      configuration.cmp[0][1] = equal(CAN_ID, 32'(gen.extended_id), 32'h1FFF_FFFF, 1);
      base.arm_config(configuration);
      start_predicted = env.scoreboard.predicted;
      start_captured  = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 80)));
      env.run_traffic();
      expect_records("CAN identifier formats", start_predicted, start_captured, gen.expected);
    endtask

    // LIN BREAKS OF THE MINIMUM LENGTH FROM A FAST BUS
    // Slot 0 at T = 16 takes breaks of exactly 13 bus bits from a bus 1%, 2%
    // and 3% fast, three frames at each rate. The breaks are 205, 203 and
    // 201 samples long, above 11 T (176), so every frame gives one LIN_BREAK
    // record and the model decodes every field of it.
    task lin_fast_break();
      lvt_config configuration;
      lvt_slot_setup setup;
      lvt_lin_short_break_gen gen;
      int unsigned glitch_n[NumLines];
      lvt_model listener;
      lvt_model_field_t entries[$];
      bit [11:0] err_addr;
      longint unsigned words;
      longint unsigned start_predicted;
      longint unsigned start_captured;
      int unsigned decoded;

      configuration = quiet_config(PROTO_LIN);
      setup = configuration.slots[0];
      setup.period_int = 16;
      setup.period_frac = 0;
      setup.sample_int = 8;
      setup.sample_frac = 0;
      setup.sjw = 2;
      setup.jitter = 0;
      setup.data_invert = 0;
      setup.lin_enhanced = 0;
      configuration.finish();
      setup.channel[LineData] = 0;
      foreach (configuration.glitch[ch]) configuration.glitch[ch] = 0;
      only_comparators(configuration, 4'b0001, 0);
      configuration.cmp[0][0] = equal(LIN_BREAK, 32'h1, 32'h1);
      configuration.holdoff_length_lo = 16;
      configuration.bubble_percent = 0;
      base.arm_config(configuration);

      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, setup, glitch_n);
      gen.bus_periods = '{15.84, 15.68, 15.52};
      gen.group_frames = 3;
      start_predicted = env.scoreboard.predicted;
      start_captured = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 9)));

      // A second model takes the accepted words and keeps its field log,
      // because the coverage collector empties the log of the scoreboard's
      // model at every word.
      listener = new(build);
      if (!listener.commit(env.image.regs, err_addr))
        error($sformatf("the second model refused the commit at 0x%03h", err_addr));
      listener.log_fields(1);
      words = env.scoreboard.words;
      while (!env.traffic_done() || env.stim.now <= gen.horizon + 4 * build.spc) begin
        env.tick();
        if (env.scoreboard.words == words) continue;
        words = env.scoreboard.words;
        listener.push_word(lvt_word_t'(env.driver.word));
      end
      expect_records("LIN breaks of 13 bus bits from a fast bus", start_predicted, start_captured,
                     gen.log.size());

      listener.take_field_log(0, entries);
      decoded = lin_frames_decoded(gen, entries);
      $display("LIN breaks of 13 bus bits from a fast bus: %0d of %0d frames decoded by the model, %0d fields logged",
               decoded, gen.log.size(), entries.size());
      if (decoded != gen.log.size() || entries.size() != 6 * gen.log.size()) begin
        error($sformatf("%0d of %0d LIN frames decoded by the model, %0d fields logged", decoded,
                        gen.log.size(), entries.size()));
      end
    endtask

    // Frames of the log whose break, sync, identifier, data and checksum
    // appear in the field log in that order, with nothing between them
    function int unsigned lin_frames_decoded(lvt_lin_gen gen,
                                             const ref lvt_model_field_t entries[$]);
      field_id_e fields[6] = '{LIN_BREAK, LIN_SYNC, LIN_PID, LIN_DATA, LIN_DATA, LIN_CHECKSUM};
      int unsigned occurrences[6] = '{0, 0, 0, 0, 1, 0};
      bit [31:0] values[6];
      int unsigned decoded;
      int unsigned at;
      bit whole;
      decoded = 0;
      at = 0;
      foreach (gen.log[i]) begin
        values = '{
            32'h1,
            32'(gen.log[i].sync),
            32'(gen.log[i].pid),
            32'(gen.log[i].data[0]),
            32'(gen.log[i].data[1]),
            32'(gen.log[i].checksum)
        };
        whole = 1;
        for (int unsigned k = 0; k < 6; k++) begin
          if (at + k >= entries.size() || entries[at+k].field != fields[k] ||
              entries[at+k].value != values[k] || entries[at+k].occurrence != occurrences[k])
            whole = 0;
        end
        if (whole) begin
          decoded++;
          at += 6;
          continue;
        end

        // resume at the next break
        do at++; while (at < entries.size() && entries[at].field != LIN_BREAK);
      end
      return decoded;
    endfunction

    // I2C DIRECTED TESTS

    task i2c_restart_address();
      lvt_config configuration;
      lvt_i2c_cut_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      configuration = quiet_config(PROTO_I2C);
      configuration.finish();
      only_comparators(configuration, 4'b0001, 0);
      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, configuration.slots[0], glitch_n);
      do gen.target = 7'($urandom); while (gen.target[6:2] == I2cTenPrefix);
      gen.cut_percent = 50;
      configuration.cmp[0][0] = equal(I2C_ADDR, 32'(gen.target), 32'h7F, 0);
      base.arm_config(configuration);
      start_predicted = env.scoreboard.predicted;
      start_captured  = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 80)));
      env.run_traffic();
      $display("%0d transfers, %0d cut inside the address", gen.frames_sent, gen.cuts);
      expect_records("repeated START inside an address match", start_predicted, start_captured,
                     gen.expected);
    endtask

    task i2c_address_format();
      lvt_config configuration;
      lvt_i2c_target_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      configuration = quiet_config(PROTO_I2C);
      configuration.finish();
      only_comparators(configuration, 4'b0011, 0);
      glitch_lines(configuration, glitch_n);
      gen = new(env.stim, configuration.slots[0], glitch_n);
      do gen.short_target = 7'($urandom); while (gen.short_target[6:2] == I2cTenPrefix);
      gen.long_target = 10'($urandom);
      gen.target_percent = 60;
      configuration.cmp[0][0] = equal(I2C_ADDR, 32'(gen.short_target), 32'h7F, 0);
      configuration.cmp[0][1] = equal(I2C_ADDR, 32'(gen.long_target), 32'h3FF, 1);
      base.arm_config(configuration);
      start_predicted = env.scoreboard.predicted;
      start_captured  = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 80)));
      env.run_traffic();
      expect_records("I2C address formats", start_predicted, start_captured, gen.expected);
    endtask

    // MULTI-BYTE AND PATTERNS
    // Data byte 0 == X AND data byte 1 == Y on one slot. Half the frames
    // carry each byte of the pattern, so a quarter carry both.
    task and_pattern(proto_e proto);
      lvt_config configuration;
      lvt_bus_gen gen;
      int unsigned glitch_n[NumLines];
      longint unsigned start_predicted;
      longint unsigned start_captured;
      longint unsigned expected;
      field_id_e field;
      bit [31:0] mask;
      bit [7:0] first;
      bit [7:0] second;
      configuration = quiet_config(proto);
      configuration.slots[0].pattern_percent = 50;
      configuration.slots[0].pattern[0] = 8'($urandom);
      configuration.slots[0].pattern[1] = 8'($urandom);
      if (proto == PROTO_SPI) configuration.slots[0].word_bits = pick(8, 16);
      configuration.finish();
      only_comparators(configuration, 4'b0011, 1);
      case (proto)
        PROTO_CAN: field = CAN_DATA;
        PROTO_LIN: field = LIN_DATA;
        PROTO_SPI: field = SPI_WORD;
        default:   field = I2C_DATA;
      endcase
      mask = (proto == PROTO_SPI) ? configuration.slots[0].width_mask() : 32'hFF;
      configuration.cmp[0][0] =
          equal(field, 32'(configuration.slots[0].pattern[0]) & mask, mask, 0, 0);
      configuration.cmp[0][1] =
          equal(field, 32'(configuration.slots[0].pattern[1]) & mask, mask, 0, 1);
      base.arm_config(configuration);
      glitch_lines(configuration, glitch_n);
      if (proto == PROTO_SPI) begin
        lvt_spi_pair_gen spi;
        spi = new(env.stim, configuration.slots[0], glitch_n);
        gen = spi;
      end else begin
        gen = new_bus_gen(env.stim, configuration.slots[0], glitch_n);
        void'(keep(gen));
      end
      start_predicted = env.scoreboard.predicted;
      start_captured  = env.acq.captured;
      void'(attach(configuration, gen, base.plusarg("FRAMES", 80)));
      env.run_traffic();
      expected =
          pattern_count(gen, configuration.slots[0].pattern[0], configuration.slots[0].pattern[1]);
      expect_records($sformatf("%s data 0 AND data 1", proto.name()), start_predicted,
                     start_captured, expected);
    endtask

    function longint unsigned pattern_count(lvt_bus_gen gen, bit [7:0] first, bit [7:0] second);
      lvt_can_gen can;
      lvt_lin_gen lin;
      lvt_i2c_gen i2c;
      lvt_spi_pair_gen spi;
      bit [7:0] byte0;
      bit [7:0] byte1;
      longint unsigned count;
      count = 0;
      if ($cast(spi, gen)) return spi.expected;
      if ($cast(can, gen)) begin
        foreach (can.log[i]) begin
          if (!can.log[i].faulty() && can.log[i].data.size() >= 2 &&
              can.log[i].data[0] == first && can.log[i].data[1] == second)
            count++;
        end
      end
      if ($cast(lin, gen)) begin
        foreach (lin.log[i]) begin
          if (!lin.log[i].faulty() && lin.log[i].data[0] == first && lin.log[i].data[1] == second)
            count++;
        end
      end
      if ($cast(i2c, gen)) begin
        foreach (i2c.log[i]) begin
          if (i2c.log[i].data_pair(byte0, byte1) && byte0 == first && byte1 == second) count++;
        end
      end
      return count;
    endfunction

    // DISPATCH
    task run(string name, output bit found);
      found = 1;
      case (name)
        "can_random": random_run(PROTO_CAN);
        "lin_random": random_run(PROTO_LIN);
        "i2c_random": random_run(PROTO_I2C);
        "can_stuff_id": can_stuff_id();
        "can_stuff_error": can_stuff_error();
        "can_boundary_two": can_boundary(0);
        "can_boundary_three": can_boundary(1);
        "can_back_to_back": can_back_to_back();
        "can_sjw_gap": can_sjw_gap();
        "can_overload": can_overload();
        "uart_glitch_start": uart_glitch_start();
        "can_id_format": can_id_format();
        "lin_fast_break": lin_fast_break();
        "i2c_restart_address": i2c_restart_address();
        "i2c_address_format": i2c_address_format();
        "can_and": and_pattern(PROTO_CAN);
        "lin_and": and_pattern(PROTO_LIN);
        "spi_and": and_pattern(PROTO_SPI);
        "i2c_and": and_pattern(PROTO_I2C);
        default: found = 0;
      endcase
    endtask
  endclass
