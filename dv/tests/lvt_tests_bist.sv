  // SELF-TEST TESTS
  class lvt_bist_tests;
    lvt_tests base;
    lvt_bist_env env;
    lvt_build_t build;

    function new(lvt_tests base);
      this.base = base;
      build = base.build;
      if (!$cast(env, base.env)) $fatal(1, "self-test tests need the self-test environment");
    endfunction

    static function bit owns(string name);
      return name inside {"bist_slot", "bist_tree", "bist_apb", "bist_reset", "bist_ready",
                          "flush_rearm"};
    endfunction

    function int unsigned plusarg(string key, int unsigned fallback);
      return base.plusarg(key, fallback);
    endfunction

    // SLOT PROTOCOLS
    // Legal settings for every protocol, with short bit periods so that the
    // generator lines, which toggle about once in four words, make frames.
    // UART waits for ceil(F x T) quiet samples after the restart and LIN for
    // a low of 11 bits, which such lines give only at the shortest periods.
    task write_slot(int unsigned s, proto_e proto);
      int unsigned period;
      int unsigned sample_point;
      int unsigned sjw;
      bit [31:0] uart;
      bit [31:0] spi;

      period = chance(80) ? pick(8, 40) : pick(41, 400);
      if (proto inside {PROTO_UART, PROTO_LIN} && chance(80)) period = pick(8, 10);
      sample_point = pick(1, period - 1);
      sjw = pick(0, (period - 6 < 8) ? period - 6 : 8);
      uart = {23'b0, 1'(pick(0, 1)), 1'b0, 3'(pick(0, 4)), 4'(pick(5, 9))};
      spi = {20'b0, 1'(pick(0, 1)), 1'(pick(0, 1)), 1'(pick(0, 1)), 1'(pick(0, 1)), 2'b0,
             6'(pick(4, 32))};
      env.write(slot_addr(s, SlotProto), proto);
      env.write(slot_addr(s, SlotLines), $urandom & 32'h001F_1F1F & lines_mask());
      env.write(slot_addr(s, SlotPeriod), period);
      env.write(slot_addr(s, SlotSample), sample_point);
      env.write(slot_addr(s, SlotFrac), $urandom & 32'hFFFF);
      env.write(slot_addr(s, SlotSjw), sjw);
      env.write(slot_addr(s, SlotUart), uart);
      env.write(slot_addr(s, SlotSpi), spi);
      env.write(slot_addr(s, SlotExt), pick(0, 1));
    endtask

    function bit [31:0] lines_mask();
      bit [31:0] channel;
      channel = 32'(build.num_channels - 1);
      return {11'h0, 1'b1, channel[3:0], 3'b0, 1'b1, channel[3:0], 3'b0, 1'b1, channel[3:0]};
    endfunction

    static function string proto_list(proto_e protos[MaxSlots], int unsigned slots);
      string text;
      text = "";
      for (int s = 0; s < slots; s++) text = {text, " ", lvt_bist_env::proto_name(protos[s])};
      return text;
    endfunction

    // Every protocol appears over three configurations, OFF included
    task commit_protocols(int unsigned index, int unsigned rotation);
      proto_e protos[MaxSlots];
      proto_e all[6] = '{PROTO_UART, PROTO_SPI, PROTO_CAN, PROTO_I2C, PROTO_LIN, PROTO_OFF};
      for (int s = 0; s < build.num_slots; s++) begin
        protos[s] = all[(index * build.num_slots + s + rotation) % 6];
        write_slot(s, protos[s]);
      end
      env.arm();
      $display("clock %0d: slots committed as%s", env.clock, proto_list(protos, build.num_slots));
    endtask

    // The full TREE session of seed 34 has words over SeqSteps branches in
    // both builds (496 in the large build and 17 in the small one).
    localparam bit [31:0] OverrunSeed = 32'd34;

    function bit [31:0] draw_seed(int unsigned index);
      case (index)
        0: return 32'h1;
        1: return lvt_model_lfsr::constant(0);  // generator 0 starts from C(0)
        2: return 32'hFFFF_FFFF;
        default: return $urandom;
      endcase
    endfunction

    // SLOT sessions over several protocol sets, seeds and lengths
    task bist_slot();
      int unsigned lengths[4];
      int unsigned configs;
      int unsigned session;
      int unsigned rotation;
      configs = plusarg("CONFIGS", 3);
      session = 0;
      rotation = pick(0, 5);
      for (int unsigned index = 0; index < configs; index++) begin
        commit_protocols(index, rotation);
        lengths = '{1, pick(2, 300), pick(1000, 6000), (index == 0) ? 20000 : pick(4096, 8192)};
        foreach (lengths[k]) begin
          env.run_session(0, draw_seed(session), lengths[k]);
          session++;
        end
      end
      env.bist_report();
    endtask

    // TREE sessions, one of the full 65,536 words and others that end
    // inside a period. A SLOT session goes first, and its signatures must
    // survive every TREE session. The test fails when the model has no word
    // over SeqSteps branches in its sessions.
    task bist_tree();
      int unsigned lengths[$];
      bit [31:0] seeds[$];
      bit [31:0] overrun_seed;
      overrun_seed = plusarg("OVERRUN_SEED", OverrunSeed);
      commit_protocols(0, pick(0, 5));
      env.run_session(0, $urandom, pick(1000, 3000));
      lengths = '{BistLenMax, 1, 512, 513, pick(2, 511), pick(1026, 1535)};
      seeds = '{overrun_seed, draw_seed(1), draw_seed(2), draw_seed(0), $urandom, $urandom};
      if ($test$plusargs("SHORT")) begin
        lengths = '{513, pick(2, 511)};
        seeds = '{draw_seed(0), $urandom};
      end

      // one session to reproduce a mismatch
      if ($test$plusargs("TREE_LENGTH=")) begin
        lengths = '{plusarg("TREE_LENGTH", 1)};
        seeds = '{plusarg("TREE_SEED", 1)};
      end
      foreach (lengths[k]) env.run_session(1, seeds[k], lengths[k]);
      env.bist_report();
      if (lengths.size() == 6 && env.tree_overrun_words == 0)
        env.error("no TREE word over SeqSteps branches in the model for these seeds");
    endtask

    // REGISTERS
    task reset_values();
      bit [31:0] data;
      env.read(AddrBistCtrl, data);
      env.read(AddrBistCfg, data);
      env.read(AddrBistLen, data);
      env.read(AddrBistSeed, data);
      env.read(AddrBistStatus, data);
      for (int s = 0; s < MaxSlots; s++) env.read(AddrBistSigFe0 + 12'(4 * s), data);
      env.read(AddrBistSigRec, data);
    endtask

    task access_types();
      bit [31:0] data;
      bit [11:0] unmapped[6] = '{12'h074, 12'h078, 12'h07C, 12'h094, 12'h098, 12'h09C};

      // RW fields and reserved bits
      env.write(AddrBistCfg, 32'hFFFF_FFFF);
      env.read(AddrBistCfg, data);
      env.write(AddrBistCfg, 32'h0);
      env.write(AddrBistLen, 32'hFFFF_FFFF);
      env.read(AddrBistLen, data);
      env.write(AddrBistLen, 32'h1234_5678, 4'b0101);
      env.read(AddrBistLen, data);
      env.write(AddrBistSeed, 32'hA5A5_5A5A);
      env.write(AddrBistSeed, 32'h0102_0304, 4'b1010);
      env.read(AddrBistSeed, data);

      // RO and W1 registers ignore writes
      env.write(AddrBistStatus, 32'hFFFF_FFFF);
      env.read(AddrBistStatus, data);
      env.write(AddrBistSigRec, 32'hFFFF_FFFF);
      env.read(AddrBistSigRec, data);
      env.write(AddrBistSigFe0, 32'hFFFF_FFFF);
      env.read(AddrBistSigFe0, data);
      env.write(AddrBistCtrl, 32'h0);
      env.read(AddrBistCtrl, data);
      foreach (unmapped[i]) begin
        env.read(unmapped[i], data);
        env.write(unmapped[i], 32'hFFFF_FFFF);
      end

      // START refused for lengths 0 and above 65,536
      env.write(AddrBistLen, 0);
      env.start();
      env.write(AddrBistLen, BistLenMax + 1);
      env.start();
      env.write(AddrBistLen, BistLenMask);
      env.start();
      env.read(AddrBistStatus, data);
      if (env.refused_starts != 3) env.error("START with an illegal length was not refused");
    endtask

    // A refused commit leaves IRQ_STATUS.COMMIT_REFUSED pending, so that
    // irq_o is high whenever the session does not hold it low.
    task pending_interrupt();
      bit [31:0] data;
      env.write(AddrIrqEnable, 32'h7);
      env.write(slot_addr(0, SlotUart), 32'h3);
      env.refusal_expected = 1;
      env.write(AddrCtrl, CtrlArm);
      env.read(AddrError, data);
      if (!data[0]) env.error($sformatf("ERROR 0x%08h after a refused commit", data));
      env.write(AddrError, 32'h1);
      env.scoreboard.model.clear_errors(2'b01);
      env.write(slot_addr(0, SlotUart), 32'h8);
      env.run_clocks(3);
      if (!env.vif.irq) env.error("irq_o low with IRQ_STATUS.COMMIT_REFUSED pending and enabled");
    endtask

    task check_live(bit [31:0] expected[5], string when);
      bit [31:0] data;
      bit [11:0] addrs[5] = '{AddrLastTsLo, AddrLastTsHi, AddrLastInfo, AddrRearmTsLo, AddrRearmTsHi};
      foreach (addrs[i]) begin
        env.read(addrs[i], data);
        if (data != expected[i]) begin
          env.error($sformatf("0x%03h reads 0x%08h %s, 0x%08h during the session", addrs[i], data,
                              when, expected[i]));
        end
      end
    endtask

    // Register behaviour around a SLOT session started under traffic, then
    // normal triggering after a new ARM
    task bist_apb();
      lvt_config configuration;
      bit [31:0] data;
      bit [31:0] live[5];
      bit [31:0] trig_count;
      bit [31:0] error_addr;
      bit [11:0] addrs[5] = '{AddrLastTsLo, AddrLastTsHi, AddrLastInfo, AddrRearmTsLo, AddrRearmTsHi};
      record_t last;
      bit [31:0] info;
      longint unsigned matched;

      reset_values();
      access_types();
      pending_interrupt();

      // Triggers before the session. The session starts while the noise
      // generators still toggle the unused channels and the last frames may
      // still be on the lines.
      configuration = base.new_config(PROTO_UART, 0);
      configuration.finish();
      base.frequent_trigger(configuration, 2 * build.spc);
      env.run_config(configuration, plusarg("FRAMES", 100), 0);
      if (env.acq.since_reset == 0) $display("note: no record before the session");

      // session under traffic
      env.set_session(0, $urandom, plusarg("LENGTH", 20000));
      env.start();
      if (!env.session_open) env.error("START refused with a legal length and no session running");
      env.read(AddrStatus, data);
      env.read(AddrIrqStatus, data);
      if (data[1]) env.error($sformatf("IRQ_STATUS 0x%08h during a session", data));
      env.read(AddrTrigCount, trig_count);
      foreach (addrs[i]) env.read(addrs[i], live[i]);
      env.read(AddrErrorAddr, error_addr);

      // refused requests and shadow writes, with an illegal shadow that a
      // commit check would report
      env.write(slot_addr(0, SlotUart), 32'h3);
      env.start();
      env.write(AddrCtrl, CtrlArm);
      env.write(AddrCtrl, CtrlDisarm);
      env.write(AddrCtrl, CtrlArm | CtrlDisarm);
      env.read(AddrError, data);
      if (data[0]) env.error($sformatf("ERROR 0x%08h after ARM writes during a session", data));
      env.read_check(AddrErrorAddr, error_addr, "ERROR_ADDR after ARM writes during a session");
      env.write(slot_addr(0, SlotUart), 32'h8);
      env.read_check(slot_addr(0, SlotUart), 32'h8, "shadow write during a session");
      env.write(AddrBistSeed, $urandom);
      env.write(AddrBistLen, pick(1, BistLenMax));
      env.read(AddrBistStatus, data);
      env.read(AddrStatus, data);
      if (env.refused_ctrl != 3) env.error("ARM or DISARM during a session was not refused");
      if (!env.session_open) env.error("session ended before its register checks were done");

      env.wait_session();
      env.check_signatures();
      env.run_clocks(3);
      if (!env.vif.irq) env.error("irq_o low after the session with interrupts pending");
      env.read(AddrIrqStatus, data);
      if (data[2:1] != 2'b11) env.error($sformatf("IRQ_STATUS 0x%08h after the session", data));
      env.read_check(AddrTrigCount, trig_count, "TRIG_COUNT after the session");
      check_live(live, "after the session");
      if (env.acq.entries.size() > 0) begin
        last = env.acq.entries[$].record;
        info = '0;
        info[2:0] = last.state;
        info[6:4] = last.source;
        info[13:8] = last.field;
        info[31] = 1;
        if (live[0] != last.timestamp[31:0] || live[1] != 32'(last.timestamp[47:32]) ||
            live[2] != info)
          env.error($sformatf("LAST_* 0x%08h 0x%08h 0x%08h, last record ts %0d info 0x%08h",
                              live[0], live[1], live[2], last.timestamp, info));
      end
      env.after_session();
      env.write(AddrIrqStatus, 32'h7);
      env.run_clocks(3);
      if (env.vif.irq) env.error("irq_o high after every interrupt was cleared");

      // The rest of the stimulus plays out disarmed, then a new ARM
      env.drain();
      configuration = base.new_config(PROTO_UART, 0);
      configuration.finish();
      base.frequent_trigger(configuration, 2 * build.spc);
      matched = env.scoreboard.matched;
      env.run_config(configuration, plusarg("FRAMES", 200), 0);
      if (env.scoreboard.matched == matched) env.error("no record matched after the new ARM");
      $display("after the new ARM: %0d records matched", env.scoreboard.matched - matched);
      env.bist_report();
    endtask

    // RESET IN A SESSION
    typedef enum int unsigned {
      PlaceEarly,
      PlaceMiddle,  // word stream (SLOT) or configuration load (TREE)
      PlaceShift
    } place_e;

    static function string place_name(place_e place, bit tree);
      case (place)
        PlaceEarly: return "early";
        PlaceMiddle: return tree ? "configuration load" : "word stream";
        default: return "signature shift";
      endcase
    endfunction

    // Clock of the reset, counted from the START write. The duration is
    // measured on an earlier session of the same kind and length, and the
    // signatures take the last W clocks before it.
    function longint unsigned reset_offset(place_e place, bit tree, int unsigned length,
                                           longint unsigned duration, longint unsigned gap);
      int unsigned width;
      int unsigned load;
      longint unsigned drain;
      longint unsigned low;
      longint unsigned high;
      width = tree ? lvt_model_bist::RecordWidth : env.bist.fe_width();
      load  = env.bist.config_words();
      case (place)
        PlaceEarly: return pick(3, 24);
        PlaceShift: return duration - pick(width / 4, 3 * width / 4);
        default: begin
          if (!tree) return pick(length / 4, 3 * length / 4);

          // The gap before the second period holds the load of N words and
          // the drain, in an order that the specification leaves open, and
          // the gap before the first period may lack the drain. The window
          // below falls inside the load in every such case.
          drain = (gap > load) ? gap - load : 0;
          low = drain + 2;
          high = (load > drain + 2) ? load - drain - 2 : 0;
          if (high < low) begin
            $display("note: gap of %0d clocks leaves no safe window for %0d words, reset at its middle",
                     gap, load);
            low  = gap / 2;
            high = gap / 2;
          end
          return lvt_model_bist::PeriodWords + gap + 1 + pick(int'(low), int'(high));
        end
      endcase
    endfunction

    // The first access is posted while reset is still asserted, so that its
    // access phase completes in the first clock with pready_o high.
    task release_reset(bit write_first, output bit [31:0] seed);
      bit [11:0] reads[6] = '{
          AddrBistStatus, AddrBistLen, AddrBistSeed, AddrBistSigRec, AddrStatus, AddrIrqStatus
      };
      bit [31:0] values[6] = '{0, BistLenReset, 1, 0, 0, 0};
      int unsigned index;
      lvt_apb_req first;
      int unsigned bubble_percent;

      env.run_clocks(pick(1, 6));
      bubble_percent = env.driver.bubble_percent;
      env.driver.bubble_percent = 0;
      env.driver.bubbles_pending = 0;
      index = pick(0, 5);
      seed = 1;
      if (write_first) begin
        seed  = $urandom;
        first = env.post(1, AddrBistSeed, seed, 4'hF);
      end else begin
        first = env.post(0, reads[index], 0, 0);
      end
      env.vif.rst_ni = 1'b1;
      env.wait_out_of_reset();
      if (!first.done) env.error("first access did not complete in the first clock out of reset");
      if (env.vif.irq) env.error("irq_o high in the first clock out of reset");
      env.check_sample_ready();
      env.driver.bubble_percent = bubble_percent;
      while (!first.done) env.tick();
      if (first.slverr) env.error($sformatf("pslverr_o on the first access after reset (0x%03h)",
                                            first.addr));
      if (!write_first && first.rdata != values[index]) begin
        env.error($sformatf("first read after reset 0x%08h at 0x%03h, expected 0x%08h",
                            first.rdata, first.addr, values[index]));
      end
      if (env.scoreboard.words == 0 || env.scoreboard.accept_clock[0] != env.ready_clock) begin
        env.error($sformatf(
                  "first word after reset not accepted in clock %0d, the first with sample_ready_o",
                  env.ready_clock));
      end
    endtask

    task check_reset_values(bit [31:0] seed);
      bit [11:0] zero[$] = '{
          AddrBistCtrl,
          AddrBistCfg,
          AddrBistStatus,
          AddrBistSigRec,
          AddrStatus,
          AddrError,
          AddrErrorAddr,
          AddrIrqStatus,
          AddrIrqEnable,
          AddrTrigCount,
          AddrLastTsLo,
          AddrLastTsHi,
          AddrLastInfo,
          AddrRearmTsLo,
          AddrRearmTsHi
      };
      for (int s = 0; s < build.num_slots; s++) zero.push_back(AddrBistSigFe0 + 12'(4 * s));
      foreach (zero[i]) env.read_check(zero[i], 32'h0, "reset value");
      env.read_check(AddrBistLen, BistLenReset, "BIST_LEN reset value");
      env.read_check(AddrBistSeed, seed, "BIST_SEED after reset");
      env.read_back();
      if (env.vif.irq || env.vif.trigger) env.error("irq_o or trigger_o high after reset");
    endtask

    // A refused commit leaves ERROR, ERROR_ADDR and an enabled interrupt
    // pending for the reset to clear
    task refuse_commit();
      bit [31:0] uart;
      env.write(AddrIrqEnable, 32'h7);
      uart = env.image.regs[int'(slot_addr(0, SlotUart))];
      env.write(slot_addr(0, SlotUart), 32'h3);
      env.refusal_expected = 1;
      env.write(AddrCtrl, CtrlArm);
      env.write(slot_addr(0, SlotUart), uart);
      env.run_clocks(3);
      if (!env.vif.irq) env.error("irq_o low with IRQ_STATUS.COMMIT_REFUSED pending and enabled");
    endtask

    // A new ARM with UART or SPI traffic, every record checked
    task normal_run(int unsigned index);
      lvt_config configuration;
      longint unsigned matched;
      env.drain();
      configuration = base.new_config(base.alternate(index), 0);
      configuration.finish();
      base.frequent_trigger(configuration, pick(build.spc, 100));
      matched = env.scoreboard.matched;
      env.run_config(configuration, plusarg("FRAMES", 20), 0);
      env.drain();
      if (env.scoreboard.matched == matched) env.error("no record matched after the ARM");
      $display("clock %0d: %0d records matched after the ARM", env.clock,
               env.scoreboard.matched - matched);
    endtask

    // Reset asserted inside a SLOT session, or a TREE session with
    // +SESSION=1, at each place in an order drawn from the seed. Each reset
    // is followed by the reset checks, a traffic run and a 512-word
    // session of the same kind.
    task bist_reset();
      bit tree;
      int unsigned rotation;
      int unsigned length;
      int unsigned short_length;
      longint unsigned duration;
      longint unsigned duration_short;
      longint unsigned gap;
      longint unsigned offset;
      bit [31:0] seed;
      place_e places[$];

      tree = plusarg("SESSION", 0) != 0;
      rotation = pick(0, 5);
      places = '{PlaceEarly, PlaceMiddle, PlaceShift};
      places.shuffle();

      // Records before the first reset set TRIG_COUNT, LAST_* and REARM_*
      normal_run(places.size());

      // reference sessions
      env.write(AddrIrqEnable, IrqSelfTest);
      gap = 0;
      if (tree) begin
        short_length = pick(16, 800);
        length = lvt_model_bist::PeriodWords + short_length;
        env.run_session(1, $urandom, short_length);
        duration_short = env.session_duration();
        env.run_session(1, $urandom, length);
        duration = env.session_duration();
        if (duration > duration_short + lvt_model_bist::PeriodWords)
          gap = duration - duration_short - lvt_model_bist::PeriodWords;
        $display("TREE sessions of %0d and %0d words: %0d and %0d clocks, %0d clocks between periods",
                 short_length, length, duration_short, duration, gap);
      end else begin
        commit_protocols(0, rotation);
        length = pick(1000, 4000);
        env.run_session(0, $urandom, length);
        duration = env.session_duration();
        $display("SLOT session of %0d words: %0d clocks", length, duration);
      end

      if (duration <= length || (tree && gap == 0)) begin
        env.error("session length in clocks could not be measured, reset places are guesses");
        if (duration <= length) duration = length + 200;
      end

      // Registers that reset clears are given other values before the
      // session. A TREE run has a SLOT session first for the slot signatures.
      foreach (places[k]) begin
        commit_protocols(k + 1, rotation);
        if (tree) env.run_session(0, $urandom, pick(100, 400));
        refuse_commit();
        env.set_session(tree, $urandom, length);
        env.start();
        offset = reset_offset(places[k], tree, length, duration, gap);
        $display("clock %0d: reset planned in clock %0d of the session (%s)", env.clock, offset,
                 place_name(places[k], tree));
        env.reset_in_session(env.start_clock + offset);
        release_reset(k == 1, seed);
        check_reset_values(seed);
        normal_run(k);
        if (!tree) commit_protocols(k + 2, rotation);
        env.write(AddrIrqEnable, IrqSelfTest);
        env.run_session(tree, $urandom, lvt_model_bist::PeriodWords);
      end
      env.bist_report();
    endtask

    // SAMPLE PORT THROUGH A SESSION
    // A word is offered in every clock when START is written, so the driver
    // holds one through the whole session. The records after the next ARM
    // carry timestamps counted from accepted words only.
    task bist_ready();
      lvt_config configuration;
      int unsigned lengths[$];
      longint unsigned matched;
      lengths = '{1, pick(2, 40), pick(41, 400), 400, pick(1, 400), pick(1, 400)};
      foreach (lengths[k]) begin
        configuration = base.new_config(base.alternate(k), 0);
        configuration.finish();
        base.frequent_trigger(configuration, build.spc);
        configuration.bubble_percent = 0;
        base.arm_config(configuration);
        env.start_traffic(configuration, 1 << 20, 1);
        env.run_clocks(pick(200, 1500));
        env.set_session(k % 2 == 1, $urandom, lengths[k]);
        env.start();
        if (!env.session_open) begin
          env.error("START refused with a legal length and no session running");
          continue;
        end
        env.wait_session();
        env.check_signatures();
        env.after_session();

        // The traffic runs on from before the session, so a restarted slot
        // can wait for an idle gap or a chip select before its first record.
        matched = env.scoreboard.matched;
        env.arm();
        env.run_clocks(pick(2000, 4000));
        for (int wait_round = 0; wait_round < 40 && env.scoreboard.matched == matched; wait_round++)
          env.run_clocks(1000);
        env.drain();
        if (env.scoreboard.matched == matched)
          env.error($sformatf("no record matched after the session of %0d words", lengths[k]));
      end
      env.bist_report();
      if (env.port_offered == 0) env.error("no port word was offered during a session");
    endtask

    // RE-ARM IN FLIGHT AT A FLUSH
    // Slot 0 triggers on every SPI word with a time holdoff of 30 words, so
    // re-arms come often. An ARM, a DISARM or a START of one word is written
    // in clock u + offset, where u is the clock that accepts the word after
    // the re-arm word. The re-arm is due in clock u + 11, so every offset
    // below 11 drops it, and REARM_TS read after the write keeps its old value.
    // Every trial starts from reset, so that a fault in one cannot move the
    // timestamps of the next.
    typedef enum int unsigned {
      FlushArm,
      FlushDisarm,
      FlushStart
    } flush_e;

    static function string flush_name(flush_e kind);
      case (kind)
        FlushStart: return "START";
        FlushArm: return "ARM";
        default: return "DISARM";
      endcase
    endfunction

    task place_flush(flush_e kind, int unsigned offset, ref int unsigned placed);
      longint unsigned limit;
      longint unsigned u;
      lvt_apb_req write;
      bit [31:0] data;
      string name;
      name = flush_name(kind);

      // a re-arm after at least one other, whose next word is accepted in this clock
      limit = env.clock + 50000;
      do env.tick();
      while (env.clock < limit && (env.scoreboard.rearms_seen < 2 ||
                                   env.scoreboard.rearm_queue.size() == 0 ||
                                   env.scoreboard.rearm_queue[$].due != env.clock + RecordDelay));
      if (env.clock >= limit) begin
        env.error($sformatf("%s at u + %0d: no re-arm within 50,000 clocks", name, offset));
        return;
      end
      u = env.clock;

      while (env.clock + 2 < u + offset) env.tick();
      case (kind)
        FlushStart: write = env.post(1, AddrBistCtrl, 32'h1, 4'hF);
        FlushArm: write = env.post(1, AddrCtrl, CtrlArm, 4'hF);
        default: write = env.post(1, AddrCtrl, CtrlDisarm, 4'hF);
      endcase
      while (!write.done) env.tick();
      if (write.clock != u + offset) begin
        env.error($sformatf("%s written in clock %0d, planned for u + %0d = %0d", name,
                            write.clock, offset, u + offset));
        return;
      end
      if ((offset < RecordDelay) != (env.scoreboard.rearm_dropped &&
                                     env.scoreboard.rearm_flushed.due == u + RecordDelay &&
                                     env.scoreboard.rearm_flushed.flush_clock == write.clock)) begin
        env.error($sformatf("%s at u + %0d: the model %s the re-arm due in clock u + 11", name,
                            offset, (offset < RecordDelay) ? "kept" : "dropped"));
      end
      placed++;

      if (kind == FlushStart) begin
        if (!env.session_open) begin
          env.error("START refused with a legal length and no session running");
          return;
        end
        env.wait_session();
        env.check_signatures();
        env.after_session();
      end
      env.read(AddrRearmTsLo, data);
      env.read(AddrRearmTsHi, data);
      $display("clock %0d: %s in clock u + %0d = %0d, re-arm due in clock %0d %s, REARM_TS %s",
               env.clock, name, offset, write.clock, u + RecordDelay,
               (offset < RecordDelay) ? "dropped" : "kept", env.scoreboard.rearm_story());
    endtask

    task flush_rearm();
      lvt_config configuration;
      lvt_slot_setup setup;
      int unsigned placed[3][12];
      int unsigned first;

      configuration = base.new_config(PROTO_SPI, 0);
      setup = configuration.slots[0];
      setup.half_min = 4;
      setup.half_max = pick(4, 8);
      setup.word_bits = pick(4, 8);
      setup.min_gap_percent = 100;
      setup.error_percent = 0;
      setup.drop_percent = 0;
      setup.glitch_percent = 0;
      configuration.finish();
      base.frequent_trigger(configuration, 30 * build.spc);
      base.only_trigger(configuration);
      configuration.bubble_percent = 0;

      for (int unsigned kind = 0; kind < 3; kind++) begin
        first = (kind == FlushStart) ? 8 : 9;
        for (int unsigned offset = first; offset <= 11; offset++) begin
          repeat (plusarg("TRIALS", 3)) begin
            env.reset_dut(4);
            base.arm_config(configuration);
            env.apb.idle_percent = 0;
            env.start_traffic(configuration, 1 << 20, 1);
            if (kind == FlushStart) begin
              env.write(AddrBistLen, 1);
              env.write(AddrBistCfg, 32'(pick(0, 1)));
            end
            place_flush(flush_e'(kind), offset, placed[kind][offset]);
          end
          if (placed[kind][offset] == 0)
            env.error($sformatf("%s never placed at u + %0d", flush_name(flush_e'(kind)), offset));
        end
      end
      env.drain();
      $display("re-arms dropped by a flush: %0d", env.scoreboard.rearms_flushed);
      env.bist_report();
    endtask

    task run(string name, output bit found);
      found = 1;
      case (name)
        "bist_slot": bist_slot();
        "bist_tree": bist_tree();
        "bist_apb": bist_apb();
        "bist_reset": bist_reset();
        "bist_ready": bist_ready();
        "flush_rearm": flush_rearm();
        default: found = 0;
      endcase
    endtask
  endclass
