package lvt_tests_pkg;
  import lvt_pkg::*;
  import lvt_model_pkg::*;
  import lvt_tb_pkg::*;

  // FRAME LOGS
  // Each frame's first and last line change, read back from the stimulus
  // after the frame is scheduled. Glitches must be off on the logged line.
  class lvt_logged_uart_gen extends lvt_uart_gen;
    longint unsigned starts[$];
    longint unsigned ends  [$];

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      longint unsigned start;
      start = horizon;
      super.emit_frame();
      starts.push_back(start);
      ends.push_back(stim.last_time(setup.channel[LineData]));
    endfunction
  endclass

  class lvt_logged_spi_gen extends lvt_spi_gen;
    longint unsigned starts[$];
    longint unsigned ends  [$];

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      longint unsigned start;
      start = horizon;
      super.emit_frame();
      starts.push_back(start);
      ends.push_back(stim.last_time(setup.channel[LineSelect]));
    endfunction
  endclass

  typedef class lvt_proto_tests;
  typedef class lvt_bist_tests;
  typedef class lvt_cover_tests;
  typedef class lvt_probe_tests;
  typedef class lvt_collide_tests;
  typedef class lvt_stale_tests;

  class lvt_tests;
    lvt_env env;
    lvt_build_t build;
    int unsigned seed;

    function new(virtual lvt_tb_if vif, lvt_build_t build, longint unsigned max_clocks,
                 int unsigned seed);
      this.build = build;
      this.seed = seed;
      env = new(vif, build, max_clocks);
    endfunction

    function int unsigned plusarg(string key, int unsigned fallback);
      int unsigned value;
      if ($value$plusargs({key, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function lvt_config new_config(proto_e focus, bit long_period, int unsigned long_log2 = 24);
      lvt_config configuration;
      configuration = new(build);
      configuration.srandom($urandom);
      for (int s = 0; s < MaxSlots; s++) begin
        configuration.slots[s].srandom($urandom);
      end
      if (!configuration.draw(focus, long_period, long_log2))
        $fatal(1, "configuration draw failed");
      return configuration;
    endfunction

    function proto_e alternate(int unsigned index);
      return (index % 2 == 0) ? PROTO_UART : PROTO_SPI;
    endfunction

    function longint unsigned frames_of(proto_e proto);
      return (proto == PROTO_SPI) ? env.frames_spi : env.frames_uart;
    endfunction

    // TREE HELPERS
    // Comparator 3 of slot 0 matches every instance of the data field, at
    // the first bit with an empty mask, or at one chosen bit.
    function void frequent_trigger(lvt_config configuration, int unsigned holdoff);
      cmp_cfg_t entry;
      branch_cfg_t trigger;
      entry = '0;
      entry.enable = 1;
      entry.kind = CMP_MASK_EQ;
      entry.field = (configuration.slots[0].proto == PROTO_SPI) ? SPI_WORD : UART_DATA;
      entry.occ_any = 1;
      entry.a = $urandom;
      entry.b = chance(50) ? 32'h0 : (32'h1 << pick(0, configuration.slots[0].width() - 1));
      configuration.cmp[0][3] = entry;
      configuration.cond[0].enable = 1;
      configuration.cond[0].slot_mask[0] = 1;
      configuration.cond[0].cmp_mask[0][3] = 1;
      configuration.cond[0].slot_and[0] = 0;
      configuration.cond[0].top_and = 0;
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          configuration.branch[st][b] = configuration.idle_branch();
        end
      end
      trigger = configuration.idle_branch();
      trigger.enable = 1;
      trigger.index = 0;
      trigger.action = ACT_TRIGGER;
      configuration.branch[0][0] = trigger;
      configuration.num_states_used = 1;
      configuration.single_shot = 0;
      configuration.holdoff_length_lo = holdoff;
      configuration.holdoff_length_hi = 0;
    endfunction

    // RANDOM RUNS
    task random_run(proto_e focus);
      int unsigned target;
      int unsigned long_configs;
      int unsigned long_done;
      int unsigned index;
      int unsigned frames;
      bit long_period;
      lvt_config configuration;
      target = plusarg("FRAMES", 1000);
      long_configs = plusarg("LONG", 0);
      long_done = 0;
      index = 0;
      while (frames_of(
          focus
      ) < target || long_done < long_configs) begin
        long_period   = long_done < long_configs && (index % 4 == 1 || frames_of(focus) >= target);
        configuration = new_config(focus, long_period, plusarg("LONG_LOG2", 24));
        if (long_period && long_done == 0 && $test$plusargs("LONG_EXACT")) begin
          configuration.slots[0].period_int  = PeriodTop;
          configuration.slots[0].period_frac = 0;
          configuration.slots[0].sample_int  = PeriodTop / 2;
        end
        configuration.finish();
        frames = configuration.frames;
        if (frames_of(focus) + frames > target) frames = target - int'(frames_of(focus));
        if (frames == 0) frames = 1;
        if (long_period) begin
          frames = 1;
          configuration.bubble_percent = 0;
          long_done++;
          $display("long configuration: %0d.%0d samples per bit",
                   configuration.slots[0].period_int, configuration.slots[0].period_frac);
        end
        env.run_config(configuration, frames, chance(10));
        index++;
      end
    endtask

    // SPI CHIP SELECT DROPPED MID-WORD
    task spi_cs_drop();
      lvt_config   configuration;
      int unsigned last_bit;
      repeat (plusarg(
          "CONFIGS", 6
      )) begin
        configuration = new_config(PROTO_SPI, 0);
        configuration.slots[0].drop_percent = 50;
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        last_bit = configuration.slots[0].msb_first ? 0 : configuration.slots[0].word_bits - 1;
        configuration.cmp[0][0] = '0;
        configuration.cmp[0][0].enable = 1;
        configuration.cmp[0][0].kind = CMP_MASK_EQ;
        configuration.cmp[0][0].field = SPI_CS_ABORT;
        configuration.cmp[0][0].occ_any = 1;
        configuration.cmp[0][0].a = 1;
        configuration.cmp[0][0].b = 1;
        configuration.cmp[0][1] = '0;
        configuration.cmp[0][1].enable = 1;
        configuration.cmp[0][1].kind = CMP_MASK_EQ;
        configuration.cmp[0][1].field = SPI_WORD;
        configuration.cmp[0][1].occ_any = 1;
        configuration.cmp[0][1].a = $urandom;
        configuration.cmp[0][1].b = 32'h1 << last_bit;
        configuration.cmp[0][2] = '0;
        configuration.cmp[0][2].enable = 1;
        configuration.cmp[0][2].kind = CMP_IN_RANGE;
        configuration.cmp[0][2].field = SPI_WORD;
        configuration.cmp[0][2].occ_any = chance(50);
        configuration.cmp[0][2].a = 0;
        configuration.cmp[0][2].b = 32'hFFFF_FFFF;
        configuration.cond[0].cmp_mask[0] = 4'b0111 | (chance(30) ? 4'b1000 : 4'b0000);
        env.run_config(configuration, plusarg("FRAMES", 100), 0);
      end
    endtask

    // BIT EDGE AT THE 15/0 WORD BOUNDARY
    // The bus runs at exactly 8 samples per bit. With the NCO at 8 + 61/256
    // (3% slow) a late stop-bit sample and the hard sync on the next start
    // edge put three decisions into one word.
    task uart_boundary(bit three);
      lvt_config configuration;
      repeat (plusarg(
          "CONFIGS", 6
      )) begin
        configuration = new_config(PROTO_UART, 0);
        configuration.slots[0].period_int = 8;
        configuration.slots[0].period_frac = three ? 61 : 0;
        configuration.slots[0].sample_int = three ? 4 : pick(2, 6);
        configuration.slots[0].sample_frac = three ? 31 : pick(0, 255);
        configuration.slots[0].sjw = pick(0, 2);
        configuration.slots[0].data_bits = 8;
        configuration.slots[0].parity = PARITY_NONE;
        configuration.slots[0].stop2 = 0;
        configuration.slots[0].jitter = 0;
        configuration.slots[0].bus_period_fixed = 8.0;
        configuration.slots[0].error_percent = three ? 0 : 5;
        configuration.slots[0].min_gap_percent = three ? 100 : 40;
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        env.run_config(configuration, plusarg("FRAMES", 150), 0);
      end
    endtask

    // BUBBLES AFTER LATE EDGES
    task late_bubble();
      lvt_config configuration;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        frequent_trigger(configuration, chance(50) ? build.spc : pick(build.spc, 200));
        configuration.bubble_percent = 0;
        env.driver.late_edge_bubbles = 1;
        env.run_config(configuration, plusarg("FRAMES", 100), 0);
      end
    endtask

    // COMMIT WHILE ARMED
    // Only the tree, sequencer and holdoff change, so the line history
    // stays valid across the commit.
    task commit_armed();
      lvt_config configuration;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 3); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        if (chance(50)) frequent_trigger(configuration, build.spc);
        env.settle(configuration);
        env.write_config(configuration, 0);
        env.arm();
        env.apply_knobs(configuration);
        env.start_traffic(configuration, plusarg("FRAMES", 100), 1);
        while (!env.traffic_done()) begin
          env.run_clocks(pick(20, 1500));
          configuration.draw_tree();
          if (chance(50)) frequent_trigger(configuration, pick(build.spc, 300));
          configuration.single_shot = chance(20);
          env.write_config(configuration, 1);
          env.arm();
        end
        env.run_traffic();
      end
    endtask

    // ARM FROM DISARMED AND FROM DONE WITH TRAFFIC IN FLIGHT
    task arm_in_flight();
      lvt_config configuration;
      longint unsigned seen;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 3); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        configuration.single_shot = 1;
        env.settle(configuration);
        env.disarm();
        env.write_config(configuration, 0);
        env.apply_knobs(configuration);
        env.start_traffic(configuration, plusarg("FRAMES", 100), 1);
        env.run_clocks(pick(10, 400));
        while (!env.traffic_done()) begin
          env.arm();
          seen = env.acq.captured;
          while (env.acq.captured == seen && !env.traffic_done()) env.tick();
          env.run_clocks(pick(0, 40));
          if (chance(20)) begin
            env.disarm();
            env.run_clocks(pick(0, 200));
          end
        end
        env.run_traffic();
      end
    endtask

    // DISARM AND ARM TWO CLOCKS APART
    task disarm_arm();
      lvt_config configuration;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 3); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        configuration.single_shot = 0;
        env.settle(configuration);
        env.write_config(configuration, 0);
        env.arm();
        env.apply_knobs(configuration);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, plusarg("FRAMES", 100), 1);
        while (!env.traffic_done()) begin
          env.run_clocks(pick(5, 600));
          if (chance(70)) begin
            void'(env.post(1, AddrCtrl, CtrlDisarm, 4'hF));
            void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
          end else begin
            void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
            void'(env.post(1, AddrCtrl, CtrlDisarm, 4'hF));
            void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
          end
          void'(env.post(0, AddrStatus, 0, 0));
          env.wait_apb();
        end
        env.run_traffic();
      end
    endtask

    // RESET IN MID-TRAFFIC
    // A shadow write is in flight when reset asserts. The first read starts
    // while reset is still on, so its access phase completes in the first
    // clock with pready_o high, and a valid word is offered from the first
    // clock with sample_ready_o high.
    task reset_traffic();
      lvt_config configuration;
      bit [31:0] data;
      bit [31:0] build0;
      bit [31:0] build1;
      lvt_apb_req first;
      int unsigned bubble_percent;
      build0 = {8'(build.num_states), 8'(build.num_slots), 8'(build.spc), 8'(build.num_channels)};
      build1 = {
        8'(build.decision_lanes),
        8'(build.num_conditions),
        8'(build.num_timers),
        8'(build.num_counters)
      };
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        frequent_trigger(configuration, pick(build.spc, 100));
        env.settle(configuration);
        env.write_config(configuration, 0);
        env.arm();
        env.apply_knobs(configuration);
        env.start_traffic(configuration, 1 << 20, 1);
        env.run_clocks(pick(200, 3000));
        void'(env.post(1, slot_addr(0, SlotPeriod), 32'd77, 4'hF));
        env.run_clocks(pick(0, 2));

        // Reset asserted between clock edges, released at a falling edge
        env.reset_request = 1;
        env.tick();
        env.run_clocks(pick(1, 6));
        bubble_percent = env.driver.bubble_percent;
        env.driver.bubble_percent = 0;
        env.driver.bubbles_pending = 0;
        env.apb.idle_percent = 0;
        first = env.post(0, AddrId, 0, 0);
        env.vif.rst_ni = 1'b1;
        env.wait_out_of_reset();
        if (!first.done) env.error("first read did not complete in the first clock out of reset");
        env.check_sample_ready();
        env.driver.bubble_percent = bubble_percent;
        while (!first.done) env.tick();
        if (first.rdata != IdValue)
          env.error($sformatf("first read after reset 0x%08h", first.rdata));
        if (env.scoreboard.words == 0 || env.scoreboard.accept_clock[0] != env.ready_clock) begin
          env.error($sformatf(
                    "first word after reset not accepted in clock %0d, the first with sample_ready_o",
                    env.ready_clock
                    ));
        end
        env.read_check(AddrBuild0, build0, "BUILD0");
        env.read_check(AddrBuild1, build1, "BUILD1");
        env.read_check(AddrStatus, 32'h0, "STATUS after reset");
        env.read_check(slot_addr(0, SlotPeriod), 32'd8, "SLOT_PERIOD reset value");
        env.write(AddrIrqEnable, 32'h5);
        env.read_check(AddrIrqEnable, 32'h5, "IRQ_ENABLE");
        env.write(AddrIrqEnable, 32'h0);
        env.read(12'hFFC, data);
        env.write(12'h0FC, 32'hFFFF_FFFF);
        env.read(slot_addr(build.num_slots, SlotProto), data);
        env.read(glitch_addr(build.num_channels), data);
        env.write(AddrId, 32'h0);
        env.read_check(AddrId, IdValue, "ID after a write");
        env.drain();
        configuration.finish();
        env.run_config(configuration, 40, 0);
      end
    endtask

    // HOLDOFF AT ITS MINIMUM
    task holdoff_min();
      lvt_config configuration;
      bit [31:0] low;
      bit [31:0] high;
      longint unsigned expected;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 3); index++) begin
        configuration = new_config(alternate(index), 0);
        if (configuration.slots[0].proto == PROTO_UART) begin
          configuration.slots[0].period_int = pick(8, 12);
          configuration.slots[0].sample_int = configuration.slots[0].period_int / 2;
          configuration.slots[0].sjw = pick(0, 2);
          configuration.slots[0].min_gap_percent = 80;
        end else begin
          configuration.slots[0].half_min = 4;
          configuration.slots[0].half_max = 6;
          configuration.slots[0].word_bits = pick(4, 8);
          configuration.slots[0].min_gap_percent = 80;
        end
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        configuration.single_shot = 0;
        env.run_config(configuration, plusarg("FRAMES", 150), 0);
        env.drain();
        env.read(AddrRearmTsLo, low);
        env.read(AddrRearmTsHi, high);
        expected = env.scoreboard.model.last_rearm_ts();
        if (high[31] != (env.scoreboard.model.rearm_count() > 0) ||
            (high[31] && {high[15:0], low} != expected[47:0])) begin
          env.error($sformatf(
                    "REARM_TS valid %0d ts %0d, model count %0d ts %0d",
                    high[31],
                    {
                      high[15:0], low
                    },
                    env.scoreboard.model.rearm_count(),
                    expected
                    ));
        end
        $display("holdoff %0d samples: %0d re-arms predicted", build.spc,
                 env.scoreboard.model.rearm_count());
      end
    endtask

    // SEQUENCER HELPERS
    // Condition 0 is comparator 3 of slot 0 alone, so every qualifying
    // instance is one event.
    function void only_trigger(lvt_config configuration);
      configuration.cond[0].slot_mask = 1;
      configuration.cond[0].cmp_mask = '0;
      configuration.cond[0].cmp_mask[0] = 4'b1000;
      configuration.cond[0].qual_mask = '0;
      configuration.cmp[0][3].b = 32'h0;
    endfunction

    // UART at a whole number of samples per bit with a bus at exactly that
    // rate, so the first data bit is decided at start + T + SP.
    function void exact_uart(lvt_config configuration);
      lvt_slot_setup setup;
      setup = configuration.slots[0];
      setup.period_int = pick(8, 12);
      setup.period_frac = 0;
      setup.sample_int = pick(2, setup.period_int - 2);
      setup.sample_frac = 0;
      setup.sjw = pick(0, 2);
      setup.jitter = 0;
      setup.bus_period_fixed = real'(setup.period_int);
      setup.error_percent = 0;
      setup.glitch_percent = 0;
    endfunction

    function int unsigned frame_samples(lvt_slot_setup setup);
      int unsigned bits;
      bits = 2 + setup.data_bits + setup.stop2 + ((setup.parity != PARITY_NONE) ? 1 : 0);
      return bits * setup.period_int;
    endfunction

    function lvt_paced_uart_gen paced_uart(lvt_config configuration, int unsigned pace,
                                           int unsigned jiggle, int unsigned frames);
      int unsigned glitch_n[NumLines];
      lvt_paced_uart_gen gen;
      for (int l = 0; l < NumLines; l++) begin
        glitch_n[l] = configuration.glitch[configuration.slots[0].channel[l]];
      end
      gen = new(env.stim, configuration.slots[0], glitch_n);
      gen.pace = pace;
      gen.jiggle = jiggle;
      gen.frames_left = frames;
      return gen;
    endfunction

    task arm_config(lvt_config configuration);
      env.settle(configuration);
      env.write_config(configuration, 0);
      env.arm();
      env.run_words(2);
      env.apply_knobs(configuration);
    endtask

    // Records the model predicts for the run so far, after the pipeline drains
    task predicted_since(longint unsigned start, output longint unsigned count);
      env.drain();
      count = env.scoreboard.predicted - start;
    endtask

    // RANDOM SEQUENCES
    task seq_random();
      lvt_config configuration;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 10); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish_sequence();

        // Pulse modes rotate, so a short run still sees all four
        for (int unsigned q = 0; q < NumQualifiers; q++) begin
          if (configuration.qual[q].kind == QUAL_PULSE)
            configuration.qual[q].pulse_mode = pulse_mode_e'((index + q) % 4);
        end
        $display("sequence %0d: %s", index, configuration.describe_sequence());

        // Each slot gets a fixed share of sample time, whatever its bit
        // period, so a slow bus shortens the run instead of stretching it.
        env.run_sequence_config(configuration, plusarg("FRAMES", configuration.frames),
                                plusarg("TRAFFIC_WORDS", 8000));
      end

      // Timeouts keep triggering on an idle bus, so the status is only
      // compared with the model once the engine is disarmed.
      env.disarm();
    endtask

    // HOLDOFF EXPIRING AT A MATCH
    // Frames start a holdoff apart, give or take one sample, so each match
    // falls one sample before, on or after the re-arm sample of the last
    // trigger.
    task holdoff_edge();
      lvt_config configuration;
      lvt_paced_uart_gen gen;
      int unsigned holdoff;
      int unsigned offset;
      longint unsigned start;
      longint unsigned count;
      longint unsigned expected;
      longint unsigned match;
      longint unsigned last;
      bit triggered;
      longint unsigned cases[3];
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = new_config(PROTO_UART, 0);
        exact_uart(configuration);
        configuration.finish();
        holdoff = frame_samples(configuration.slots[0]) + pick(2, 60);
        frequent_trigger(configuration, holdoff);
        only_trigger(configuration);
        arm_config(configuration);
        gen = paced_uart(configuration, holdoff, 1, plusarg("FRAMES", 150));
        env.gens.push_back(gen);
        start = env.scoreboard.predicted;
        env.run_traffic();
        predicted_since(start, count);

        // Expected triggers from the match spacing
        expected  = 0;
        triggered = 0;
        foreach (gen.starts[i]) begin
          match = gen.starts[i] + configuration.slots[0].period_int +
              configuration.slots[0].sample_int;
          if (triggered && match + 1 >= last + holdoff && match <= last + holdoff + 1) begin
            offset = int'(match + 1 - last - holdoff);
            cases[offset]++;
          end
          if (!triggered || match >= last + holdoff) begin
            expected++;
            last = match;
            triggered = 1;
          end
        end
        if (count != expected) begin
          env.error($sformatf(
                    "holdoff %0d: model predicts %0d records, spacing rule gives %0d",
                    holdoff,
                    count,
                    expected
                    ));
        end
      end
      $display("matches at re-arm sample -1/0/+1: %0d/%0d/%0d", cases[0], cases[1], cases[2]);
      if (cases[0] == 0 || cases[1] == 0 || cases[2] == 0)
        env.error("a match offset around the re-arm sample was never reached");
    endtask

    // EVENT HOLDOFF
    // Even configurations count the triggering condition once, so every
    // second frame triggers. Odd ones fire on data bits 0 and 1 at the
    // minimum gap, so the counted event often ends the holdoff mid-word.
    task event_holdoff();
      lvt_config configuration;
      lvt_paced_uart_gen gen;
      bit dual;
      int unsigned pace;
      longint unsigned start;
      longint unsigned count;
      longint unsigned frames;
      longint unsigned mid_word;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        dual = index % 2 == 1;
        configuration = new_config(PROTO_UART, 0);
        exact_uart(configuration);
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        only_trigger(configuration);
        configuration.seq_extras = 1;
        configuration.holdoff_by_events = 1;
        configuration.holdoff_cond = 0;
        configuration.holdoff_events = 1;
        pace = frame_samples(configuration.slots[0]) + pick(1, 40);
        if (dual) begin
          for (int unsigned c = 1; c < 3; c++) begin
            configuration.cmp[0][c] = '0;
            configuration.cmp[0][c].enable = 1;
            configuration.cmp[0][c].kind = CMP_MASK_EQ;
            configuration.cmp[0][c].field = UART_DATA;
            configuration.cmp[0][c].occ_any = 1;
            configuration.cmp[0][c].a = (c == 1) ? 32'h0 : 32'h2;
            configuration.cmp[0][c].b = 32'h2;
          end
          configuration.cond[0].cmp_mask[0] = 4'b1110;
          configuration.holdoff_events = pick(1, 4);
          pace = frame_samples(configuration.slots[0]) + pick(0, 3);
        end
        if (dual) begin
          $display("event holdoff %0d on data bits 0 and 1, pace %0d",
                   configuration.holdoff_events, pace);
        end else begin
          $display("event holdoff %0d on data bit 0, pace %0d", configuration.holdoff_events, pace);
        end
        arm_config(configuration);
        gen = paced_uart(configuration, pace, dual ? 3 : 1, plusarg("FRAMES", 120));
        env.gens.push_back(gen);
        start = env.scoreboard.predicted;
        env.run_traffic();
        predicted_since(start, count);
        frames = gen.frames_sent;
        if (!dual && count != (frames + 1) / 2) begin
          env.error($sformatf(
                    "event holdoff of 1: model predicts %0d records for %0d frames", count, frames
                    ));
        end
      end
      mid_word = 0;
      foreach (env.scoreboard.rearm_position[position]) begin
        if (position != 0) mid_word += env.scoreboard.rearm_position[position];
      end
      $display("re-arms mid-word: %0d", mid_word);
      if (mid_word == 0) env.error("no event holdoff ended mid-word");
    endtask

    // MINIMUM HOLDOFF AT THE MINIMUM INTER-FRAME GAP
    // Every frame matches at its first data bit and the holdoff is one
    // word, so every frame must trigger.
    task holdoff_gap();
      lvt_config configuration;
      lvt_slot_setup setup;
      longint unsigned start;
      longint unsigned count;
      longint unsigned frames;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = new_config(alternate(index), 0);
        setup = configuration.slots[0];
        setup.error_percent = 0;
        setup.drop_percent = 0;
        setup.glitch_percent = 0;
        setup.min_gap_percent = 100;
        if (setup.proto == PROTO_UART) begin
          setup.period_int = pick(8, 16);
          setup.sample_int = setup.period_int / 2;
          setup.sample_frac = 0;
          setup.sjw = pick(0, 2);
          setup.jitter = 0;
        end else begin
          setup.half_min  = 4;
          setup.half_max  = pick(4, 8);
          setup.word_bits = pick(4, 8);
        end
        configuration.finish();
        frequent_trigger(configuration, build.spc);
        only_trigger(configuration);
        configuration.cmp[0][3].occ_any = 0;
        configuration.cmp[0][3].occurrence = 0;
        arm_config(configuration);
        env.start_traffic(configuration, plusarg("FRAMES", 150), 1);
        start = env.scoreboard.predicted;
        env.run_traffic();
        frames = env.gens[0].frames_sent;
        predicted_since(start, count);
        $display("%s at the minimum gap: %0d frames, %0d records predicted", setup.proto.name(),
                 frames, count);
        if (count != frames) begin
          env.error($sformatf(
                    "%s at the minimum gap: %0d frames but %0d records predicted",
                    setup.proto.name(),
                    frames,
                    count
                    ));
        end
      end
    endtask

    // COUNTER LIMIT 2^24 AND WINDOW 2^40-1
    // Two dense pulse-width qualifiers feed condition 0 at up to two events
    // per word. With +FULL the run goes on until the counter reaches its limit.
    task wide_limits();
      lvt_config configuration;
      lvt_qual_gen gen;
      lvt_slot_setup lines;
      int unsigned glitch_n[NumLines];
      int unsigned spare[$];
      longint unsigned start;
      longint unsigned count;
      longint unsigned target;
      bit full;
      full = $test$plusargs("FULL");

      // Counter at 2^24
      configuration = new_config(PROTO_UART, 0);
      for (int unsigned s = 1; s < MaxSlots; s++) begin
        configuration.slots[s].proto = PROTO_OFF;
      end
      configuration.finish();
      configuration.seq_extras = 1;
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        if (!configuration.channel_used[ch]) spare.push_back(ch);
      end
      if (spare.size() < NumQualifiers) $fatal(1, "no spare channels for the qualifiers");
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        configuration.qual[q] = '0;
        configuration.qual[q].kind = QUAL_PULSE;
        configuration.qual[q].pulse_channel = ChanW'(spare[q]);
        configuration.qual[q].pulse_low = q[0];
        configuration.qual[q].pulse_mode = PULSE_LESS;
        configuration.qual[q].pulse_min = 1000;
        configuration.qual[q].pulse_max = 1000;
        configuration.glitch[spare[q]] = 0;
        configuration.channel_used[spare[q]] = 1;
      end
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        configuration.cond[k] = '0;
      end
      configuration.cond[0].enable = 1;
      configuration.cond[0].qual_mask = 2'b11;
      configuration.trigger_branch(BR_COUNTER, 0);
      configuration.counter_state[0] = 0;
      configuration.counter_cond[0] = 0;
      configuration.counter_limit[0] = LimitMax;
      configuration.single_shot = 1;
      configuration.bubble_percent = 0;
      arm_config(configuration);
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        lines = new();
        lines.proto = PROTO_OFF;
        lines.channel[LineData] = spare[q];
        gen = new(env.stim, lines, glitch_n);
        gen.dense = 1;
        gen.frames_left = 1 << 30;
        env.gens.push_back(gen);
      end
      start  = env.scoreboard.predicted;
      target = full ? longint'(LimitMax) + 2 : longint'(plusarg("EVENTS", 40000));
      while (env.scoreboard.model.sequencer.count[0] < target && env.scoreboard.model.arm_state() ==
             ARM_ARMED)
        env.run_clocks(1000);
      count = env.scoreboard.model.sequencer.count[0];
      predicted_since(start, count);
      $display("counter at limit %0d: %0d events counted, %0d records predicted", LimitMax,
               env.scoreboard.model.sequencer.count[0], count);
      if (!full && count != 0) env.error("the model hit the counter limit early");
      if (full && count != 1) env.error("the model did not hit the counter limit once");

      // Window of 2^40-1 samples
      configuration = new_config(PROTO_UART, 0);
      configuration.finish();
      frequent_trigger(configuration, pick(build.spc, 100));
      only_trigger(configuration);
      configuration.seq_extras = 1;
      configuration.timer_state[0] = 1;
      configuration.timer_length[0] = (longint'(1) << 40) - 1;
      configuration.counter_state[0] = 1;
      configuration.counter_cond[0] = 0;
      configuration.counter_limit[0] = LimitMax;
      configuration.branch[0][0].action = ACT_ADVANCE;
      configuration.branch[0][0].target = 1;
      for (int unsigned b = 0; b < NumBranches; b++) begin
        configuration.branch[1][b] = configuration.idle_branch();
        configuration.branch[1][b].enable = 1;
        configuration.branch[1][b].index = 0;
        configuration.branch[1][b].window_timer = 0;
        configuration.branch[1][b].action = ACT_TRIGGER;
      end
      configuration.branch[1][0].window = WIN_AFTER;
      configuration.branch[1][1].kind   = BR_TIMEOUT;
      configuration.branch[1][1].window = WIN_NONE;
      configuration.branch[1][2].kind   = BR_COUNTER;
      configuration.branch[1][2].window = WIN_NONE;
      configuration.branch[1][3].window = WIN_WITHIN;
      arm_config(configuration);
      env.start_traffic(configuration, plusarg("FRAMES", 100), 1);
      start = env.scoreboard.predicted;
      env.run_traffic();
      predicted_since(start, count);
      $display("window of 2^40-1 samples: %0d records predicted", count);
      if (count == 0) env.error("no in-window trigger predicted");
    endtask


    // SLOT WAKE AND SLOT SLEEP
    // Slot 1 carries the protocol under test and slot 0 the other one, so
    // both fit the small build. A commit while armed, in the middle of a
    // slot 1 frame, wakes slot 1 (slot_wake) or sends it idle (slot_sleep).
    // The model checks every record, and the frame log checks on its own
    // that no record of slot 1 comes from the cut frame.
    function lvt_config slot_pair(proto_e target);
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = new_config((target == PROTO_UART) ? PROTO_SPI : PROTO_UART, 0);
      for (int unsigned s = 2; s < MaxSlots; s++) configuration.slots[s].proto = PROTO_OFF;
      setup = configuration.slots[1];
      setup.proto = target;
      setup.traffic_roll = 1;
      setup.glitch_percent = 0;
      setup.error_percent = 0;
      setup.drop_percent = 0;
      if (setup.period_int < 40) begin
        setup.period_int += 40;
        setup.period_frac = 0;
        setup.sample_int  = setup.period_int / 2;
      end
      if (setup.half_min < 8) setup.half_min = 8;
      if (setup.half_max < setup.half_min) setup.half_max = setup.half_min;
      if (setup.word_bits < 8) setup.word_bits = 8;
      configuration.finish();
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    // Condition 1 fires on every data instance of slot 1, and branch 1 of
    // state 0 triggers on it.
    function void watch_slot_one(lvt_config configuration, bit watch);
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        configuration.cond[k].slot_mask[1] = 1'b0;
        configuration.cond[k].cmp_mask[1]  = '0;
      end
      configuration.branch[0][1] = configuration.idle_branch();
      if (!watch) return;
      configuration.cmp[1][3] = '0;
      configuration.cmp[1][3].enable = 1;
      configuration.cmp[1][3].kind = CMP_MASK_EQ;
      configuration.cmp[1][3].field = (configuration.slots[1].proto == PROTO_SPI) ? SPI_WORD :
          UART_DATA;
      configuration.cmp[1][3].occ_any = 1;
      configuration.cond[1] = '0;
      configuration.cond[1].enable = 1;
      configuration.cond[1].slot_mask[1] = 1'b1;
      configuration.cond[1].cmp_mask[1] = 4'b1000;
      configuration.branch[0][1].enable = 1;
      configuration.branch[0][1].kind = BR_COND;
      configuration.branch[0][1].index = 1;
      configuration.branch[0][1].window = WIN_NONE;
      configuration.branch[0][1].action = ACT_TRIGGER;
    endfunction

    function lvt_bus_gen slot_gen(lvt_config configuration, int unsigned s, int unsigned frames,
                                  bit logged);
      int unsigned glitch_n[NumLines];
      lvt_bus_gen  gen;
      for (int l = 0; l < NumLines; l++) begin
        glitch_n[l] = configuration.glitch[configuration.slots[s].channel[l]];
      end
      if (configuration.slots[s].proto == PROTO_SPI) begin
        if (logged) begin
          lvt_logged_spi_gen spi;
          spi = new(env.stim, configuration.slots[s], glitch_n);
          gen = spi;
        end else begin
          lvt_spi_gen spi;
          spi = new(env.stim, configuration.slots[s], glitch_n);
          gen = spi;
        end
      end else begin
        if (logged) begin
          lvt_logged_uart_gen uart;
          uart = new(env.stim, configuration.slots[s], glitch_n);
          gen  = uart;
        end else begin
          lvt_uart_gen uart;
          uart = new(env.stim, configuration.slots[s], glitch_n);
          gen  = uart;
        end
      end
      gen.frames_left = frames;
      env.gens.push_back(gen);
      return gen;
    endfunction

    function void frame_log(lvt_bus_gen gen, ref longint unsigned starts[$],
                            ref longint unsigned ends[$]);
      lvt_logged_uart_gen uart;
      lvt_logged_spi_gen  spi;
      if ($cast(uart, gen)) begin
        starts = uart.starts;
        ends   = uart.ends;
      end else if ($cast(spi, gen)) begin
        starts = spi.starts;
        ends   = spi.ends;
      end
    endfunction

    // Waits for a slot 1 frame that has run for a quarter of its length,
    // then commits. Returns the first sample of the new epoch and the end
    // of the cut frame, or 0 when the commit did not fall inside a frame.
    task commit_mid_frame(lvt_bus_gen gen, output longint unsigned first_sample,
                          output longint unsigned frame_end);
      longint unsigned starts[$];
      longint unsigned ends[$];
      longint unsigned now;
      bit found;
      found = 0;
      while (!found && gen.frames_left > 0) begin
        env.tick();
        frame_log(gen, starts, ends);
        now = env.scoreboard.words * build.spc;
        foreach (starts[i]) begin
          if (now > starts[i] + (ends[i] - starts[i]) / 4 && now + 4 * build.spc < ends[i])
            found = 1;
        end
      end
      env.arm();
      first_sample = env.scoreboard.flush_words * build.spc;
      frame_end = 0;
      frame_log(gen, starts, ends);
      foreach (starts[i]) begin
        if (first_sample > starts[i] && first_sample < ends[i]) frame_end = ends[i];
      end
    endtask

    // Records of slot 1 from sample first to sample last, from the acquisition memory
    function int unsigned slot_one_records(longint unsigned first, longint unsigned last);
      int unsigned count;
      count = 0;
      foreach (env.acq.entries[i]) begin
        if (env.acq.entries[i].record.source == 1 &&
            env.acq.entries[i].record.timestamp >= first &&
            env.acq.entries[i].record.timestamp <= last)
          count++;
      end
      return count;
    endfunction

    task slot_change(bit wake);
      lvt_config configuration;
      lvt_bus_gen target;
      longint unsigned first_sample;
      longint unsigned frame_end;
      int unsigned cut;
      int unsigned after;
      string name;
      name = wake ? "slot_wake" : "slot_sleep";
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = slot_pair(alternate(index));
        frequent_trigger(configuration, build.spc);
        watch_slot_one(configuration, !wake);
        arm_config(configuration);
        env.acq.entries.delete();
        env.acq.depth = 1 << 20;
        void'(slot_gen(configuration, 0, 1 << 20, 0));
        target = slot_gen(configuration, 1, plusarg("FRAMES", 40), 1);
        env.run_clocks(pick(50, 400));

        // The new tree is in the shadows before the frame is chosen
        watch_slot_one(configuration, wake);
        env.write_config(configuration, 1);
        commit_mid_frame(target, first_sample, frame_end);
        while (target.frames_left > 0) env.tick();
        env.drain();
        if (frame_end == 0) begin
          env.error(
              $sformatf(
              "%s: the commit at sample %0d fell outside every slot 1 frame", name, first_sample));
          continue;
        end
        cut   = slot_one_records(first_sample, frame_end);
        after = slot_one_records(frame_end + 1, 64'hFFFF_FFFF_FFFF);
        $display(
            "%s %s: commit at sample %0d inside a frame ending at %0d, %0d later records of slot 1",
            name, configuration.slots[1].proto.name(), first_sample, frame_end, after);
        if (cut != 0) begin
          env.error(
              $sformatf(
              "%s: %0d records of slot 1 from the frame cut at sample %0d", name, cut, first_sample
              ));
        end
        // A UART slot may wait out every later gap, because its first frame needs an idle line
        if (wake && after == 0 && configuration.slots[1].proto == PROTO_SPI)
          env.error("slot_wake: slot 1 never triggered after waking");
        if (!wake && after != 0) env.error("slot_sleep: slot 1 triggered while idle");
      end
    endtask

    // STATUS POLLED DURING TRAFFIC
    // Back-to-back STATUS reads while frequent triggers, holdoffs and
    // re-arms pass through the pipeline, so many reads fall in the clocks in
    // which the sequencer output stage still trails the model.
    task status_poll();
      lvt_config configuration;
      bit [31:0] data;
      for (int unsigned index = 0; index < plusarg("CONFIGS", 4); index++) begin
        configuration = new_config(alternate(index), 0);
        configuration.finish();
        frequent_trigger(configuration, pick(build.spc, 4 * build.spc));
        configuration.single_shot = (index % 4 == 3);
        arm_config(configuration);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, plusarg("FRAMES", 60), 1);
        while (!env.traffic_done()) begin
          env.read(AddrStatus, data);
          if (configuration.single_shot && data[1:0] == ARM_DONE) env.arm();
        end
        env.run_traffic();
      end
      $display("STATUS: %0d reads, %0d while the output stage trailed the model",
               env.scoreboard.status_reads, env.scoreboard.status_lagging);
      if (env.scoreboard.status_lagging == 0)
        env.error("no STATUS read fell where the output stage trails the model");
    endtask

    // RUN BITS THROUGH A STALL
    // Every slot is active on a quiet UART line. An ARM is followed by the
    // RESYNC word X and X+1 in the next two clocks, then a stall, and STATUS
    // is read every other clock. X+1 is the first word in RUN, and its result
    // is held only 10 clocks after the word that follows the stall.
    function lvt_config every_slot_active();
      lvt_config configuration;
      configuration = new_config(PROTO_UART, 0);
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        configuration.slots[s].proto = PROTO_UART;
        configuration.slots[s].traffic_roll = 0;
      end
      configuration.finish();
      for (int unsigned k = 0; k < build.num_conditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        configuration.cmp[s][0] = '0;
        configuration.cmp[s][0].enable = 1;
        configuration.cmp[s][0].kind = CMP_MASK_EQ;
        configuration.cmp[s][0].field = UART_DATA;
        configuration.cmp[s][0].occ_any = 1;
        configuration.cond[0].slot_mask[s] = 1;
        configuration.cond[0].cmp_mask[s] = 4'b0001;
      end
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          configuration.branch[st][b] = configuration.idle_branch();
        end
      end
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    task run_stall();
      lvt_config configuration;
      lvt_apb_req commit;
      lvt_apb_req reads[$];
      bit [MaxSlots-1:0] active;
      bit [MaxSlots-1:0] expected;
      longint unsigned first;
      longint unsigned resync_end;  // first clock that holds the result of X+1
      int unsigned hits[13];
      int unsigned count;

      configuration = every_slot_active();
      arm_config(configuration);
      active = env.scoreboard.model.active_slots();
      if (active != MaxSlots'((1 << build.num_slots) - 1))
        env.error($sformatf("slots active 0x%0h, expected every slot", active));
      env.apb.idle_percent = 0;

      for (int unsigned stall = 1; stall <= 12; stall++) begin
        for (int unsigned parity = 0; parity < 2; parity++) begin
          env.run_clocks(pick(24, 40));
          commit = env.post(1, AddrCtrl, CtrlArm, 4'hF);
          while (!commit.done) env.tick();
          first = env.scoreboard.flush_words;
          if (parity == 1) env.tick();
          reads.delete();
          count = (stall + 24) / 2;
          repeat (count) reads.push_back(env.post(0, AddrStatus, 0, 0));

          while (env.scoreboard.words < first + 2) env.tick();
          env.driver.bubbles_pending = stall;
          if (env.scoreboard.accept_clock[first%AcceptRing] != commit.clock + 1 ||
              env.scoreboard.accept_clock[(first+1)%AcceptRing] != commit.clock + 2) begin
            env.error($sformatf("stall %0d: X and X+1 accepted in clocks %0d and %0d, ARM in clock %0d",
                                stall, env.scoreboard.accept_clock[first%AcceptRing],
                                env.scoreboard.accept_clock[(first+1)%AcceptRing], commit.clock));
          end
          env.wait_apb();
          while (env.scoreboard.words < first + 3) env.tick();
          resync_end = env.scoreboard.accept_clock[(first+2)%AcceptRing] + StatusDelay;

          // Reads from 11 clocks after X+1 until its result is held
          foreach (reads[i]) begin
            expected = env.scoreboard.run_status(reads[i].clock);
            if (reads[i].clock >= commit.clock + 2 + StatusDelay + 1 &&
                reads[i].clock < resync_end) begin
              hits[stall]++;
              if (expected != 0) begin
                env.error($sformatf("stall %0d: model RUN bits 0x%0h in clock %0d, before X+1 is held in clock %0d",
                                    stall, expected, reads[i].clock, resync_end));
              end
            end
            if (reads[i].clock >= resync_end && expected != active) begin
              env.error($sformatf("stall %0d: model RUN bits 0x%0h in clock %0d, X+1 held from clock %0d",
                                  stall, expected, reads[i].clock, resync_end));
            end
          end
        end
        if (hits[stall] == 0)
          env.error($sformatf("stall %0d: no STATUS read before X+1 was held", stall));
      end
      $display("run_stall: ARM in clock w, X and X+1 in w + 1 and w + 2, then 1 to 12 bubbles, %0d STATUS reads between w + 13 and the clock that holds X+1",
               hits.sum());
    endtask

    // DISPATCH
    task run(string name);
      if (lvt_bist_tests::owns(name) || lvt_probe_tests::needs_bist(name) ||
          lvt_collide_tests::needs_bist(name)) begin
        lvt_bist_env bist_env;
        bist_env = new(env.vif, build, env.max_clocks);
        env = bist_env;
      end
      env.reset_dut(4);
      case (name)
        "uart_random": random_run(PROTO_UART);
        "spi_random": random_run(PROTO_SPI);
        "spi_cs_drop": spi_cs_drop();
        "uart_boundary_two": uart_boundary(0);
        "uart_boundary_three": uart_boundary(1);
        "late_bubble": late_bubble();
        "commit_armed": commit_armed();
        "arm_in_flight": arm_in_flight();
        "disarm_arm": disarm_arm();
        "reset_traffic": reset_traffic();
        "holdoff_min": holdoff_min();
        "seq_random": seq_random();
        "holdoff_edge": holdoff_edge();
        "event_holdoff": event_holdoff();
        "holdoff_gap": holdoff_gap();
        "wide_limits": wide_limits();
        "slot_wake": slot_change(1);
        "slot_sleep": slot_change(0);
        "status_poll": status_poll();
        "run_stall": run_stall();
        default: begin
          lvt_proto_tests proto;
          bit found;
          proto = new(this);
          proto.run(name, found);
          if (!found) begin
            lvt_cover_tests cover_tests;
            cover_tests = new(this);
            cover_tests.run(name, found);
          end
          if (!found) begin
            lvt_probe_tests probe;
            probe = new(this);
            probe.run(name, found);
          end
          if (!found) begin
            lvt_collide_tests collide;
            collide = new(this);
            collide.run(name, found);
          end
          if (!found) begin
            lvt_stale_tests stale;
            stale = new(this);
            stale.run(name, found);
          end
          if (!found && lvt_bist_tests::owns(name)) begin
            lvt_bist_tests bist;
            bist = new(this);
            bist.run(name, found);
          end
          if (!found) begin
            $display("FAIL %s (unknown test)", name);
            $fatal(1, "unknown test");
          end
        end
      endcase
      env.final_checks();
      env.finish(name);
    endtask
  endclass

  `include "lvt_tests_proto.sv"
  `include "lvt_tests_bist.sv"
  `include "lvt_tests_cover.sv"
  `include "lvt_tests_probe.sv"
  `include "lvt_tests_collide.sv"
  `include "lvt_tests_stale.sv"
endpackage
