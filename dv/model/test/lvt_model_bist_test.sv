module lvt_model_bist_test;

  import lvt_pkg::*;
  import lvt_model_pkg::*;

  class lvt_model_bist_cases;

    lvt_build_t large_build = '{16, 16, 4, 8, 4, 2, 8, 3};
    lvt_build_t small_build = '{4, 8, 2, 4, 2, 1, 4, 2};

    int unsigned passed = 0;
    int unsigned failed = 0;

    function automatic void check(string name, bit ok);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s", name);
      end
    endfunction

    // GENERATORS
    // Words of seed 1 from the reference script
    function automatic void lfsr_words();
      bit [31:0] expected[4][4] = '{
          '{32'h9e3779b8, 32'h64137c16, 32'h3f899ef5, 32'h3ccc02eb},
          '{32'h1715609c, 32'ha79821f4, 32'h9ecfb7fc, 32'h2a48c1b0},
          '{32'h8ff34780, 32'h548588aa, 32'hbc981840, 32'h6f450976},
          '{32'h2e2ac13b, 32'hd1210537, 32'h8c581f12, 32'h99d515df}
      };
      int unsigned index[4] = '{0, 4, 8, 9};
      lvt_model_lfsr generator;
      bit ok;

      foreach (index[g]) begin
        generator = new(1, index[g]);
        ok = 1;
        for (int w = 0; w < 4; w++) begin
          if (generator.next() != expected[g][w]) ok = 0;
        end
        check($sformatf("lfsr seed 1 generator %0d", index[g]), ok);
      end

      generator = new(32'h9E37_79B9, 0);
      check("lfsr zero start takes C(i)", generator.state == 32'h9E37_79B9);
      check("lfsr constant of generator 9", lvt_model_lfsr::constant(9) == 32'h2E2A_C13A);
      check("lfsr constant of generator 7", lvt_model_lfsr::constant(7) == 32'hF1BB_CDC8);
    endfunction

    // A maximal-length step never reaches 0 and returns after 2^32 - 1 steps,
    // which is too long here, so the check covers the inverse instead.
    function automatic void lfsr_nonzero();
      bit [31:0] value;
      bit ok;
      value = 1;
      ok = 1;
      for (int k = 0; k < 100000; k++) begin
        value = lvt_model_lfsr::step(value);
        if (value == 0) ok = 0;
      end
      check("lfsr stays nonzero", ok);
    endfunction

    // COMPRESSORS
    function automatic void misr_known();
      lvt_model_misr misr;
      bit [lvt_model_misr::MaxWidth-1:0] vector;

      misr = new(96);
      for (int k = 1; k <= 8; k++) begin
        vector = (96'(k) * 96'h1234_5678_9ABC_DEF0_1234_5) & ((96'h1 << 85) - 1);
        misr.take(vector);
      end
      check("record misr state", misr.state[95:0] == 96'h0015_d0e6_3d6a_660d_3a15_d3fe);
      check("record signature", misr.signature() == 32'h624d_90b1);

      misr = new(98);
      for (int k = 1; k <= 5; k++) begin
        vector = '0;
        vector[97] = 1;
        vector[40+:8] = 8'(k);
        vector[7:0] = 8'(k);
        misr.take(vector);
      end
      check("fe misr 98 state", misr.state[97:0] == 98'h2_0000_0000_0000_0100_0000_0098);
      check("fe misr 98 signature", misr.signature() == 32'h32d9_883f);

      misr = new(134);
      for (int k = 1; k <= 5; k++) begin
        vector = '0;
        vector[133] = 1;
        vector[70+:8] = 8'(k);
        vector[7:0] = 8'(k);
        misr.take(vector);
      end
      check("fe misr 134 state",
            misr.state[133:0] == 134'h20_0000_0000_0000_0040_0000_0000_0000_0098);
      check("fe misr 134 signature", misr.signature() == 32'h6f9c_9ec5);
    endfunction

    function automatic void widths();
      lvt_model_bist bist;
      bist = new(large_build);
      check("fe width large", bist.fe_width() == 134);
      check("configuration words large", bist.config_words() == 95);
      bist = new(small_build);
      check("fe width small", bist.fe_width() == 98);
      check("configuration words small", bist.config_words() == 48);
    endfunction

    // FIELD GENERATOR
    // Lanes in position order inside their spacing, markers on the grid,
    // and every instance with its weights in arrival order
    function automatic void field_generator(lvt_build_t build);
      lvt_model_bist bist;
      lvt_model_lfsr generator;
      fe_lane_t lanes[$];
      fe_marker_t markers[$];
      bit ok;
      int last_pos;
      int unsigned expect_weight;
      bit open;
      int unsigned instances;
      int unsigned errors;
      bit [31:0] words[$];
      bit [31:0] r;

      bist = new(build);
      generator = new(7, 9);
      for (int n = 0; n < bist.config_words(); n++) words.push_back(generator.next());
      bist.test_cfg = bist.decode_config(words);
      generator = new(7, 4);
      bist.open[0] = 0;
      ok = 1;
      open = 0;
      instances = 0;
      errors = 0;
      for (int w = 0; w < 4000; w++) begin
        r = generator.next();
        bist.field_word(0, r, generator.next(), lanes, markers);
        if (lanes.size() > build.decision_lanes || markers.size() > NumMarkers) ok = 0;
        last_pos = -1;
        foreach (lanes[i]) begin
          if (int'(lanes[i].pos) <= last_pos || lanes[i].pos >= build.spc) ok = 0;
          if (lanes[i].pos / (build.spc / build.decision_lanes) != i) ok = 0;
          last_pos = lanes[i].pos;
          foreach (markers[m]) begin
            if (int'(markers[m].pos) <= int'(lanes[i].pos) &&
                int'(markers[m].pos) > ((i == 0) ? -1 : int'(lanes[i-1].pos)))
              open = 0;
          end
          if (lanes[i].first) begin
            if (open) ok = 0;
            open = 1;
            instances++;
            expect_weight = lanes[i].msb_first ? lanes[i].width_m1 : 0;
          end
          if (!open || lanes[i].weight != expect_weight) ok = 0;
          expect_weight = lanes[i].msb_first ? expect_weight - 1 : expect_weight + 1;
          if (lanes[i].last) begin
            if (lanes[i].msb_first ? lanes[i].weight != 0 : lanes[i].weight != lanes[i].width_m1)
              ok = 0;
            open = 0;
          end
          if (lanes[i].err_valid) errors++;
        end
        foreach (markers[m]) begin
          if (markers[m].pos % (build.spc / build.decision_lanes) != 0) ok = 0;
          if (markers[m].frame_start == markers[m].abort) ok = 0;
          if (lanes.size() == 0 || markers[m].pos > lanes[$].pos) open = 0;
        end
      end
      check($sformatf("field generator spc %0d: order and weights", build.spc), ok);
      check($sformatf(
            "field generator spc %0d: %0d instances (%0d with a reference), %0d errors",
            build.spc,
            instances,
            bist.tree_references,
            errors
            ), instances > 200 && errors > 20 && bist.tree_references > 100);
    endfunction

    // Slot 0 over one period of seed 1, against the reference script
    function automatic void field_signature(lvt_build_t build, bit [31:0] expected);
      lvt_model_bist bist;
      lvt_model_lfsr generator;
      lvt_model_misr misr;
      fe_lane_t lanes[$];
      fe_marker_t markers[$];
      int unsigned lane_index[$];
      bit [31:0] words[$];
      bit [31:0] r;

      bist = new(build);
      bist.compact_lanes = 1;
      generator = new(1, 9);
      for (int n = 0; n < bist.config_words(); n++) words.push_back(generator.next());
      bist.test_cfg = bist.decode_config(words);
      generator = new(1, 4);
      misr = new(bist.fe_width());
      bist.open[0] = 0;
      for (int w = 0; w < 512; w++) begin
        r = generator.next();
        bist.field_word(0, r, generator.next(), lanes, markers);
        misr.take(bist.fe_vector(lanes, lane_index, markers));
      end
      check($sformatf("field generator spc %0d seed 1: signature %08h", build.spc, misr.signature()
            ), misr.signature() == expected && bist.unplaced_lanes == 0);
    endfunction

    // CONFIGURATION DECODER
    // All-ones words give the widest test configuration, still within range.
    function automatic void config_decoder(lvt_build_t build);
      lvt_model_bist bist;
      lvt_model_cfg cfg;
      bit [31:0] words[$];
      bit ok;

      bist = new(build);
      for (int n = 0; n < bist.config_words(); n++) words.push_back(32'hFFFF_FFFF);
      cfg = bist.decode_config(words);
      ok = cfg.cmp_enable[0][0] && cfg.cmp_kind[0][0] == CMP_OUT_RANGE &&
          cfg.cmp_field[0][0] == I2C_ADDR && cfg.cmp_occurrence[0][0] == 3 &&
          cfg.cmp_a[0][0] == 32'hFFFF_FFFF;
      ok &= cfg.branch_kind[0][0] == BR_COND && cfg.branch_window[0][0] == WIN_NONE &&
          cfg.branch_action[0][0] == ACT_ADVANCE &&
          cfg.branch_target[0][0] == build.num_states - 1 &&
          cfg.branch_index[0][0] == build.num_conditions - 1;
      ok &= cfg.counter_limit[0] == 16 &&
          cfg.timer_length[0] == build.spc + 255 && cfg.holdoff_length == build.spc + 255 &&
          cfg.holdoff_events == 16 && cfg.cond_top_and[0] && cfg.cond_slot_and[0][0];
      ok &= cfg.cond_slot_mask[0] == MaxSlots'((1 << build.num_slots) - 1);
      check($sformatf("configuration decoder spc %0d, all ones", build.spc), ok);

      words.delete();
      for (int n = 0; n < bist.config_words(); n++) words.push_back(32'h0);
      cfg = bist.decode_config(words);
      ok = !cfg.cmp_enable[0][0] && cfg.cmp_field[0][0] == UART_DATA && cfg.cmp_b[0][0] == 0 &&
          !cfg.cond_enable[0] && cfg.counter_limit[0] == 1 && cfg.timer_length[0] == build.spc &&
          cfg.holdoff_events == 1;
      check($sformatf("configuration decoder spc %0d, all zeros", build.spc), ok);
    endfunction

    // Crafted words against the reference script: sparse masks, range swap,
    // occurrences, H(n) terms and the condition AND terms
    function automatic void config_fields();
      lvt_model_bist bist;
      lvt_model_cfg cfg;
      bit [31:0] words[$];
      bit [31:0] comparators[4][3] = '{
          '{32'h0000_F001, 32'h1234_5678, 32'h0F0F_FFFF},
          '{32'h0000_7001, 32'h1234_5678, 32'hF0FF_0FFF},
          '{32'h0007_3609, 32'h9000_0001, 32'h1000_0000},
          '{32'h0000_1609, 32'h0000_0091, 32'h0000_0010}
      };
      int unsigned next;

      bist = new(large_build);
      for (int n = 0; n < bist.config_words(); n++) words.push_back(32'h0);
      foreach (comparators[c, k]) words[3*c+k] = comparators[c][k];
      next = NumComparators * 3 * large_build.num_slots;
      words[next] = 32'h0000_FC0C;
      words[next+1] = 32'h0000_5C04;
      next += large_build.num_conditions + NumBranches * large_build.num_states;
      words[next]   = 32'h17C0_0F00;
      words[next+1] = 32'h18C0_0F00;
      words[next+2] = 32'h1740_0F00;
      next += large_build.num_counters;
      words[next] = 32'h26C0_FF00;
      words[next+1] = 32'h27C0_FF00;
      words[next+2] = 32'h17EF_0000;
      cfg = bist.decode_config(words);

      check("sparse mask, three rotations", cfg.cmp_b[0][0] == 32'h0f0f_0f0f);
      check("sparse mask, one rotation", cfg.cmp_b[0][1] == 32'hf0f0_0f0f);
      check("range swap",
            cfg.cmp_a[0][2] == 32'h1000_0000 && cfg.cmp_b[0][2] == 32'h9000_0001 &&
                              cfg.cmp_occurrence[0][2] == 3 && cfg.cmp_occ_any[0][2]);
      check("range kept",
            cfg.cmp_a[0][3] == 32'h91 && cfg.cmp_b[0][3] == 32'h10 &&
                              cfg.cmp_occurrence[0][3] == 1 && !cfg.cmp_occ_any[0][3]);
      check("condition AND terms",
            cfg.cond_top_and[0] && cfg.cond_slot_and[0][0] &&
                                       cfg.cond_slot_and[0][1] && cfg.cond_slot_and[0][2] &&
                                       cfg.cond_slot_and[0][3] && !cfg.cond_top_and[1] &&
                                       cfg.cond_slot_and[1][0] && !cfg.cond_slot_and[1][1] &&
                                       cfg.cond_slot_and[1][2] && !cfg.cond_slot_and[1][3]);
      check("counter limits with H(24)",
            cfg.counter_limit[0] == 8388624 &&
                                             cfg.counter_limit[1] == 16 &&
                                             cfg.counter_limit[2] == 16);
      check("timer lengths with H(39)",
            cfg.timer_length[0] == 64'd274877907215 && cfg.timer_length[1] == 271);
      check("holdoff with H terms", cfg.holdoff_length == 8388624 && cfg.holdoff_events == 8388624);

      // the holdoff word alone in the small build
      bist = new(small_build);
      words.delete();
      for (int n = 0; n < bist.config_words(); n++) words.push_back(32'h0);
      words[bist.config_words()-1] = 32'h26EF_FF00;
      cfg = bist.decode_config(words);
      check("holdoff H(39) with X[21]",
            cfg.holdoff_length == 64'd274877907207 && cfg.holdoff_events == 16);
      words[bist.config_words()-1] = 32'h26CF_FF00;
      cfg = bist.decode_config(words);
      check("holdoff without X[21]", cfg.holdoff_length == 263 && cfg.holdoff_events == 16);
    endfunction

    // All-ones words in period 3 (mask set 1) of the large build, decoded
    // by hand from the mask tables
    function automatic void deterministic_config();
      lvt_model_bist bist;
      lvt_model_cfg cfg;
      bit [31:0] words[$];

      bist = new(large_build);
      for (int n = 0; n < bist.config_words(); n++) words.push_back(32'hFFFF_FFFF);
      bist.mask_words(2, words);
      check("even period unmasked", words[0] == 32'hFFFF_FFFF && words[94] == 32'hFFFF_FFFF);
      bist.mask_words(3, words);
      cfg = bist.decode_config(words);
      check("set 1 comparator",
            cfg.cmp_enable[3][3] && cfg.cmp_kind[3][3] == CMP_MASK_EQ &&
                                      cfg.cmp_field[3][3] == SPI_WORD && cfg.cmp_occ_any[3][3] &&
                                      cfg.cmp_a[3][3] == 32'hF && cfg.cmp_b[3][3] == 32'hF &&
                                      cfg.cmp_format[3][3]);
      check("set 1 condition",
            cfg.cond_enable[7] && !cfg.cond_top_and[7] && cfg.cond_slot_mask[7] == 4'hF &&
                                   cfg.cond_qual_mask[7] == 2'b11 && !cfg.cond_slot_and[7][0]);
      check("set 1 branch",
            cfg.branch_enable[7][3] && cfg.branch_kind[7][3] == BR_COUNTER &&
                                        cfg.branch_action[7][3] == ACT_TRIGGER &&
                                        cfg.branch_window[7][3] == WIN_NONE);
      check("set 1 counter, X[29:24] of 31 adds no H(24)", cfg.counter_limit[3] == 4);
      check("set 1 timer with H(39)", cfg.timer_length[1] == 64'd2147483679);
      check("set 1 holdoff",
            cfg.holdoff_by_events && cfg.holdoff_length == 64'd2147483679 &&
                                   cfg.holdoff_events == 4);
    endfunction

    // SESSIONS
    // A session is a function of its seed and length alone, and a longer
    // session does not reproduce the signature of a shorter one.
    function automatic void tree_sessions(lvt_build_t build);
      lvt_model_bist bist;
      bit [31:0] first;
      longint activity;

      // Many test configurations never reach a trigger branch, so the
      // activity check runs ten periods.
      bist = new(build);
      activity = 0;
      bist.tree_session(5, 5121);
      if (bist.tree_periods == 11 && bist.tree_words == 5121)
        activity = bist.tree_triggers + bist.tree_rearms;
      check($sformatf(
            "tree session spc %0d: 11 periods, %0d triggers and re-arms, %0d comparator events, %0d overrun words",
            build.spc,
            activity,
            bist.tree_events,
            bist.tree_overruns
            ), activity > 0 && bist.tree_events > 0);
      check($sformatf("observation vector spc %0d: %0d bits", build.spc, bist.observation_bits),
            bist.observation_bits == ((build.spc == 16) ? 2777 : 815));
      bist.tree_session(1, 5000);
      first = bist.sig_rec;
      bist.tree_session(1, 5000);
      check($sformatf("tree session spc %0d repeats", build.spc), bist.sig_rec == first);
      bist.tree_session(1, 4999);
      check($sformatf("tree session spc %0d, one word less", build.spc), bist.sig_rec != first);
      bist.tree_session(2, 5000);
      check($sformatf("tree session spc %0d, other seed", build.spc), bist.sig_rec != first);
      $display("tree session spc %0d seed 1 length 5000: signature %08h", build.spc, first);
    endfunction

    function automatic void slot_sessions(lvt_build_t build);
      lvt_model_bist bist;
      lvt_model_cfg cfg;
      bit [31:0] regs[int unsigned];
      bit [31:0] first[MaxSlots];

      // UART, SPI, CAN and I2C on slots 0 to 3 (the small build takes two)
      regs['h200] = PROTO_UART;
      regs['h208] = 10;
      regs['h20C] = 5;
      regs['h240] = PROTO_SPI;
      regs['h280] = PROTO_CAN;
      regs['h288] = 12;
      regs['h28C] = 9;
      regs['h2C0] = PROTO_I2C;
      cfg = new(build);
      check($sformatf("slot session spc %0d configuration", build.spc), cfg.load(regs));
      bist = new(build);
      bist.slot_session(cfg, 1, 3000);
      first = bist.sig_fe;
      for (int s = 0; s < build.num_slots; s++) begin
        check($sformatf(
              "slot session spc %0d slot %0d: %0d lanes, %0d markers",
              build.spc,
              s,
              bist.slot_lanes[s],
              bist.slot_markers[s]
              ), bist.slot_lanes[s] + bist.slot_markers[s] > 0 && first[s] != 0);
      end
      bist.slot_session(cfg, 1, 3000);
      check($sformatf("slot session spc %0d repeats", build.spc), bist.sig_fe == first);
      check($sformatf("slot session spc %0d: %0d lanes left out", build.spc, bist.unplaced_lanes),
            bist.unplaced_lanes == 0);
      for (int s = 0; s < build.num_slots; s++) begin
        $display("slot session spc %0d seed 1 length 3000 slot %0d: signature %08h", build.spc, s,
                 first[s]);
      end
    endfunction

    task automatic run();
      lfsr_words();
      lfsr_nonzero();
      misr_known();
      widths();
      field_generator(large_build);
      field_generator(small_build);
      config_decoder(large_build);
      config_decoder(small_build);
      config_fields();
      deterministic_config();
      field_signature(large_build, 32'h16da_ed51);
      field_signature(small_build, 32'h0f1c_6fdc);
      tree_sessions(large_build);
      tree_sessions(small_build);
      slot_sessions(large_build);
      slot_sessions(small_build);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "self-test model check failed");
      $finish;
    endtask

  endclass

  initial begin
    lvt_model_bist_cases cases = new();
    cases.run();
  end

endmodule
