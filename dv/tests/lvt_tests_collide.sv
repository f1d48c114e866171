  // GENERATORS FOR COLLISION TESTS
  // UART 8N1 characters of one value with three idle bits after each. The
  // bits are laid out here and not drawn, because a subclass of
  // lvt_uart_frame with a constraint changes how Verilator draws every UART
  // frame of a run, including those of the other tests.
  class lvt_uart_char_gen extends lvt_uart_gen;
    bit [7:0] character;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      bit bits[$];
      real period;
      period = setup.bus_period();
      bits.push_back(1'b0);
      for (int i = 0; i < 8; i++) bits.push_back(character[i]);
      bits.push_back(1'b1);
      line_put(LineData, horizon, 1'b0);
      for (int i = 1; i < bits.size(); i++) begin
        if (bits[i] != bits[i-1])
          line_put(LineData, horizon + longint'($floor(real'(i) * period)), bits[i]);
      end
      horizon = horizon + longint'($floor(real'(bits.size() + 3) * period));
      flush_line(LineData, horizon);
      frames_sent++;
      note_frame(PROTO_UART);
    endfunction
  endclass

  // The clock line toggles every `half` samples
  class lvt_square_gen extends lvt_bus_gen;
    int unsigned half = 1;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      int unsigned ch;
      ch = setup.channel[LineClock];
      if (!stim.put(ch, horizon, !stim.last_level(ch))) put_failures++;
      horizon = horizon + half;
    endfunction
  endclass

  // PROBES OF COLLISIONS THAT THE SPECIFICATION SETTLES
  class lvt_collide_tests;
    lvt_tests base;
    lvt_env env;
    lvt_build_t build;
    lvt_proto_tests proto_tests;

    // records already inspected by note_capture
    longint unsigned inspected;

    // records whose deciding word was followed by 20 or more bubbles
    longint unsigned straddled;

    // late_bubble_proto counts by protocol and bubble length
    longint unsigned late[8][4];

    function new(lvt_tests base);
      this.base = base;
      env = base.env;
      build = base.build;
      proto_tests = new(base);
    endfunction

    // SHARED HELPERS
    // Slot 0 alone, without errors or glitches, at a short period
    function lvt_config quiet(proto_e focus, int unsigned holdoff);
      lvt_config configuration;
      configuration = proto_tests.quiet_config(focus);
      configuration.finish();
      watch_fields(configuration, holdoff);
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    // Comparators of slot 0 on up to four fields of every frame, each with
    // an empty mask so that every instance matches at its first bit.
    // Condition 0 is their OR and triggers from state 0.
    function void watch_fields(lvt_config configuration, int unsigned holdoff);
      field_id_e fields[NumComparators];
      int unsigned count;
      base.frequent_trigger(configuration, holdoff);
      count = NumComparators;
      case (configuration.slots[0].proto)
        PROTO_CAN: fields = '{CAN_SOF, CAN_DLC, CAN_CRC, CAN_ACK};
        PROTO_LIN: fields = '{LIN_SYNC, LIN_PID, LIN_DATA, LIN_CHECKSUM};
        PROTO_I2C: fields = '{I2C_RW, I2C_ACK, I2C_DATA, I2C_STOP};
        PROTO_SPI: begin
          fields = '{SPI_WORD, FIELD_NONE, FIELD_NONE, FIELD_NONE};
          count  = 1;
        end
        default: begin
          fields = '{UART_DATA, FIELD_NONE, FIELD_NONE, FIELD_NONE};
          count  = 1;
        end
      endcase
      for (int unsigned c = 0; c < NumComparators; c++) begin
        configuration.cmp[0][c] = '0;
        if (c >= count) continue;
        configuration.cmp[0][c].enable = 1;
        configuration.cmp[0][c].kind = CMP_MASK_EQ;
        configuration.cmp[0][c].field = fields[c];
        configuration.cmp[0][c].occ_any = 1;
      end
      configuration.cond[0].cmp_mask[0] = 4'hF;
      configuration.cond[0].qual_mask = '0;
    endfunction

    function proto_e rotate(int unsigned index);
      proto_e order[5] = '{PROTO_UART, PROTO_SPI, PROTO_CAN, PROTO_LIN, PROTO_I2C};
      return order[index%5];
    endfunction

    // A record of the model falls due between `from` and `to` clocks from now
    function bit record_due(int unsigned from, int unsigned to);
      if (env.scoreboard.pending.size() == 0) return 0;
      return env.scoreboard.pending[0].due >= env.clock + from &&
          env.scoreboard.pending[0].due <= env.clock + to;
    endfunction

    // Clocks of bubbles straight after accepted word w, or -1 when the
    // accept ring no longer holds it
    function int bubbles_after(longint unsigned w);
      if (env.scoreboard.words < w + 2 || env.scoreboard.words - w >= AcceptRing / 2) return -1;
      return int'(env.scoreboard.accept_clock[(w+1)%AcceptRing] -
                  env.scoreboard.accept_clock[w%AcceptRing]) - 1;
    endfunction

    // Every record that the design drives is inspected once
    function void note_capture(proto_e focus);
      record_t record;
      longint unsigned w;
      int bubbles;
      int unsigned index;
      while (inspected < env.acq.captured) begin
        index = env.acq.entries.size() - int'(env.acq.captured - inspected);
        inspected++;
        if (index >= env.acq.entries.size()) continue;
        record = env.acq.entries[index].record;
        w = record.timestamp / build.spc;
        bubbles = bubbles_after(w);
        if (record.timestamp % build.spc >= build.spc - 4 && bubbles >= 1 && bubbles <= 3)
          late[int'(focus)][bubbles]++;
        if (bubbles >= 20) straddled++;
      end
    endfunction

    task step(proto_e focus);
      env.tick();
      note_capture(focus);
    endtask

    task steps(proto_e focus, int unsigned count);
      repeat (count) step(focus);
    endtask

    // Records the model predicts and the design drives since the counts
    // given. A record that a flush drops is predicted but never driven.
    task expect_some(string what, longint unsigned predicted, longint unsigned captured,
                     longint unsigned dropped);
      env.drain();
      predicted = env.scoreboard.predicted - predicted - (env.scoreboard.dropped - dropped);
      captured  = env.acq.captured - captured;
      $display("%s: %0d records predicted by the model, %0d driven", what, predicted, captured);
      if (predicted == 0) env.error($sformatf("%s: the model predicts no record", what));
      if (captured != predicted) begin
        env.error($sformatf(
                  "%s: the design drove %0d records, the model predicts %0d",
                  what,
                  captured,
                  predicted
                  ));
      end
    endtask

    // BUBBLES AFTER LATE DECISIONS IN CAN, LIN AND I2C
    // One word in three is followed by a bubble burst of one to three
    // clocks. The scoreboard places every record 11 clocks after the next
    // accepted word, and the test counts the records decided at the last
    // four positions of a word with each burst length.
    task late_bubble_proto();
      lvt_config configuration;
      proto_e focus;
      proto_e order[3] = '{PROTO_CAN, PROTO_LIN, PROTO_I2C};
      inspected = env.acq.captured;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 6); index++) begin
        focus = order[index%3];
        configuration = quiet(focus, build.spc);
        base.arm_config(configuration);
        env.driver.bubble_percent = 33;
        env.driver.bubble_burst = 3;
        env.start_traffic(configuration, base.plusarg("FRAMES", 40), 0);
        while (!env.traffic_done()) step(focus);
        steps(focus, 40 * build.spc);
        env.driver.bubble_percent = 0;
        steps(focus, RecordDelay + 8);
        env.drain();
      end
      foreach (order[i]) begin
        $display("%s records at positions %0d to %0d with 1/2/3 bubbles after: %0d/%0d/%0d",
                 order[i].name(), build.spc - 4, build.spc - 1, late[int'(order[i])][1],
                 late[int'(order[i])][2], late[int'(order[i])][3]);
        for (int unsigned b = 1; b <= 3; b++) begin
          if (late[int'(order[i])][b] == 0) begin
            env.error($sformatf(
                      "%s: no record at a late position with %0d bubbles after it",
                      order[i].name(),
                      b
                      ));
          end
        end
      end
    endtask

    // COMMITS, DISARM AND ARM IN CAN, LIN AND I2C FRAMES
    // Commits of a changed tree land while armed, mostly inside a frame, and
    // DISARM and ARM complete two clocks apart. The slot restarts at every
    // commit, so the cut frame gives nothing and later frames trigger again.
    task commit_armed_proto();
      lvt_config configuration;
      proto_e focus;
      proto_e order[3] = '{PROTO_CAN, PROTO_LIN, PROTO_I2C};
      int unsigned kinds[3];
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned dropped;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 6); index++) begin
        focus = order[index%3];
        configuration = quiet(focus, build.spc);
        base.arm_config(configuration);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, base.plusarg("FRAMES", 30), 0);
        while (!env.traffic_done()) begin
          env.run_clocks(pick(20, 1200));
          if (env.traffic_done()) break;
          case (pick(0, 2))
            0: begin
              configuration.cmp[0][0].enable = chance(50);
              configuration.holdoff_length_lo = chance(50) ? build.spc : pick(build.spc, 400);
              env.write_config(configuration, 1);
              env.arm();
              kinds[0]++;
            end
            1: begin
              void'(env.post(1, AddrCtrl, CtrlDisarm, 4'hF));
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(0, AddrStatus, 0, 0));
              env.wait_apb();
              kinds[1]++;
            end
            default: begin
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(1, AddrCtrl, CtrlDisarm, 4'hF));
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(0, AddrStatus, 0, 0));
              env.wait_apb();
              kinds[2]++;
            end
          endcase
        end
        env.run_traffic();

        // Nothing stuck: fresh frames after the last commit must trigger
        env.drain();
        predicted = env.scoreboard.predicted;
        captured  = env.acq.captured;
        dropped   = env.scoreboard.dropped;
        env.start_traffic(configuration, 8, 0);
        env.run_traffic();
        expect_some($sformatf("%s after the last commit", focus.name()), predicted, captured,
                    dropped);
      end
      $display("commits while armed: %0d tree commits, %0d DISARM then ARM, %0d ARM, DISARM, ARM",
               kinds[0], kinds[1], kinds[2]);
    endtask

    // MATCH ON THE RE-ARM SAMPLE OF THE SHORTEST HOLDOFF
    // Directed SPI words decide bit 1 at sample p and bit 2 at sample r,
    // and each bit has its own comparator in condition 0. With a time
    // holdoff of SPC samples, r lies one sample before, on or after the
    // re-arm sample p + SPC. With an event holdoff of one pulse qualifier
    // event at q, r lies around the re-arm sample max(q + 1, p + SPC).
    function lvt_config match_config(bit by_events);
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = base.new_config(PROTO_SPI, 0);
      configuration.finish();
      configuration.seq_extras = 1;
      for (int unsigned ch = 0; ch < MaxChannels; ch++) configuration.glitch[ch] = 0;
      for (int unsigned s = 1; s < MaxSlots; s++) configuration.slots[s].proto = PROTO_OFF;
      setup = configuration.slots[0];
      setup.channel[LineClock] = 0;
      setup.channel[LineData] = 1;
      setup.channel[LineSelect] = 2;
      setup.clock_invert = 0;
      setup.data_invert = 0;
      setup.select_invert = 0;
      setup.period_int = 8;
      setup.period_frac = 0;
      setup.sample_int = 4;
      setup.sample_frac = 0;
      setup.sjw = 1;
      setup.data_bits = 8;
      setup.parity = PARITY_NONE;
      setup.stop2 = 0;
      setup.word_bits = 8;
      setup.msb_first = 1;
      setup.cpol = 0;
      setup.cpha = 0;
      setup.cs_high = 0;

      for (int unsigned s = 0; s < MaxSlots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) configuration.cmp[s][c] = '0;
      end
      for (int unsigned c = 0; c < 2; c++) begin
        configuration.cmp[0][c].enable = 1;
        configuration.cmp[0][c].kind = CMP_MASK_EQ;
        configuration.cmp[0][c].field = SPI_WORD;
        configuration.cmp[0][c].occ_any = 1;
        configuration.cmp[0][c].a = 32'hFF;
        configuration.cmp[0][c].b = 32'h1 << (6 - c);
      end
      for (int unsigned k = 0; k < MaxConditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      configuration.cond[0].slot_mask[0] = 1'b1;
      configuration.cond[0].cmp_mask[0] = 4'b0011;
      configuration.cond[1].enable = 1;
      configuration.cond[1].qual_mask = 2'b01;
      for (int unsigned q = 0; q < NumQualifiers; q++) configuration.qual[q] = '0;
      configuration.qual[0].kind = QUAL_PULSE;
      configuration.qual[0].pulse_channel = ChanW'(3);
      configuration.qual[0].pulse_mode = PULSE_INSIDE;
      configuration.qual[0].pulse_min = '0;
      configuration.qual[0].pulse_max = '1;

      configuration.trigger_branch(BR_COND, 0);
      for (int unsigned t = 0; t < MaxTimers; t++) begin
        configuration.timer_state[t]  = 0;
        configuration.timer_length[t] = build.spc;
      end
      configuration.num_states_used = 1;
      configuration.single_shot = 0;
      configuration.holdoff_by_events = by_events;
      configuration.holdoff_cond = 1;
      configuration.holdoff_events = 1;
      configuration.holdoff_length_lo = build.spc;
      configuration.holdoff_length_hi = 0;
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    // Model timestamp of a stimulus sample, while every word is accepted
    function longint unsigned model_time(longint unsigned at);
      longint unsigned loaded;
      loaded = env.stim.now - (env.driver.holding ? build.spc : 0);
      return at - (loaded - env.scoreboard.words * build.spc);
    endfunction

    task holdoff_min_match();
      lvt_config configuration;
      longint unsigned decision[8];
      longint unsigned p;
      longint unsigned q;
      longint unsigned r;
      longint unsigned rearm;
      longint unsigned frame_end;
      longint unsigned captured;
      longint unsigned expected_ts[2];
      int unsigned expected;
      int unsigned seen;
      int delta;
      bit [7:0] data;
      bit ok;
      int unsigned reached[2][3];
      string mode_name[2] = '{"time holdoff of SPC", "event holdoff of 1"};

      for (int unsigned mode = 0; mode < 2; mode++) begin
        configuration = match_config(mode == 1);
        env.drain();
        void'(env.stim.put(0, env.stim.now, 1'b0));
        void'(env.stim.put(1, env.stim.now, 1'b1));
        void'(env.stim.put(2, env.stim.now, 1'b1));
        void'(env.stim.put(3, env.stim.now, 1'b0));
        env.run_words(4);
        env.write_config(configuration, 0);
        env.arm();
        env.driver.bubble_percent = 0;
        env.apb.idle_percent = 0;
        for (int unsigned trial = 0; trial < base.plusarg("TRIALS", 30); trial++) begin
          delta = int'(trial % 3) - 1;
          data = 8'($urandom) | 8'h60;
          p = (env.stim.now / build.spc + 6) * build.spc + pick(0, build.spc - 1);
          q = 0;
          if (mode == 0) begin
            rearm = p + build.spc;
          end else begin
            q = p + pick(1, build.spc + 2);
            rearm = (q + 1 > p + build.spc) ? q + 1 : p + build.spc;
          end
          r = longint'(rearm) + delta;
          expected = (delta >= 0) ? 2 : 1;

          // Word of eight bits, MSB first, decided at rising clock edges
          decision[0] = p - 8;
          decision[1] = p;
          for (int unsigned i = 2; i < 8; i++) decision[i] = r + 8 * (i - 2);
          ok = env.stim.put(2, p - 12, 1'b0);
          foreach (decision[i]) begin
            ok &= env.stim.put(1, decision[i] - 2, data[7-i]);
            ok &= env.stim.put(0, decision[i], 1'b1);
            ok &= env.stim.put(0, decision[i] + 3, 1'b0);
          end
          frame_end = decision[7] + 4;
          ok &= env.stim.put(2, frame_end, 1'b1);
          if (mode == 1) begin
            ok &= env.stim.put(3, q - 1, 1'b1);
            ok &= env.stim.put(3, q, 1'b0);
          end

          // A second trigger waits for one more qualifier event to re-arm
          if (mode == 1 && delta >= 0) begin
            ok &= env.stim.put(3, frame_end + 2 * build.spc, 1'b1);
            ok &= env.stim.put(3, frame_end + 2 * build.spc + 1, 1'b0);
          end
          if (!ok) env.error($sformatf("trial %0d: stimulus changes out of order", trial));
          expected_ts[0] = model_time(p);
          expected_ts[1] = model_time(r);

          captured = env.acq.captured;
          while (env.stim.now < frame_end + 24 * build.spc) env.tick();
          seen = int'(env.acq.captured - captured);
          if (seen != expected) begin
            env.error($sformatf(
                      "%s, trial %0d: %0d records for matches at p %0d and r %0d (re-arm %0d), the rules give %0d",
                      mode_name[mode],
                      trial,
                      seen,
                      p,
                      r,
                      rearm,
                      expected
                      ));
            continue;
          end
          for (int unsigned i = 0; i < expected; i++) begin
            if (env.acq.entries[env.acq.entries.size()-expected+i].record.timestamp !=
                expected_ts[i]) begin
              env.error($sformatf(
                        "%s, trial %0d: record %0d has ts %0d, the rules give %0d",
                        mode_name[mode],
                        trial,
                        i,
                        env.acq.entries[env.acq.entries.size()-expected+i].record.timestamp,
                        expected_ts[i]
                        ));
            end
          end
          reached[mode][delta+1]++;
        end
      end
      foreach (mode_name[mode]) begin
        $display("%s: matches one sample before, on and after the re-arm sample: %0d/%0d/%0d",
                 mode_name[mode], reached[mode][0], reached[mode][1], reached[mode][2]);
      end
    endtask

    // DISARM AROUND A RECORD
    // DISARM, or ARM and DISARM in one write, completes in clock w one clock
    // before a record is due, in its clock or one clock after it. A record
    // due up to w leaves, and no trigger_o follows w until the next ARM.
    task disarm_record();
      lvt_config configuration;
      lvt_apb_req request;
      longint unsigned limit;
      longint unsigned due;
      longint unsigned captured;
      int unsigned offset;
      int relative;
      bit both;
      bit driven;
      bit [31:0] data;
      int unsigned placed[3];
      int unsigned combined;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 5); index++) begin
        configuration = quiet(rotate(index), build.spc);
        base.arm_config(configuration);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, base.plusarg("FRAMES", 40), 0);
        while (!env.traffic_done()) begin
          env.run_clocks(pick(4, 200));

          // The write completes two clocks after it is posted
          offset = pick(1, 3);
          limit  = env.clock + 5000;
          while (env.clock < limit && !env.traffic_done() && !record_due(offset, offset))
            env.tick();
          if (!record_due(offset, offset)) continue;
          due  = env.scoreboard.pending[0].due;
          both = chance(30);
          request = env.post(1, AddrCtrl, both ? (CtrlArm | CtrlDisarm) : CtrlDisarm, 4'hF);
          while (!request.done) env.tick();
          relative = int'(longint'(due) - longint'(request.clock));
          driven = 0;
          foreach (env.acq.entries[i]) if (env.acq.entries[i].clock == due) driven = 1;
          if (relative >= -1 && relative <= 1) placed[relative+1]++;
          if (both) combined++;
          if (driven != (relative <= 0)) begin
            env.error($sformatf(
                      "record due %0d clocks after the DISARM write of clock %0d: %s",
                      relative,
                      request.clock,
                      driven ? "driven" : "not driven"
                      ));
          end

          captured = env.acq.captured;
          env.run_clocks(pick(RecordDelay + 2, 60));
          env.read(AddrStatus, data);
          if (env.acq.captured != captured) begin
            env.error($sformatf(
                      "%0d records driven after the DISARM write of clock %0d",
                      env.acq.captured - captured,
                      request.clock
                      ));
          end
          env.arm();
        end
        env.run_traffic();
      end
      $display(
          "DISARM one clock before, in and one clock after the clock of a record: %0d, %0d, %0d (%0d with ARM in the same write)",
          placed[0], placed[1], placed[2], combined);
      if (placed[0] == 0 || placed[1] == 0 || placed[2] == 0)
        env.error("the DISARM placements were not all reached");
    endtask

    // LONG STALLS OF THE SAMPLE PORT IN MID-FRAME
    // sample_valid_i stays low for 100 to 1,500 clocks, and sometimes for
    // 20,000, while frames are on the lines. Some stretches of 10 to 40
    // words have a stall of 20 to 200 clocks after every word. Records in flight must leave
    // during the stall, the word before the stall must still decide after
    // it, and sample time, timers and holdoff hold through it. Some stalls
    // carry STATUS reads, a commit, or a DISARM and an ARM.
    function void timer_sequence(lvt_config configuration, longint unsigned length);
      configuration.seq_extras = 1;
      configuration.branch[0][0].action = ACT_ADVANCE;
      configuration.branch[0][0].target = 1;
      configuration.branch[1][0] = configuration.idle_branch();
      configuration.branch[1][0].enable = 1;
      configuration.branch[1][0].kind = BR_TIMEOUT;
      configuration.branch[1][0].index = 0;
      configuration.branch[1][0].window = WIN_NONE;
      configuration.branch[1][0].action = ACT_TRIGGER;
      for (int unsigned t = 0; t < MaxTimers; t++) begin
        configuration.timer_state[t]  = (t == 0) ? 1 : 0;
        configuration.timer_length[t] = (t == 0) ? length : build.spc;
      end
      for (int unsigned k = 0; k < MaxCounters; k++) begin
        configuration.counter_state[k] = 0;
        configuration.counter_cond[k]  = 0;
        configuration.counter_limit[k] = 1;
      end
      configuration.holdoff_by_events = 0;
      configuration.holdoff_cond = 0;
      configuration.holdoff_events = 1;
      configuration.num_states_used = 2;
    endfunction

    task long_stall();
      lvt_config configuration;
      proto_e focus;
      longint unsigned length;
      longint unsigned start;
      longint unsigned next_read;
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned dropped;
      int unsigned action;
      longint unsigned stall_words;
      int unsigned stalls;
      int unsigned stutters;
      int unsigned in_flight;
      int unsigned actions[4];
      bit acted;
      inspected = env.acq.captured;
      straddled = 0;
      stalls = 0;
      stutters = 0;
      in_flight = 0;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 5); index++) begin
        focus = rotate(index);
        configuration = quiet(focus, chance(50) ? build.spc : pick(build.spc, 600));
        if (index % 2 == 1) timer_sequence(configuration, pick(build.spc, 600));
        base.arm_config(configuration);
        env.apb.idle_percent = 0;
        predicted = env.scoreboard.predicted;
        captured = env.acq.captured;
        dropped = env.scoreboard.dropped;
        env.start_traffic(configuration, base.plusarg("FRAMES", 40), 0);
        while (!env.traffic_done()) begin
          steps(focus, pick(10, 400));
          if (env.traffic_done()) break;

          // Half the stalls start with a record in flight
          if (chance(50)) begin
            start = env.clock + 3000;
            while (env.clock < start && !record_due(3, RecordDelay)) step(focus);
          end
          length = chance(10) ? 20000 : pick(100, 1500);
          action = pick(0, 3);
          if (record_due(1, RecordDelay)) in_flight++;
          while (env.driver.holding) step(focus);
          env.driver.bubbles_pending = int'(length);
          stall_words = env.scoreboard.words;
          start = env.clock;
          next_read = start + pick(5, 50);
          acted = 0;
          while (env.clock < start + length) begin
            step(focus);
            if (!env.vif.sample_ready) env.error("sample_ready_o low during a stall");
            if (env.scoreboard.words != stall_words)
              env.error("a word was accepted with sample_valid_i low");
            if (action == 1 && env.clock >= next_read) begin
              void'(env.post(0, AddrStatus, 0, 0));
              next_read = env.clock + pick(5, 100);
            end
            if (action >= 2 && !acted && env.clock >= start + length / 2 &&
                env.clock + 16 < start + length) begin
              acted = 1;
              if (action == 3) void'(env.post(1, AddrCtrl, CtrlDisarm, 4'hF));
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(0, AddrStatus, 0, 0));
            end
          end
          while (!env.apb.idle()) step(focus);
          actions[action]++;
          stalls++;

          // Stutter: every word of a stretch is followed by a stall, so
          // words that decide a record are held in the pipeline
          if (chance(30)) begin
            repeat (pick(10, 40)) begin
              while (env.driver.holding || env.driver.bubbles_pending > 0) step(focus);
              env.driver.bubbles_pending = pick(20, 200);
              while (env.driver.bubbles_pending > 0) step(focus);
              step(focus);
              stutters++;
            end
          end
        end
        while (!env.traffic_done()) step(focus);
        steps(focus, 64 * build.spc);
        expect_some($sformatf("%s with stalls", focus.name()), predicted, captured, dropped);
        note_capture(focus);
      end
      $display(
          "stalls: %0d long, %0d short in stretches, %0d long with a record in flight, %0d records decided before a stall and driven after it",
          stalls, stutters, in_flight, straddled);
      $display("stall actions: %0d none, %0d STATUS reads, %0d ARM, %0d DISARM and ARM",
               actions[0], actions[1], actions[2], actions[3]);
      if (in_flight == 0) env.error("no stall started with a record in flight");
      if (straddled == 0) env.error("no record was decided before a stall and driven after it");
    endtask

    // RESET IN MID-FRAME, THEN A FRAME THAT MUST TRIGGER
    // Reset asserts in the middle of a frame of each protocol. A shadow
    // write is posted during reset, so its access phase completes in the
    // first clock with pready_o high, and it must read back. The engine is
    // then armed again and its frames must trigger.
    task reset_frame();
      lvt_config configuration;
      lvt_apb_req first;
      proto_e focus;
      bit [31:0] value;
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned dropped;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 5); index++) begin
        focus = rotate(index + 2);
        configuration = quiet(focus, build.spc);
        base.arm_config(configuration);
        env.start_traffic(configuration, 1 << 20, 0);
        env.run_clocks(pick(300, 3000));

        // Reset asserted between clock edges, released at a falling edge
        env.reset_request = 1;
        env.tick();
        env.run_clocks(pick(1, 6));
        env.driver.bubble_percent = 0;
        env.driver.bubbles_pending = 0;
        env.apb.idle_percent = 0;
        value = $urandom;
        first = env.post(1, cmp_addr(0, 3, CmpA), value, 4'hF);
        env.vif.rst_ni = 1'b1;
        env.wait_out_of_reset();
        if (!first.done) env.error("first write did not complete in the first clock out of reset");
        env.check_sample_ready();
        while (!first.done) env.tick();
        env.read_check(cmp_addr(0, 3, CmpA), value, "shadow written in the first clock after reset");

        env.drain();
        predicted = env.scoreboard.predicted;
        captured  = env.acq.captured;
        dropped   = env.scoreboard.dropped;
        env.run_config(configuration, base.plusarg("FRAMES", 12), 0);
        expect_some($sformatf("%s after a reset in mid-frame", focus.name()), predicted, captured,
                    dropped);
      end
    endtask

    // SELF-TEST STARTED IN A CAN, LIN OR I2C FRAME
    // START lands in the middle of a frame of slot 0 while the engine is
    // armed. Once the session is done the engine is armed again with frames
    // still on the lines, and the frames that follow must trigger.
    static function bit needs_bist(string name);
      return name == "bist_frame" || name == "idle_slot_levels";
    endfunction

    task bist_frame();
      lvt_bist_env bist_env;
      lvt_config configuration;
      proto_e focus;
      proto_e order[3] = '{PROTO_CAN, PROTO_LIN, PROTO_I2C};
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned dropped;
      if (!$cast(bist_env, env)) $fatal(1, "bist_frame needs the self-test environment");
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 6); index++) begin
        focus = order[index%3];
        configuration = quiet(focus, build.spc);
        base.arm_config(configuration);
        env.write(AddrIrqEnable, IrqSelfTest);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, 1 << 20, 0);
        env.run_clocks(pick(200, 2000));
        bist_env.set_session(index % 2 == 1, $urandom, pick(1, 2000));
        bist_env.start();
        if (!bist_env.session_open) begin
          env.error("START refused with a legal length and no session running");
          env.drain();
          continue;
        end
        bist_env.wait_session();
        bist_env.check_signatures();
        bist_env.after_session();

        predicted = env.scoreboard.predicted;
        captured  = env.acq.captured;
        dropped   = env.scoreboard.dropped;
        env.arm();
        env.run_clocks(base.plusarg("AFTER_CLOCKS", 8000));
        expect_some($sformatf(
                    "%s after a %s session", focus.name(), (index % 2 == 1) ? "TREE" : "SLOT"),
                    predicted, captured, dropped);
      end
      bist_env.bist_report();
    endtask

    // IDLE SLOT LEVELS AFTER A COMMIT
    // Slots 0 and 1 run UART 8N1 at T = 16 on channels 0 and 3, and
    // condition 0 is the AND of comparator 0 of each, which matches every
    // character. Slot 0 takes three characters and sets its level. A commit
    // turns slot 0 OFF, and slot 1 takes five characters. Every slot's
    // levels clear at the first word of the new epoch, so nothing triggers.
    // The same must hold after a TREE session that leaves comparator 0 of
    // slot 0 matched, since the slot stays IDLE through the next commit.
    function lvt_config idle_pair();
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = proto_tests.quiet_config(PROTO_UART);
      configuration.slots[1].proto = PROTO_UART;
      for (int unsigned s = 0; s < 2; s++) begin
        setup = configuration.slots[s];
        setup.traffic_roll = 1;
        setup.period_int = 16;
        setup.period_frac = 0;
        setup.sample_int = 8;
        setup.sample_frac = 0;
        setup.sjw = 2;
        setup.jitter = 0;
        setup.data_bits = 8;
        setup.parity = PARITY_NONE;
        setup.stop2 = 0;
        setup.data_invert = 0;
        setup.error_percent = 0;
        setup.glitch_percent = 0;
        setup.bus_period_fixed = 16.0;
      end
      configuration.finish();
      configuration.slots[0].channel[LineData] = 0;
      configuration.slots[1].channel[LineData] = 3;
      foreach (configuration.glitch[ch]) configuration.glitch[ch] = 0;

      base.frequent_trigger(configuration, 16);
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) configuration.cmp[s][c] = '0;
      end
      configuration.cmp[0][0] = proto_tests.equal(UART_DATA, 32'h0, 32'h0);
      configuration.cmp[1][0] = proto_tests.equal(UART_DATA, 32'h0, 32'h0);
      for (int unsigned k = 0; k < MaxConditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      configuration.cond[0].top_and = 1;
      configuration.cond[0].slot_mask = 2'b11;
      configuration.cond[0].cmp_mask[0] = 4'b0001;
      configuration.cond[0].cmp_mask[1] = 4'b0001;
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    task send_characters(lvt_config configuration, int unsigned s, bit [7:0] character,
                         int unsigned frames);
      int unsigned glitch_n[NumLines];
      lvt_uart_char_gen gen;
      for (int l = 0; l < NumLines; l++) begin
        glitch_n[l] = configuration.glitch[configuration.slots[s].channel[l]];
      end
      gen = new(env.stim, configuration.slots[s], glitch_n);
      gen.character = character;
      void'(proto_tests.attach(configuration, gen, frames));
      env.run_traffic();
      while (env.stim.now <= gen.horizon) env.tick();
      env.drain();
    endtask

    // No record from the model or the design since the counts given
    function void expect_none(string what, longint unsigned predicted, longint unsigned captured);
      predicted = env.scoreboard.predicted - predicted;
      captured  = env.acq.captured - captured;
      $display("%s: %0d records predicted by the model, %0d driven", what, predicted, captured);
      if (predicted != 0) env.error($sformatf("%s: the model predicts %0d records", what, predicted));
      if (captured != 0) env.error($sformatf("%s: the design drove %0d records", what, captured));
    endfunction

    task idle_slot_levels();
      lvt_bist_env bist_env;
      lvt_config configuration;
      lvt_model_bist probe;
      longint unsigned predicted;
      longint unsigned captured;
      bit [31:0] seed;
      int unsigned length;
      bit matched;
      if (!$cast(bist_env, env)) $fatal(1, "idle_slot_levels needs the self-test environment");
      configuration = idle_pair();
      base.arm_config(configuration);

      // Slot 0 matched, then OFF from a commit
      predicted = env.scoreboard.predicted;
      captured  = env.acq.captured;
      send_characters(configuration, 0, 8'h41, 3);
      expect_none("three characters on slot 0 alone", predicted, captured);
      configuration.slots[0].proto = PROTO_OFF;
      env.write_config(configuration, 0);
      env.arm();
      predicted = env.scoreboard.predicted;
      captured  = env.acq.captured;
      send_characters(configuration, 1, 8'h42, 5);
      expect_none("five characters on slot 1 after a commit turned slot 0 OFF", predicted, captured);

      // A TREE session that ends with comparator 0 of slot 0 matched
      configuration.slots[0].proto = PROTO_UART;
      env.write_config(configuration, 0);
      env.arm();
      probe = new(build);
      matched = 0;
      for (int unsigned tries = 0; tries < 200 && !matched; tries++) begin
        seed = $urandom;
        length = pick(100, 1500);
        probe.tree_session(seed, length);
        matched = probe.slots[0].level(0);
      end
      if (!matched) begin
        env.error("no TREE session of 200 drawn leaves comparator 0 of slot 0 matched");
        return;
      end
      $display("TREE session, seed 0x%08h, %0d words: comparator 0 of slot 0 ends matched", seed,
               length);
      bist_env.run_session(1, seed, length);
      configuration.slots[0].proto = PROTO_OFF;
      env.write_config(configuration, 0);
      env.arm();
      predicted = env.scoreboard.predicted;
      captured  = env.acq.captured;
      send_characters(configuration, 1, 8'h42, 5);
      expect_none("five characters on slot 1 after a TREE session and a commit with slot 0 OFF",
                  predicted, captured);
      bist_env.bist_report();
    endtask

    // PROTOCOL CHANGES BY COMMITS
    // Slot 0 takes its clock from channel 0, data from channel 1 and select
    // from channel 2. Data stays high, select stays low and the clock
    // toggles every 3 samples. Commits 20 to 60 clocks apart switch the slot
    // between CAN (T = 8, SP 1 to 6, SJW 3) and SPI (CPOL 0, CPHA 0, select
    // active low, 8-bit words), and comparator 0 follows with CAN_SOF or
    // SPI_WORD on a triggering branch. The words of the old epoch that reach
    // bit recovery after each commit still make decisions. Neither line
    // gives a start of frame or a CS assert after a restart, so the model
    // predicts no record, and the design must drive exactly its records.
    function lvt_config switch_config();
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = base.new_config(PROTO_SPI, 0);
      configuration.finish();
      for (int unsigned s = 1; s < MaxSlots; s++) configuration.slots[s].proto = PROTO_OFF;
      foreach (configuration.glitch[ch]) configuration.glitch[ch] = 0;
      setup = configuration.slots[0];
      setup.channel[LineClock] = 0;
      setup.channel[LineData] = 1;
      setup.channel[LineSelect] = 2;
      setup.clock_invert = 0;
      setup.data_invert = 0;
      setup.select_invert = 0;
      setup.period_int = 8;
      setup.period_frac = 0;
      setup.sample_int = 4;
      setup.sample_frac = 0;
      setup.sjw = 3;
      setup.word_bits = 8;
      setup.msb_first = 1;
      setup.cpol = 0;
      setup.cpha = 0;
      setup.cs_high = 0;

      base.frequent_trigger(configuration, build.spc);
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) configuration.cmp[s][c] = '0;
      end
      configuration.cmp[0][0] = proto_tests.equal(SPI_WORD, 32'h0, 32'h0);
      for (int unsigned k = 0; k < MaxConditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      configuration.cond[0].slot_mask = 1;
      configuration.cond[0].cmp_mask[0] = 4'b0001;
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    function void switch_to(lvt_config configuration, proto_e proto);
      configuration.slots[0].proto = proto;
      if (proto == PROTO_CAN) configuration.slots[0].sample_int = pick(1, 6);
      configuration.cmp[0][0].field = (proto == PROTO_CAN) ? CAN_SOF : SPI_WORD;
    endfunction

    // Channel 0 toggles every 3 samples for the rest of the run
    function void start_clock_line();
      lvt_square_gen clock_gen;
      lvt_slot_setup lines;
      int unsigned glitch_n[NumLines];
      lines = new();
      lines.proto = PROTO_OFF;
      lines.channel[LineClock] = 0;
      clock_gen = new(env.stim, lines, glitch_n);
      clock_gen.half = 3;
      clock_gen.frames_left = 1 << 30;
      env.gens.push_back(clock_gen);
    endfunction

    task protocol_switch();
      lvt_config configuration;
      lvt_apb_req request;
      bit [31:0] target[int unsigned];
      bit [31:0] data;
      longint unsigned last_arm;
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned dropped;
      proto_e proto;
      int unsigned to_can;
      int unsigned to_spi;
      configuration = switch_config();
      switch_to(configuration, PROTO_CAN);
      env.drain();
      void'(env.stim.put(1, env.stim.now, 1'b1));
      void'(env.stim.put(2, env.stim.now, 1'b0));
      env.run_words(4);
      env.write_config(configuration, 0);
      env.arm();
      env.apply_knobs(configuration);
      env.apb.idle_percent = 0;
      start_clock_line();

      predicted = env.scoreboard.predicted;
      captured = env.acq.captured;
      dropped = env.scoreboard.dropped;
      last_arm = env.clock;
      to_can = 0;
      to_spi = 0;
      for (int unsigned index = 0; index < base.plusarg("COMMITS", 40); index++) begin
        proto = (configuration.slots[0].proto == PROTO_CAN) ? PROTO_SPI : PROTO_CAN;
        switch_to(configuration, proto);
        target.delete();
        configuration.put_all(target);
        env.write_map(target, 0);
        last_arm += pick(20, 60);
        while (env.clock + 2 < last_arm) env.tick();
        request = env.post(1, AddrCtrl, CtrlArm, 4'hF);
        while (!request.done) env.tick();
        last_arm = request.clock;
        env.read(AddrStatus, data);
        if (proto == PROTO_CAN) to_can++;
        else to_spi++;
      end
      env.drain();
      predicted = env.scoreboard.predicted - predicted - (env.scoreboard.dropped - dropped);
      captured  = env.acq.captured - captured;
      $display("protocol switches: %0d commits to CAN, %0d to SPI, %0d records predicted by the model, %0d driven",
               to_can, to_spi, predicted, captured);
      if (captured != predicted) begin
        env.error($sformatf("protocol switches: the design drove %0d records, the model predicts %0d",
                            captured, predicted));
      end
    endtask

    // RETURN TO AN ASYNCHRONOUS PROTOCOL
    // Slot 0 on the lines of protocol_switch at T = 16, SP 8, SJW 2, with
    // comparator 0 on the field of the active protocol. Each round arms LIN
    // with the data line high, lets it fall 400 samples later and stay low,
    // commits SPI or I2C at sample 700 and toggles the data line every 7
    // samples from sample 800. A commit between samples 1,200 and 1,600
    // returns the slot to LIN, UART or CAN, so the old-epoch words that reach
    // bit recovery after it meet the line state that the LIN epoch left. The
    // data line then toggles for 600 more samples, idles high for 15 bits
    // and is held low for 12.5 bits, which gives a UART character, a CAN
    // start of frame or a LIN break to the new epoch.
    function field_id_e watched_field(proto_e proto);
      case (proto)
        PROTO_LIN: return LIN_BREAK;
        PROTO_CAN: return CAN_SOF;
        PROTO_SPI: return SPI_WORD;
        PROTO_I2C: return I2C_ADDR;
        default:   return UART_DATA;
      endcase
    endfunction

    function lvt_config return_config();
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = switch_config();
      setup = configuration.slots[0];
      setup.period_int = 16;
      setup.sample_int = 8;
      setup.sjw = 2;
      setup.data_bits = 8;
      setup.parity = PARITY_NONE;
      setup.stop2 = 0;
      setup.lin_enhanced = 0;
      setup.proto = PROTO_LIN;
      configuration.cmp[0][0].field = LIN_BREAK;
      return configuration;
    endfunction

    function void put_data(longint unsigned at, bit level);
      if (!env.stim.put(1, at, level))
        env.error($sformatf("data line change at sample %0d out of order", at));
    endfunction

    // The shadow writes go first, so that the ARM write lands near `at`
    task commit_at(lvt_config configuration, proto_e proto, longint unsigned at);
      bit [31:0] target[int unsigned];
      configuration.slots[0].proto = proto;
      configuration.cmp[0][0].field = watched_field(proto);
      configuration.put_all(target);
      env.write_map(target, 0);
      while (env.stim.now + 2 * build.spc < at) env.tick();
      env.arm();
    endtask

    task proto_return();
      lvt_config configuration;
      proto_e order[3] = '{PROTO_LIN, PROTO_UART, PROTO_CAN};
      proto_e middle;
      proto_e back;
      longint unsigned origin;
      longint unsigned return_at;
      longint unsigned quiet_at;
      longint unsigned finish_at;
      longint unsigned predicted;
      longint unsigned captured;
      longint unsigned new_predicted[3];
      longint unsigned new_captured[3];
      int unsigned returns[3];
      int unsigned period;
      bit level;

      // Lines, clock and full configuration
      configuration = return_config();
      period = configuration.slots[0].period_int;
      env.drain();
      put_data(env.stim.now, 1'b1);
      void'(env.stim.put(2, env.stim.now, 1'b0));
      env.apb.idle_percent = 0;
      start_clock_line();
      env.run_words(4);
      env.write_config(configuration, 0);
      env.apply_knobs(configuration);

      for (int unsigned index = 0; index < 6 * base.plusarg("RETURNS", 8); index++) begin
        back   = order[index%3];
        middle = ((index / 3) % 2 == 1) ? PROTO_I2C : PROTO_SPI;

        // LIN with a break that never ends
        commit_at(configuration, PROTO_LIN, env.stim.now);
        origin = env.stim.now;
        return_at = origin + pick(1200, 1600);
        quiet_at = return_at + 600;
        finish_at = quiet_at + 15 * period + 200 + 200;
        put_data(origin + 400, 1'b0);
        level = 1'b0;
        for (longint unsigned at = origin + 800; at < quiet_at; at += 7) begin
          level = !level;
          put_data(at, level);
        end
        put_data(quiet_at, 1'b1);
        put_data(quiet_at + 15 * period, 1'b0);
        put_data(quiet_at + 15 * period + 200, 1'b1);

        // SPI or I2C, then back to an asynchronous protocol
        commit_at(configuration, middle, origin + 700);
        commit_at(configuration, back, return_at);
        predicted = env.scoreboard.predicted;
        captured  = env.acq.captured;
        returns[index%3]++;
        while (env.stim.now < finish_at) env.tick();
        env.run_clocks(RecordDelay + 8);
        new_predicted[index%3] += env.scoreboard.predicted - predicted;
        new_captured[index%3]  += env.acq.captured - captured;
        if (env.verbose) begin
          $display("round %0d: LIN, %s, %s at sample %0d, %0d records predicted after the return",
                   index, middle.name(), back.name(), return_at - origin,
                   env.scoreboard.predicted - predicted);
        end
      end
      env.drain();

      foreach (order[i]) begin
        $display("returns to %s: %0d, %0d records of the new epoch predicted by the model, %0d driven",
                 order[i].name(), returns[i], new_predicted[i], new_captured[i]);
        if (new_predicted[i] == 0) begin
          env.error($sformatf("returns to %s: the model predicts no record of the new epoch",
                              order[i].name()));
        end
      end
    endtask

    task run(string name, output bit found);
      found = 1;
      case (name)
        "late_bubble_proto": late_bubble_proto();
        "commit_armed_proto": commit_armed_proto();
        "holdoff_min_match": holdoff_min_match();
        "disarm_record": disarm_record();
        "long_stall": long_stall();
        "reset_frame": reset_frame();
        "bist_frame": bist_frame();
        "idle_slot_levels": idle_slot_levels();
        "protocol_switch": protocol_switch();
        "proto_return": proto_return();
        default: found = 0;
      endcase
    endtask
  endclass
