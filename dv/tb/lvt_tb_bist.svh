  // SELF-TEST REGISTERS
  localparam bit [11:0] AddrBistCtrl = 12'h060;
  localparam bit [11:0] AddrBistCfg = 12'h064;
  localparam bit [11:0] AddrBistLen = 12'h068;
  localparam bit [11:0] AddrBistSeed = 12'h06C;
  localparam bit [11:0] AddrBistStatus = 12'h070;
  localparam bit [11:0] AddrBistSigFe0 = 12'h080;
  localparam bit [11:0] AddrBistSigRec = 12'h090;
  localparam bit [11:0] BistBlockFirst = 12'h060;
  localparam bit [11:0] BistBlockLast = 12'h09C;

  localparam bit [31:0] BistLenReset = 32'h0001_0000;
  localparam bit [31:0] BistLenMask = 32'h0001_FFFF;
  localparam int unsigned BistLenMax = 65536;
  localparam bit [31:0] StatusSelfTest = 32'h0000_1000;
  localparam bit [31:0] IrqSelfTest = 32'h2;

  // ENVIRONMENT WITH SELF-TEST SESSIONS
  class lvt_bist_env extends lvt_env;
    lvt_model_bist bist;

    // register state as software sees it
    bit [31:0] bist_cfg;
    bit [31:0] bist_len;
    bit [31:0] bist_seed;
    bit busy;
    bit done;
    bit last_session;
    bit [31:0] sig_fe[MaxSlots];
    bit [31:0] sig_rec;

    // running session
    bit session_open;
    bit session_tree;
    bit [31:0] session_seed;
    int unsigned session_length;
    longint unsigned start_clock;
    longint unsigned busy_clock;  // last BIST_STATUS read with BUSY
    longint unsigned end_clock;  // BIST_STATUS read that first showed the end
    longint unsigned earliest_end;  // no session of this length ends before this clock
    longint unsigned ready_rise;  // first clock of the session with sample_ready_o high
    bit ready_reported;
    longint unsigned irq_high[$];
    longint unsigned irq_rise;  // first clock with irq_o high since the last START
    bit status_noted;

    // counts
    longint unsigned sessions;
    longint unsigned session_clocks;
    longint unsigned port_offered;
    longint unsigned port_accepted;
    longint unsigned refused_starts;
    longint unsigned refused_ctrl;
    int unsigned signature_errors;
    longint unsigned tree_overrun_words;  // model words with record bit 27 over every TREE session
    bit refusal_expected;  // the next ARM must be refused by the commit checks
    int unsigned bisect[$];  // slots to narrow down after a mismatch
    bit bisect_tree;

    function new(virtual lvt_tb_if vif, lvt_build_t build, longint unsigned max_clocks);
      super.new(vif, build, max_clocks);
      bist = new(build);
      bist.compact_lanes = $test$plusargs("BIST_COMPACT_LANES");
      bist.occurrence_with_reference_only = $test$plusargs("BIST_REFERENCE_OCCURRENCE");
      bist_reset();
    endfunction

    function void bist_reset();
      bist_cfg = 0;
      bist_len = BistLenReset;
      bist_seed = 1;
      busy = 0;
      done = 0;
      last_session = 0;
      foreach (sig_fe[s]) sig_fe[s] = 0;
      sig_rec = 0;
      session_open = 0;
    endfunction

    virtual function void enter_reset();
      super.enter_reset();
      bist_reset();
    endfunction

    // SESSION CLOCKS
    // The sample driver keeps offering its words through a session and holds
    // each one until sample_ready_o takes it, so no port word is lost.
    virtual function void observe();
      note_irq();
      if (!session_open || clock == start_clock) begin
        if (clock != end_clock) super.observe();
        return;
      end
      session_clocks++;
      if (vif.sample_valid) port_offered++;
      if (vif.sample_valid && vif.sample_ready) port_accepted++;
      if (vif.irq && clock >= start_clock + 2) irq_high.push_back(clock);
      if (vif.trigger) error("trigger_o during a self-test session");
      session_ready();
    endfunction

    // sample_ready_o is low from the clock after the START write until the
    // session ends. The end is only bounded from the ports: no earlier than
    // the session's words and its signature shift, no later than the first
    // BIST_STATUS read without BUSY or the first clock with irq_o high.
    function void session_ready();
      if (vif.sample_ready && ready_rise == 0) begin
        ready_rise = clock;
        if (clock <= earliest_end) begin
          error($sformatf(
                "sample_ready_o high in clock %0d of a session of %0d words started in clock %0d, which cannot end before clock %0d",
                clock, session_length, start_clock, earliest_end));
          ready_reported = 1;
        end
      end else if (!vif.sample_ready && ready_rise != 0 && !ready_reported) begin
        error($sformatf("sample_ready_o low in clock %0d after it rose in clock %0d of a session",
                        clock, ready_rise));
        ready_reported = 1;
      end
      if (vif.irq && clock >= start_clock + 2 && !vif.sample_ready && !ready_reported) begin
        error($sformatf("sample_ready_o low in clock %0d with irq_o high after the session",
                        clock));
        ready_reported = 1;
      end
    endfunction

    // irq_o is registered, so an interrupt pending at START can still show
    // in the clock after it
    function void note_irq();
      if (!in_reset && vif.irq && irq_rise == 0 && clock >= start_clock + 2) irq_rise = clock;
    endfunction

    // APB COMPLETION
    function bit bist_address(bit [11:0] word);
      return word >= BistBlockFirst && word <= BistBlockLast;
    endfunction

    function void expect_error(lvt_apb_req req, bit expected, string what);
      if (req.slverr != expected) begin
        error($sformatf("pslverr_o %0d for %s 0x%03h (%s, data 0x%08h), expected %0d",
                        req.slverr, req.write ? "write" : "read", req.addr, what, req.data,
                        expected));
      end
    endfunction

    function void expect_data(lvt_apb_req req, bit [31:0] expected, string what);
      if (req.rdata != expected) begin
        error($sformatf("%s: read 0x%08h at 0x%03h, expected 0x%08h", what, req.rdata, req.addr,
                        expected));
      end
    endfunction

    static function bit [31:0] strobed(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                                       bit [31:0] mask);
      bit [31:0] keep;
      keep = '0;
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) keep[8*b+:8] = 8'hFF;
      end
      keep &= mask;
      return (old & ~keep) | (data & keep);
    endfunction

    virtual function void complete(lvt_apb_req req);
      bit [11:0] word;
      word = {req.addr[11:2], 2'b00};
      if (session_open && word == AddrStatus && !req.write) begin
        status_in_session(req);
      end else if (session_open && word == AddrCtrl && req.write) begin
        ctrl_in_session(req);
      end else if (refusal_expected && word == AddrCtrl && req.write && req.strb[0] &&
                   req.data == CtrlArm) begin
        refused_commit(req);
      end else if (bist_address(word)) begin
        complete_bist(req, word);
      end else begin
        super.complete(req);
      end
      if (verbose && word == AddrCtrl && req.write) begin
        $display("clock %0d: CTRL write 0x%0h, pslverr_o %0d, %0d commits, last refused at 0x%03h",
                 req.clock, req.data, req.slverr, commits, scoreboard.model.last_error_addr());
        if (scoreboard.model.last_error_addr() != 0) begin
          $display("  image at the refused address: 0x%08h",
                   image.regs[int'(scoreboard.model.last_error_addr())]);
        end
      end
    endfunction

    // STATUS reads SELF_TEST with every slot out of RUN. The arm state and
    // the sequencer state of a session are not stated, so they are shown once
    // and not compared.
    function void status_in_session(lvt_apb_req req);
      expect_error(req, 0, "STATUS");
      if ((req.rdata & 32'hFFFF_FF00) != StatusSelfTest) begin
        error($sformatf(
              "STATUS 0x%08h in clock %0d of a session started in clock %0d, expected SELF_TEST alone in [31:8]",
              req.rdata, req.clock, start_clock));
      end
      if (!status_noted) begin
        $display("clock %0d: STATUS 0x%08h during a session", req.clock, req.rdata);
        status_noted = 1;
      end
    endfunction

    // ARM and DISARM are refused during a session and change nothing
    function void ctrl_in_session(lvt_apb_req req);
      bit refused;
      refused = req.strb[0] && (req.data[0] || req.data[1]);
      expect_error(req, refused, "CTRL during a session");
      if (refused) refused_ctrl++;
    endfunction

    function void refused_commit(lvt_apb_req req);
      bit [11:0] err_addr;
      refusal_expected = 0;
      expect_error(req, 0, "CTRL ARM with an illegal field");
      if (scoreboard.commit(req.clock, image, err_addr))
        error("model accepted a commit that the test made illegal");
    endfunction

    function void complete_bist(lvt_apb_req req, bit [11:0] word);
      int unsigned slot;
      case (word)
        AddrBistCtrl: begin
          if (!req.write) begin
            expect_error(req, 0, "BIST_CTRL");
            expect_data(req, 0, "BIST_CTRL reads 0");
          end else if (req.data[0]) begin
            start_request(req);
          end else begin
            expect_error(req, 0, "BIST_CTRL");
          end
        end
        AddrBistCfg: begin
          expect_error(req, 0, "BIST_CFG");
          if (req.write) bist_cfg = strobed(bist_cfg, req.data, req.strb, 32'h1);
          else expect_data(req, bist_cfg, "BIST_CFG");
        end
        AddrBistLen: begin
          expect_error(req, 0, "BIST_LEN");
          if (req.write) bist_len = strobed(bist_len, req.data, req.strb, BistLenMask);
          else expect_data(req, bist_len, "BIST_LEN");
        end
        AddrBistSeed: begin
          expect_error(req, 0, "BIST_SEED");
          if (req.write) bist_seed = strobed(bist_seed, req.data, req.strb, 32'hFFFF_FFFF);
          else expect_data(req, bist_seed, "BIST_SEED");
        end
        AddrBistStatus: begin
          expect_error(req, 0, "BIST_STATUS");
          if (!req.write) bist_status(req);
        end
        AddrBistSigRec: begin
          expect_error(req, 0, "BIST_SIG_REC");
          if (!req.write) expect_data(req, sig_rec, "BIST_SIG_REC");
        end
        default: begin
          if (word >= AddrBistSigFe0 && word < AddrBistSigRec) begin
            // Signature registers of absent slots read 0. The specification
            // does not say whether they also answer pslverr_o, so either is
            // taken.
            slot = (word - AddrBistSigFe0) / 4;
            if (slot < build.num_slots) begin
              expect_error(req, 0, "BIST_SIG_FE");
              if (!req.write) begin
                expect_data(req, sig_fe[slot], $sformatf("BIST_SIG_FE%0d", slot));
              end
            end else if (!req.write) begin
              expect_data(req, 0, $sformatf("BIST_SIG_FE%0d of an absent slot", slot));
            end
          end else begin
            expect_error(req, 1, "unmapped self-test address");
          end
        end
      endcase
    endfunction

    // START in clock w
    function void start_request(lvt_apb_req req);
      bit refuse;
      refuse = busy || bist_len == 0 || bist_len > BistLenMax;
      expect_error(req, refuse, "BIST_CTRL.START");
      if (refuse) begin
        refused_starts++;
        return;
      end
      if (req.slverr) return;

      busy = 1;
      done = 0;
      last_session = bist_cfg[0];
      session_open = 1;
      session_tree = bist_cfg[0];
      session_seed = bist_seed;
      session_length = bist_len;
      start_clock = req.clock;
      busy_clock = req.clock;
      earliest_end = req.clock + session_length +
          (session_tree ? lvt_model_bist::RecordWidth : bist.fe_width());
      ready_rise = 0;
      ready_reported = 0;
      irq_high.delete();
      irq_rise = 0;
      status_noted = 0;
      sessions++;

      scoreboard.self_test_start(req.clock);

      if (session_tree) bist.tree_session(session_seed, session_length);
      else bist.slot_session(scoreboard.model.cfg, session_seed, session_length);
      if (verbose) begin
        $display("clock %0d: %s session, seed 0x%08h, %0d words", clock,
                 session_tree ? "TREE" : "SLOT", session_seed, session_length);
      end
    endfunction

    function void bist_status(lvt_apb_req req);
      bit [31:0] expected;
      if (session_open && req.rdata[0] && ready_rise != 0 && !ready_reported) begin
        error($sformatf(
              "sample_ready_o high from clock %0d of a session that BIST_STATUS shows BUSY in clock %0d",
              ready_rise, req.clock));
        ready_reported = 1;
      end
      // A read is handled before the clock's own observation, so the port is
      // read here as well as the rise that observation recorded.
      if (session_open && !req.rdata[0] && !vif.sample_ready
          && (ready_rise == 0 || ready_rise > req.clock) && !ready_reported) begin
        error($sformatf("sample_ready_o low in clock %0d, in which BIST_STATUS reads BUSY 0",
                        req.clock));
        ready_reported = 1;
      end
      if (session_open && !req.rdata[0]) begin
        session_open = 0;
        busy = 0;
        done = 1;
        end_clock = req.clock;
        $display("clock %0d: %s session of %0d words started in clock %0d, sample_ready_o %s, BIST_STATUS without BUSY from START + %0d",
                 req.clock, session_tree ? "TREE" : "SLOT", session_length, start_clock,
                 (ready_rise != 0) ? $sformatf("high from START + %0d", ready_rise - start_clock) :
                 "still low", req.clock - start_clock);
        foreach (irq_high[i]) begin
          if (irq_high[i] <= busy_clock) begin
            error($sformatf("irq_o high in clock %0d of a session", irq_high[i]));
            break;
          end
        end
        if (session_tree) begin
          sig_rec = bist.sig_rec;
        end else begin
          for (int s = 0; s < build.num_slots; s++) sig_fe[s] = bist.sig_fe[s];
        end
      end else if (session_open) begin
        busy_clock = req.clock;
      end
      expected = {29'b0, last_session, done, busy};
      if (req.rdata != expected) begin
        error($sformatf("BIST_STATUS 0x%08h in clock %0d, expected 0x%08h", req.rdata, req.clock,
                        expected));
      end
    endfunction

    // SESSIONS
    task set_session(bit tree, bit [31:0] seed, int unsigned length);
      write(AddrBistCfg, 32'(tree));
      write(AddrBistLen, length);
      write(AddrBistSeed, seed);
    endtask

    task start();
      write(AddrBistCtrl, 32'h1);
    endtask

    // Polls BIST_STATUS until the session ends
    task wait_session();
      bit [31:0] data;
      longint unsigned limit;
      limit = clock + 4 * longint'(session_length) + 200_000;
      while (session_open) begin
        run_clocks(pick(1, 200));
        read(AddrBistStatus, data);
        if (session_open && clock > limit) begin
          error($sformatf("self-test session without an end after %0d clocks",
                          clock - start_clock));
          session_open = 0;
        end
      end
    endtask

    task check_signatures();
      bit [31:0] data;
      bit [31:0] compact[MaxSlots];
      string name;
      name = $sformatf("%s session, seed 0x%08h, %0d words", session_tree ? "TREE" : "SLOT",
                       session_seed, session_length);
      if (session_tree) begin
        read(AddrBistSigRec, data);
        $display("%s: record signature 0x%08h, model 0x%08h (%0d periods, %0d triggers, %0d re-arms, %0d overrun words, %0d comparator events, %0d reference instances), ended by clock %0d",
                 name, data, bist.sig_rec, bist.tree_periods, bist.tree_triggers,
                 bist.tree_rearms, bist.tree_overruns, bist.tree_events, bist.tree_references,
                 end_clock - start_clock);
        $display("  observation: %0d words with a nonzero fold, %0d steps, %0d valid first-branch entries, %0d words with counter, timer or holdoff values, %0d comparators LIVE at a word end",
                 bist.tree_fold_words, bist.tree_steps, bist.tree_table_entries,
                 bist.tree_held_words, bist.tree_live_ends);
        if (bist.tree_overruns > 0)
          $display("  first overrun word is word %0d of the session", bist.tree_first_overrun);
        tree_overrun_words += bist.tree_overruns;
        if (data != bist.sig_rec) begin
          signature_mismatch(name, "record", data, bist.sig_rec);
          occurrence_check(data);
          if ($test$plusargs("BISECT")) bisect_tree = 1;
        end
        for (int s = 0; s < build.num_slots; s++) read(AddrBistSigFe0 + 12'(4 * s), data);
      end else begin
        for (int s = 0; s < build.num_slots; s++) begin
          read(AddrBistSigFe0 + 12'(4 * s), data);
          $display("%s: slot %0d (%s) signature 0x%08h, model 0x%08h (%0d lanes, %0d markers), ended by clock %0d",
                   name, s, proto_name(scoreboard.model.cfg.proto[s]), data, bist.sig_fe[s],
                   bist.slot_lanes[s], bist.slot_markers[s], end_clock - start_clock);
          if (data != bist.sig_fe[s]) begin
            signature_mismatch(name, $sformatf("slot %0d", s), data, bist.sig_fe[s]);
            compact_check(s, data);
            if ($test$plusargs("BISECT")) bisect.push_back(s);
          end
        end
        if (bist.unplaced_lanes > 0) begin
          $display("  %0d model lanes beyond DECISION_LANES or from one decision twice",
                   bist.unplaced_lanes);
        end
        read(AddrBistSigRec, data);
      end
    endtask

    function void signature_mismatch(string name, string which, bit [31:0] seen,
                                     bit [31:0] expected);
      signature_errors++;
      error($sformatf("%s: %s signature 0x%08h, model 0x%08h", name, which, seen, expected));
    endfunction

    // With +BISECT, a slot mismatch is narrowed to the first word whose
    // field-event vector differs, by shorter sessions of the same seed, and
    // the model's last words are printed.
    task bisect_slot(int unsigned slot, bit [31:0] seed, int unsigned length);
      int unsigned good;
      int unsigned bad;
      int unsigned middle;
      bit [31:0] data;
      lvt_model_bist probe;
      lvt_model_cfg cfg;
      good = 0;
      bad = length;
      probe = new(build);
      cfg = scoreboard.model.cfg;
      while (bad - good > 1) begin
        middle = (good + bad) / 2;
        set_session(0, seed, middle);
        start();
        wait_session();
        read(AddrBistSigFe0 + 12'(4 * slot), data);
        probe.slot_session(cfg, seed, middle);
        if (data == probe.sig_fe[slot]) good = middle;
        else bad = middle;
      end
      $display("slot %0d: first differing field-event word is word %0d of the session", slot,
               bad - 1);
      $display("slot %0d: proto %0d period %0d/256 sample point %0d/256 sjw %0d uart %0d/%0d/%0d spi %0d msb %0d cpol %0d cpha %0d cs high %0d lin enhanced %0d",
               slot, cfg.proto[slot], cfg.period_fixed[slot], cfg.sample_point_fixed[slot],
               cfg.sjw[slot], cfg.uart_data_bits[slot], cfg.uart_parity[slot],
               cfg.uart_stop2[slot], cfg.spi_word_bits[slot], cfg.spi_msb_first[slot],
               cfg.spi_cpol[slot], cfg.spi_cpha[slot], cfg.spi_cs_high[slot],
               cfg.lin_enhanced[slot]);
      probe.debug_slot = slot;
      probe.debug_from = (bad > 6) ? bad - 6 : 0;
      probe.debug_to = bad - 1;
      probe.slot_session(cfg, seed, bad);
    endtask

    // With +BISECT, a record mismatch is narrowed to the first word whose
    // record vector differs, by shorter sessions of the same seed.
    task bisect_record(bit [31:0] seed, int unsigned length);
      int unsigned good;
      int unsigned bad;
      int unsigned middle;
      bit [31:0] data;
      lvt_model_bist probe;
      good = 0;
      bad  = length;
      probe = new(build);
      while (bad - good > 1) begin
        middle = (good + bad) / 2;
        set_session(1, seed, middle);
        start();
        wait_session();
        read(AddrBistSigRec, data);
        probe.tree_session(seed, middle);
        if (data == probe.sig_rec) good = middle;
        else bad = middle;
      end
      $display("record: first differing word is word %0d of the session (period %0d, word %0d of it)",
               bad - 1, (bad - 1) / lvt_model_bist::PeriodWords,
               (bad - 1) % lvt_model_bist::PeriodWords);
    endtask

    // On a record mismatch, tells whether the design takes the occurrence
    // from Q[5] only for instances with a reference
    function void occurrence_check(bit [31:0] seen);
      lvt_model_bist other;
      other = new(build);
      other.occurrence_with_reference_only = !bist.occurrence_with_reference_only;
      other.tree_session(session_seed, session_length);
      $display("  with the Q[5] occurrence %s: model 0x%08h%s",
               other.occurrence_with_reference_only ? "for reference instances only" :
               "for every instance", other.sig_rec,
               (other.sig_rec == seen) ? ", matches the design" : "");
    endfunction

    // On a mismatch, tells whether the design packs used lanes from lane 0
    function void compact_check(int unsigned slot, bit [31:0] seen);
      lvt_model_bist other;
      other = new(build);
      other.compact_lanes = !bist.compact_lanes;
      other.slot_session(scoreboard.model.cfg, session_seed, session_length);
      $display("  slot %0d with lanes %s: model 0x%08h%s", slot,
               other.compact_lanes ? "packed from lane 0" : "placed by decision",
               other.sig_fe[slot], (other.sig_fe[slot] == seen) ? ", matches the design" : "");
    endfunction

    static function string proto_name(int unsigned proto);
      case (proto)
        PROTO_UART: return "UART";
        PROTO_LIN: return "LIN";
        PROTO_CAN: return "CAN";
        PROTO_SPI: return "SPI";
        PROTO_I2C: return "I2C";
        default: return "OFF";
      endcase
    endfunction

    // One session from the register writes to the signature reads
    task run_session(bit tree, bit [31:0] seed, int unsigned length);
      set_session(tree, seed, length);
      start();
      if (!session_open) begin
        error("START refused with a legal length and no session running");
        return;
      end
      wait_session();
      check_signatures();
      after_session();
      foreach (bisect[i]) bisect_slot(bisect[i], seed, length);
      bisect.delete();
      if (bisect_tree) begin
        bisect_tree = 0;
        bisect_record(seed, length);
      end
    endtask

    // Clocks from the START write to the first clock with irq_o high, which
    // the caller enables for SELF_TEST. The session is then done one or two
    // clocks earlier.
    function longint unsigned session_duration();
      if (irq_rise == 0) begin
        error("irq_o did not rise after the session, so its length is unknown");
        return 0;
      end
      return irq_rise - start_clock;
    endfunction

    // RESET IN A SESSION
    // A BIST_STATUS read completes in clock at_clock and must still show
    // BUSY, with irq_o still low, and rst_ni falls right after that clock.
    task reset_in_session(longint unsigned at_clock);
      lvt_apb_req status;
      if (!session_open || clock + 2 > at_clock) begin
        error($sformatf("reset in clock %0d asked for in clock %0d, session open %0d", at_clock,
                        clock, session_open));
        at_clock = clock + 2;
      end
      while (clock + 2 < at_clock) tick();
      status = post(0, AddrBistStatus, 0, 0);
      tick();
      reset_request = 1;
      tick();
      if (!status.done || !status.rdata[0] || irq_rise != 0) begin
        error($sformatf("session over or irq_o high before its reset in clock %0d (BIST_STATUS 0x%08h, irq_o rose in clock %0d)",
                        at_clock, status.rdata, irq_rise));
      end
      $display("clock %0d: reset asserted in clock %0d of a %s session of %0d words", clock,
               clock - start_clock, session_tree ? "TREE" : "SLOT", session_length);
    endtask

    // The engine is DISARMED with every slot IDLE, and software clears the
    // self-test interrupt.
    task after_session();
      bit [31:0] data;
      read(AddrStatus, data);
      if (data != 0) error($sformatf("STATUS 0x%08h after a session, expected 0", data));
      read(AddrIrqStatus, data);
      if (!data[1]) error($sformatf("IRQ_STATUS 0x%08h after a session, SELF_TEST not set", data));
      write(AddrIrqStatus, IrqSelfTest);
      read(AddrIrqStatus, data);
      if (data[1]) error("IRQ_STATUS.SELF_TEST still set after its W1C");
      read(AddrError, data);
      if (data[1] != scoreboard.model.overrun_seen()) begin
        // A session's sequencer steps are not said to reach ERROR.OVERRUN
        $display("clock %0d: ERROR 0x%08h after a session, model OVERRUN %0d; cleared", clock,
                 data, scoreboard.model.overrun_seen());
        write(AddrError, 32'h2);
        scoreboard.model.clear_errors(2'b10);
      end
    endtask

    function void bist_report();
      $display(
          "self-test: %0d sessions, %0d signature mismatches, %0d session clocks, %0d with a port word offered and %0d with one taken, %0d refused STARTs, %0d refused CTRL writes, %0d TREE words over %0d branches",
          sessions, signature_errors, session_clocks, port_offered, port_accepted, refused_starts,
          refused_ctrl, tree_overrun_words, SeqSteps);
    endfunction
  endclass
