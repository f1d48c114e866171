  // PROBES OF CORNERS BETWEEN THE OTHER TESTS
  class lvt_probe_tests;
    lvt_tests base;
    lvt_env env;
    lvt_build_t build;

    // channels of the overrun probe
    int unsigned clock_a;
    int unsigned clock_b;
    int unsigned data_channel;
    int unsigned select_channel;
    int unsigned pulse_channel;

    function new(lvt_tests base);
      this.base = base;
      env = base.env;
      build = base.build;
    endfunction

    static function bit needs_bist(string name);
      return name inside {"bist_traffic", "bist_start_record"};
    endfunction

    // COMMITS IN QUICK SUCCESSION
    // Bursts of two to five ARM writes land while words of the epoch before
    // the first of them are still in the pipeline, so those words are two or
    // more epochs old when they reach the sequencer. Odd configurations add
    // bubble bursts, so an epoch can end before any of its words is accepted.
    task commit_burst();
      lvt_config configuration;
      lvt_apb_req last_arm;
      int unsigned bursts[4];
      int unsigned placed[4];
      int unsigned shape;
      int unsigned count;
      int unsigned offset;
      int unsigned spanned;
      longint unsigned limit;
      longint unsigned latest_due;
      longint unsigned dropped;
      dropped = env.scoreboard.dropped;
      spanned = 0;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 4); index++) begin
        configuration = base.new_config(base.alternate(index), 0);
        configuration.finish();
        base.frequent_trigger(configuration, build.spc);
        configuration.single_shot = 0;
        env.settle(configuration);
        env.write_config(configuration, 0);
        env.arm();
        env.apply_knobs(configuration);
        if (index % 2 == 1) begin
          env.driver.bubble_percent = 40;
          env.driver.bubble_burst   = 4;
        end
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, base.plusarg("FRAMES", 150), 1);
        while (!env.traffic_done()) begin
          env.run_clocks(pick(8, 300));

          // Half the bursts are placed so that the first ARM completes in the
          // clock before a record, in its clock or in the clock after it, or
          // so that the record falls due after the last ARM of the burst
          if (chance(50)) begin
            offset = chance(60) ? pick(1, 3) : pick(5, 12);
            limit  = env.clock + 5000;
            while (env.clock < limit && !env.traffic_done()) begin
              if (record_due(offset, offset)) break;
              env.tick();
            end
            if (record_due(offset, offset) && offset <= 3) placed[offset]++;
          end
          latest_due = 0;
          foreach (env.scoreboard.pending[i]) begin
            if (env.scoreboard.pending[i].due > latest_due)
              latest_due = env.scoreboard.pending[i].due;
          end
          shape = pick(0, 3);
          case (shape)
            0: begin
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              last_arm = env.post(1, AddrCtrl, CtrlArm, 4'hF);
            end
            1: begin
              count = pick(3, 5);
              repeat (count - 1) void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              last_arm = env.post(1, AddrCtrl, CtrlArm, 4'hF);
            end
            2: begin
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(1, cmp_addr(0, 3, CmpA), $urandom, 4'hF));
              void'(env.post(
                  1, cmp_addr(0, 3, CmpB), chance(50) ? 32'h0 : 32'h1 << pick(0, 3), 4'hF
              ));
              last_arm = env.post(1, AddrCtrl, CtrlArm, 4'hF);
            end
            default: begin
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              void'(env.post(1, AddrHoldoffLenLo, pick(build.spc, 300), 4'hF));
              void'(env.post(1, AddrCtrl, CtrlArm, 4'hF));
              last_arm = env.post(1, AddrCtrl, CtrlArm, 4'hF);
            end
          endcase
          void'(env.post(0, AddrStatus, 0, 0));
          env.wait_apb();
          if (latest_due > last_arm.clock) spanned++;
          bursts[shape]++;
        end
        env.run_traffic();
      end
      $display(
          "commit bursts: %0d of 2 ARMs, %0d of 3 to 5, %0d around a comparator write, %0d around a holdoff write; %0d records dropped by flushes",
          bursts[0], bursts[1], bursts[2], bursts[3], env.scoreboard.dropped - dropped);
      $display(
          "first ARM one clock before, in and after the clock of a record: %0d, %0d, %0d; %0d bursts ended before a record of the epoch before them was due",
          placed[1], placed[2], placed[3], spanned);
      if (spanned == 0 || placed[1] == 0 || placed[2] == 0 || placed[3] == 0)
        env.error("the commit burst corners were not all reached");
    endtask

    // SNAPSHOT READS AGAINST LIVE TRIGGERS
    // Two slots trigger at every data instance with the shortest holdoff,
    // and LAST_TS_LO, LAST_TS_HI, LAST_INFO, REARM_TS_LO and REARM_TS_HI are
    // read back to back, so many LAST_TS_LO and REARM_TS_LO reads fall in
    // the clock of a trigger or a re-arm. Each snapshot must be one whole
    // record (or re-arm) that the port has driven around the read.
    // snapshot_stage runs the same reads and also fails on every snapshot
    // that differs from the live-word rule of stage_check.
    typedef struct {
      longint unsigned ts;
      longint unsigned due;  // first clock of the sequencer output stage for its word
    } rearm_note_t;

    rearm_note_t rearm_notes[$];
    longint unsigned rearms_noted;

    function void note_rearms();
      rearm_note_t note;
      longint unsigned word_index;
      if (env.scoreboard.model.rearm_count() == rearms_noted) return;
      rearms_noted = env.scoreboard.model.rearm_count();
      note.ts = env.scoreboard.model.last_rearm_ts();
      word_index = note.ts / build.spc;
      if (env.scoreboard.words > word_index + AcceptRing / 2) note.due = 0;
      else note.due = env.scoreboard.accept_clock[(word_index+1)%AcceptRing] + StatusDelay;
      rearm_notes.push_back(note);
      if (rearm_notes.size() > 64) void'(rearm_notes.pop_front());
    endfunction

    function bit [31:0] info_of(record_t record);
      bit [31:0] info;
      info = '0;
      info[2:0] = record.state;
      info[6:4] = record.source;
      info[13:8] = record.field;
      info[31] = 1'b1;
      return info;
    endfunction

    // The live words may follow the output stage or the port, so any record
    // driven from two clocks before the read to one clock after it passes.
    function bit last_snapshot_ok(longint unsigned at, bit [31:0] low, bit [31:0] high,
                                  bit [31:0] info, output bit torn);
      int first;
      bit whole;
      torn  = 0;
      first = -1;
      for (int i = env.acq.entries.size() - 1; i >= 0; i--) begin
        if (env.acq.entries[i].clock + 2 <= at) begin
          first = i;
          break;
        end
      end
      if (first < 0 && low == 0 && high == 0 && info == 0) return 1;
      for (int i = (first < 0) ? 0 : first; i < env.acq.entries.size(); i++) begin
        if (env.acq.entries[i].clock > at + 1) break;
        whole = high == 32'(env.acq.entries[i].record.timestamp[47:32]) &&
            info == info_of(env.acq.entries[i].record);
        if (low == env.acq.entries[i].record.timestamp[31:0] && whole) return 1;
        if (low == env.acq.entries[i].record.timestamp[31:0] || whole) torn = 1;
      end
      return 0;
    endfunction

    function bit rearm_snapshot_ok(longint unsigned at, bit [31:0] low, bit [31:0] high);
      int first;
      first = -1;
      for (int i = rearm_notes.size() - 1; i >= 0; i--) begin
        if (rearm_notes[i].due + 2 <= at) begin
          first = i;
          break;
        end
      end
      if (first < 0 && !high[31]) return 1;
      for (int i = (first < 0) ? 0 : first; i < rearm_notes.size(); i++) begin
        if (rearm_notes[i].due > at + 2) break;
        if (high[31] && low == rearm_notes[i].ts[31:0] && high[15:0] == rearm_notes[i].ts[47:32] &&
            high[30:16] == 0)
          return 1;
      end
      return 0;
    endfunction

    // The live words of a record or re-arm change one clock after the
    // sequencer output stage holds its word, in the clock of trigger_o. A
    // read in clock `at` must therefore show the last record driven up to
    // clock at, and the last re-arm whose word reached the output stage by
    // clock at - 1.
    int unsigned stage_misses[string];

    function void stage_check(longint unsigned at, bit [31:0] low, bit [31:0] info,
                              bit [31:0] rearm_low, bit [31:0] rearm_high,
                              longint unsigned rearm_at);
      string key;
      for (int i = env.acq.entries.size() - 1; i >= 0; i--) begin
        if (env.acq.entries[i].clock > at) continue;
        if (low != env.acq.entries[i].record.timestamp[31:0] || info != info_of(
                env.acq.entries[i].record
            )) begin
          key = $sformatf(
              "LAST_* with trigger_o %0d clocks after the read",
              longint'(env.acq.entries[i].clock) - longint'(at)
          );
          if (!stage_misses.exists(key)) begin
            stage_misses[key] = 0;
            $display(
                "clock %0d: LAST_TS_LO 0x%08h LAST_INFO 0x%08h, the record driven in clock %0d has ts %0d info 0x%08h",
                at, low, info, env.acq.entries[i].clock, env.acq.entries[i].record.timestamp,
                info_of(env.acq.entries[i].record));
          end
          stage_misses[key]++;
        end
        break;
      end
      for (int i = rearm_notes.size() - 1; i >= 0; i--) begin
        if (rearm_notes[i].due + 1 > rearm_at) continue;
        if (!rearm_high[31] || rearm_low != rearm_notes[i].ts[31:0]) begin
          key = $sformatf(
              "REARM_* with the output stage %0d clocks after the read",
              longint'(rearm_notes[i].due) - longint'(rearm_at)
          );
          if (!stage_misses.exists(key)) begin
            stage_misses[key] = 0;
            $display(
                "clock %0d: REARM_TS_LO 0x%08h REARM_TS_HI 0x%08h, the re-arm at ts %0d is at the output stage from clock %0d",
                rearm_at, rearm_low, rearm_high, rearm_notes[i].ts, rearm_notes[i].due);
          end
          stage_misses[key]++;
        end
        break;
      end
    endfunction

    task snapshot_race(bit strict);
      lvt_config configuration;
      lvt_apb_req request[5];
      bit [11:0] addrs[5] = '{
          AddrLastTsLo,
          AddrLastTsHi,
          AddrLastInfo,
          AddrRearmTsLo,
          AddrRearmTsHi
      };
      longint unsigned reads;
      longint unsigned near_trigger;
      longint unsigned near_rearm;
      longint unsigned captured;
      bit torn;
      reads = 0;
      near_trigger = 0;
      near_rearm = 0;
      rearms_noted = env.scoreboard.model.rearm_count();
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 3); index++) begin
        configuration = base.slot_pair(base.alternate(index));
        base.frequent_trigger(configuration, build.spc);

        // Slot 1 joins condition 0, so the source alternates between records
        configuration.cmp[1][3] = '0;
        configuration.cmp[1][3].enable = 1;
        configuration.cmp[1][3].kind = CMP_MASK_EQ;
        configuration.cmp[1][3].field = (configuration.slots[1].proto == PROTO_SPI) ? SPI_WORD :
            UART_DATA;
        configuration.cmp[1][3].occ_any = 1;
        configuration.cond[0].slot_mask[1] = 1'b1;
        configuration.cond[0].cmp_mask[1] = 4'b1000;
        configuration.cond[0].slot_and[1] = 1'b0;
        base.arm_config(configuration);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, base.plusarg("FRAMES", 150), 0);
        while (!env.traffic_done()) begin
          foreach (addrs[i]) request[i] = env.post(0, addrs[i], 0, 0);
          captured = env.acq.captured;
          while (!request[4].done) begin
            env.tick();
            note_rearms();
          end
          reads++;
          if (env.acq.captured != captured) near_trigger++;
          if (rearm_notes.size() > 0 && rearm_notes[$].due + 3 >= request[3].clock &&
              rearm_notes[$].due <= request[3].clock + 1)
            near_rearm++;
          if (!last_snapshot_ok(
                  request[0].clock, request[0].rdata, request[1].rdata, request[2].rdata, torn
              )) begin
            env.error($sformatf(
                      "LAST_* snapshot taken in clock %0d: 0x%08h 0x%08h 0x%08h is %s",
                      request[0].clock,
                      request[0].rdata,
                      request[1].rdata,
                      request[2].rdata,
                      torn ? "parts of different records" : "no record driven around the read"
                      ));
          end
          stage_check(request[0].clock, request[0].rdata, request[2].rdata, request[3].rdata,
                      request[4].rdata, request[3].clock);
          if (!rearm_snapshot_ok(request[3].clock, request[3].rdata, request[4].rdata)) begin
            env.error($sformatf(
                      "REARM_* snapshot taken in clock %0d: 0x%08h 0x%08h, last re-arm ts %0d due in clock %0d",
                      request[3].clock,
                      request[3].rdata,
                      request[4].rdata,
                      (rearm_notes.size() > 0) ? rearm_notes[$].ts : 0,
                      (rearm_notes.size() > 0) ? rearm_notes[$].due : 0
                      ));
          end
        end
        env.run_traffic();
      end
      $display(
          "snapshots: %0d read, %0d with a trigger during the five reads, %0d with a re-arm due within a clock or two of REARM_TS_LO",
          reads, near_trigger, near_rearm);
      if (near_trigger == 0 || near_rearm == 0)
        env.error("no snapshot read met a trigger or a re-arm");
      foreach (stage_misses[key]) begin
        if (strict) begin
          env.error($sformatf(
                    "%0d snapshots of %s differ from the live-word rule", stage_misses[key], key));
        end else begin
          $display("note: %0d snapshots of %s differ from the live-word rule", stage_misses[key],
                   key);
        end
      end
    endtask

    // FOUR AND FIVE TAKEN BRANCHES IN ONE WORD
    // Pairs of SPI slots share a clock channel, one slot deciding on the
    // rising edge and the other on the falling edge, so their decisions land
    // on neighbouring samples. A decision is an event of condition 0 when its
    // data bit is 0, and a high pulse on a spare channel adds a qualifier
    // event at a free position. Every such event advances a ring of states
    // 0, 1, 2 and on, which wraps to state 1. The low pulse of the select
    // line ends each frame and triggers through qualifier 1, and the record
    // shows the state that the test word reached.
    //
    // Kind 0 re-arms a word after each trigger. Kinds 1 and 2 re-arm at
    // position 0 or 1 of the next test word, so the re-arm is one of its
    // branches. Kind 3 adds a timer bound to the state that four steps reach,
    // whose timeout triggers, so its record shows where that state was
    // entered. Kinds 4 and 5 end an event holdoff of 1 or 2 events inside the
    // test word.
    function int unsigned ring_state(int unsigned advances);
      if (advances == 0) return 0;
      return 1 + (advances - 1) % (build.num_states - 1);
    endfunction

    function lvt_config overrun_config(int unsigned kind, longint unsigned holdoff,
                                       int unsigned timer_length);
      lvt_config configuration;
      lvt_slot_setup setup;
      configuration = base.new_config(PROTO_SPI, 0);
      configuration.finish();
      configuration.seq_extras = 1;
      for (int unsigned ch = 0; ch < MaxChannels; ch++) configuration.glitch[ch] = 0;
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        setup = configuration.slots[s];
        if (s >= build.num_slots) begin
          setup.proto = PROTO_OFF;
          continue;
        end
        setup.proto = PROTO_SPI;
        setup.channel[LineClock] = (s < 2) ? clock_a : clock_b;
        setup.channel[LineData] = data_channel;
        setup.channel[LineSelect] = select_channel;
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
        setup.word_bits = 4;
        setup.msb_first = 1;
        setup.cpol = s[0];
        setup.cpha = 0;
        setup.cs_high = 0;
        setup.lin_enhanced = 0;
        for (int unsigned c = 0; c < NumComparators; c++) begin
          configuration.cmp[s][c] = '0;
          configuration.cmp[s][c].enable = 1;
          configuration.cmp[s][c].kind = CMP_MASK_EQ;
          configuration.cmp[s][c].field = SPI_WORD;
          configuration.cmp[s][c].occ_any = 1;
          configuration.cmp[s][c].b = 32'h1 << (3 - c);
        end
      end

      for (int unsigned k = 0; k < MaxConditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      configuration.cond[0].qual_mask = 2'b01;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        configuration.cond[0].slot_mask[s] = 1'b1;
        configuration.cond[0].cmp_mask[s]  = 4'hF;
      end
      configuration.cond[1].enable = 1;
      configuration.cond[1].qual_mask = 2'b10;

      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        configuration.qual[q] = '0;
        configuration.qual[q].kind = QUAL_PULSE;
        configuration.qual[q].pulse_channel = ChanW'((q == 0) ? pulse_channel : select_channel);
        configuration.qual[q].pulse_low = q[0];
        configuration.qual[q].pulse_mode = PULSE_INSIDE;
        configuration.qual[q].pulse_min = '0;
        configuration.qual[q].pulse_max = '1;
      end

      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          configuration.branch[st][b] = configuration.idle_branch();
        end
        configuration.branch[st][0].enable = 1;
        configuration.branch[st][0].kind   = BR_COND;
        configuration.branch[st][0].index  = 1;
        configuration.branch[st][0].window = WIN_NONE;
        configuration.branch[st][0].action = ACT_TRIGGER;
        configuration.branch[st][1].enable = 1;
        configuration.branch[st][1].kind   = BR_COND;
        configuration.branch[st][1].index  = 0;
        configuration.branch[st][1].window = WIN_NONE;
        configuration.branch[st][1].action = ACT_ADVANCE;
        configuration.branch[st][1].target = StateW'(ring_state(st + 1));
      end

      // Kind 3: timer 0 starts when four steps enter their state
      for (int unsigned t = 0; t < MaxTimers; t++) begin
        configuration.timer_state[t]  = build.num_states - 1;
        configuration.timer_length[t] = build.spc;
      end
      if (kind == 3) begin
        configuration.timer_state[0] = ring_state(SeqSteps);
        configuration.timer_length[0] = timer_length;
        configuration.branch[ring_state(SeqSteps)][2].enable = 1;
        configuration.branch[ring_state(SeqSteps)][2].kind = BR_TIMEOUT;
        configuration.branch[ring_state(SeqSteps)][2].index = 0;
        configuration.branch[ring_state(SeqSteps)][2].window = WIN_NONE;
        configuration.branch[ring_state(SeqSteps)][2].action = ACT_TRIGGER;
      end

      configuration.num_states_used = build.num_states;
      configuration.single_shot = 0;
      configuration.holdoff_by_events = kind >= 4;
      configuration.holdoff_cond = 0;
      configuration.holdoff_events = (kind >= 4) ? kind - 3 : 1;
      configuration.holdoff_length_lo = holdoff[31:0];
      configuration.holdoff_length_hi = 32'(holdoff[39:32]);
      configuration.bubble_percent = 0;
      return configuration;
    endfunction

    // Schedules one frame whose first decision is sample a, the first sample
    // of the test word. `count` events are placed at positions from `first`
    // on, and `early` adds one at position 0 when `first` is above it.
    // Returns the event positions, the early one left out.
    function void overrun_trial(longint unsigned a, int unsigned first, int unsigned count,
                                bit early, longint unsigned frame_end,
                                output int unsigned positions[$]);
      int unsigned spc;
      int unsigned slots;
      int unsigned pulse_position;
      int unsigned candidates[$];
      int unsigned free_positions[$];
      bit chosen[int unsigned];
      bit decision_position[int unsigned];
      longint unsigned at;
      bit ok;

      spc   = build.spc;
      slots = build.num_slots;
      for (int unsigned i = 0; i < 4; i++) begin
        for (int unsigned k = 0; k < slots; k++) begin
          if (6 * i + k < spc) decision_position[6*i+k] = 1;
        end
      end
      for (int unsigned p = 1; p < spc; p++) begin
        if (!decision_position.exists(p) && p >= first) free_positions.push_back(p);
      end
      foreach (decision_position[p]) begin
        if (p >= first) candidates.push_back(p);
      end
      pulse_position = free_positions[pick(0, free_positions.size()-1)];
      candidates.push_back(pulse_position);
      candidates.shuffle();
      if (count > candidates.size()) count = candidates.size();
      for (int unsigned i = 0; i < count; i++) chosen[candidates[i]] = 1;
      positions.delete();
      foreach (chosen[p]) positions.push_back(p);
      if (early && first > 0) chosen[0] = 1;

      ok = 1;
      ok &= env.stim.put(select_channel, a - 2 * spc, 1'b0);
      for (int unsigned i = 0; i < 4; i++) begin
        for (int unsigned k = 0; k < slots; k++) begin
          at = a + 6 * i + k;
          ok &= env.stim.put(
              data_channel, at, (6 * i + k < spc && chosen.exists(6 * i + k)) ? 1'b0 : 1'b1
          );
          if (k == 0) ok &= env.stim.put(clock_a, at, 1'b1);
          if (k == 1) ok &= env.stim.put(clock_a, at, 1'b0);
          if (k == 2) ok &= env.stim.put(clock_b, at, 1'b1);
          if (k == 3) ok &= env.stim.put(clock_b, at, 1'b0);
        end
      end
      ok &= env.stim.put(data_channel, a + 24, 1'b1);
      if (chosen.exists(pulse_position)) begin
        ok &= env.stim.put(pulse_channel, a + pulse_position - 1, 1'b1);
        ok &= env.stim.put(pulse_channel, a + pulse_position, 1'b0);
      end
      ok &= env.stim.put(select_channel, frame_end, 1'b1);
      if (!ok)
        env.error($sformatf("overrun probe: changes of the frame at sample %0d out of order", a));
    endfunction

    // Model timestamp of a stimulus sample: every word since reset is accepted
    function longint unsigned model_time(longint unsigned at);
      longint unsigned loaded;
      loaded = env.stim.now - (env.driver.holding ? build.spc : 0);
      return at - (loaded - env.scoreboard.words * build.spc);
    endfunction

    task overrun_edge();
      lvt_config configuration;
      longint unsigned a;
      longint unsigned frame_end;
      longint unsigned holdoff;
      longint unsigned captured;
      longint unsigned entry;
      longint unsigned timeout_ts;
      longint unsigned end_ts;
      int unsigned positions[$];
      int unsigned spacing;
      int unsigned timer_length;
      int unsigned first;
      int unsigned want;
      int unsigned count;
      int unsigned counted;  // events that end the event holdoff
      int unsigned advances;
      int unsigned steps;
      int unsigned state;
      int unsigned taken[7];
      int unsigned overruns;
      int unsigned timer_records;
      int unsigned trials;
      bit rearm;
      bit overrun;
      bit timer_due;
      bit [31:0] data;
      record_t record;
      int unsigned pattern[6] = '{4, 5, 4, 5, 3, 6};

      clock_a = 0;
      clock_b = 1;
      data_channel = (build.num_slots > 2) ? 2 : 1;
      select_channel = data_channel + 1;
      pulse_channel = select_channel + 1;
      spacing = 32;
      timer_length = 2 * build.spc + 3;
      overruns = 0;
      timer_records = 0;
      trials = base.plusarg("TRIALS", 24);

      for (int unsigned kind = 0; kind < 6; kind++) begin
        first = (kind == 2) ? 1 : 0;
        holdoff = (kind == 1 || kind == 2) ? spacing * build.spc + first - 26 : build.spc;
        configuration = overrun_config(kind, holdoff, timer_length);
        env.drain();
        void'(env.stim.put(clock_a, env.stim.now, 1'b0));
        if (build.num_slots > 2) void'(env.stim.put(clock_b, env.stim.now, 1'b0));
        void'(env.stim.put(data_channel, env.stim.now, 1'b1));
        void'(env.stim.put(select_channel, env.stim.now, 1'b1));
        void'(env.stim.put(pulse_channel, env.stim.now, 1'b0));
        env.run_words(4);
        env.write_config(configuration, 0);
        env.arm();
        env.driver.bubble_percent = 0;
        env.apb.idle_percent = 0;
        a = (env.stim.now / build.spc + 4) * build.spc;
        for (int unsigned trial = 0; trial < trials; trial++) begin
          want = pattern[trial%6];
          rearm = kind != 0 && kind != 3 && trial > 0;
          counted = (kind >= 4 && rearm) ? kind - 3 : 0;
          count = (kind >= 4 && rearm) ? counted + want - 1 : (rearm ? want - 1 : want);
          frame_end = a + 26 + ((kind == 3) ? 4 * build.spc : 0);
          overrun_trial(a, (kind == 2 && rearm) ? first : 0, count, kind == 2 && rearm, frame_end,
                        positions);

          // Branches of the test word by the rules of the specification
          count = positions.size();
          if (counted > count) counted = count;
          steps = rearm ? 1 + count - counted : count;
          overrun = steps > SeqSteps;
          advances = count - counted;
          if (advances > SeqSteps - rearm) advances = SeqSteps - rearm;
          state = ring_state(advances);
          if (overrun) entry = a + build.spc;
          else if (advances > 0) entry = a + positions[counted+advances-1] + 1;
          else entry = a;
          timer_due = kind == 3 && advances > 0 && state == ring_state(SeqSteps);
          timeout_ts = model_time(entry + timer_length);
          end_ts = model_time(frame_end);
          taken[(steps<6)?steps : 6]++;
          captured = env.acq.captured;

          // Overrun of the test word, read once the word has left the sequencer
          while (env.stim.now < a + 16 * build.spc) env.tick();
          env.read(AddrError, data);
          if (data[1] != env.scoreboard.model.overrun_seen() || data[1] != overrun) begin
            env.error($sformatf(
                      "kind %0d trial %0d, %0d branches in the test word: ERROR.OVERRUN %0d, model %0d",
                      kind,
                      trial,
                      steps,
                      data[1],
                      env.scoreboard.model.overrun_seen()
                      ));
          end
          if (data[1]) overruns++;
          if (data[1] || env.scoreboard.model.overrun_seen()) begin
            env.write(AddrError, 32'h2);
            env.scoreboard.model.clear_errors(2'b10);
          end

          // The timer record shows where the state was entered, and the
          // select trigger shows the state reached
          while (env.stim.now < a + 24 * build.spc) env.tick();
          if (env.acq.captured != captured + 1 + timer_due) begin
            env.error($sformatf(
                      "kind %0d trial %0d: %0d records from one probe frame, %0d expected",
                      kind,
                      trial,
                      env.acq.captured - captured,
                      1 + timer_due
                      ));
            a += spacing * build.spc;
            continue;
          end
          if (timer_due) begin
            record = env.acq.entries[$-1].record;
            timer_records++;
            if (record.state != state || record.source != SrcTimer0 ||
                record.timestamp != timeout_ts) begin
              env.error($sformatf(
                        "kind %0d trial %0d, %0d branches: timer record ts %0d state %0d source %0d, the rules give ts %0d state %0d source %0d",
                        kind,
                        trial,
                        steps,
                        record.timestamp,
                        record.state,
                        record.source,
                        timeout_ts,
                        state,
                        SrcTimer0
                        ));
            end
            state = 0;
          end
          record = env.acq.entries[$].record;
          if (record.state != state || record.source != SrcQual0 + 1 ||
              record.timestamp != end_ts) begin
            env.error($sformatf(
                      "kind %0d trial %0d, %0d branches: record ts %0d state %0d source %0d, the rules give ts %0d state %0d source %0d",
                      kind,
                      trial,
                      steps,
                      record.timestamp,
                      record.state,
                      record.source,
                      end_ts,
                      state,
                      SrcQual0 + 1
                      ));
          end
          a += spacing * build.spc;
        end
      end
      $display(
          "overrun probe: test words with 3/4/5/6 branches: %0d/%0d/%0d/%0d, %0d overruns read, %0d timer records",
          taken[3], taken[4], taken[5], taken[6], overruns, timer_records);
      if (taken[4] == 0 || taken[5] == 0) env.error("no test word with exactly 4 or 5 branches");
    endtask

    // SELF-TEST STARTED UNDER TRAFFIC
    // The engine is armed with frames on the lines, and START lands while a
    // record is in flight. Once the session is done the engine is armed again
    // with the same frames still running, so the first word after the session
    // follows the last word accepted before it. bist_traffic places the
    // record two to eight clocks after the START write, and bist_start_record
    // in the clock right after it.
    // A record of the model falls due between `from` and `to` clocks from now
    function bit record_due(int unsigned from, int unsigned to);
      if (env.scoreboard.pending.size() == 0) return 0;
      return env.scoreboard.pending[0].due >= env.clock + from &&
          env.scoreboard.pending[0].due <= env.clock + to;
    endfunction

    task bist_traffic(bit exact);
      lvt_bist_env bist_env;
      lvt_config configuration;
      longint unsigned limit;
      longint unsigned matched;
      longint unsigned dropped;
      int unsigned in_flight;
      if (!$cast(bist_env, env)) $fatal(1, "bist_traffic needs the self-test environment");
      in_flight = 0;
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 4); index++) begin
        configuration = base.new_config(base.alternate(index), 0);
        configuration.finish();
        base.frequent_trigger(configuration, build.spc);
        base.arm_config(configuration);
        env.write(AddrIrqEnable, IrqSelfTest);
        env.apb.idle_percent = 0;
        env.start_traffic(configuration, base.plusarg("FRAMES", 120), 1);
        env.run_clocks(pick(100, 2000));
        bist_env.set_session(index % 2 == 1, $urandom, pick(1, 2000));

        // START completes two clocks after it is posted
        limit = env.clock + 20000;
        while (env.clock < limit && !record_due(exact ? 3 : 4, exact ? 3 : 10)) env.tick();
        dropped = env.scoreboard.dropped;
        bist_env.start();
        if (env.scoreboard.dropped != dropped) in_flight++;
        if (!bist_env.session_open) begin
          env.error("START refused with a legal length and no session running");
          continue;
        end
        bist_env.wait_session();
        bist_env.check_signatures();
        bist_env.after_session();

        matched = env.scoreboard.matched;
        env.arm();
        env.run_traffic();
        env.drain();
        $display("configuration %0d: %s session, %0d records matched after it", index,
                 (index % 2 == 1) ? "TREE" : "SLOT", env.scoreboard.matched - matched);
      end
      $display("sessions whose START dropped a record in flight: %0d", in_flight);
      if (in_flight == 0) env.error("no session started with a record in flight");
      bist_env.bist_report();
    endtask

    // RESET AROUND A RECORD
    // Reset is asserted in the clock of a record, or one or two clocks before
    // that record is due, and released one to four clocks later. No record of
    // the old run may follow, and TRIG_COUNT, the live words and STATUS read
    // their reset values before the next ARM.
    task reset_record();
      lvt_config configuration;
      longint unsigned limit;
      int unsigned offset;
      int unsigned placed[4];
      bit [11:0] addrs[7] = '{
          AddrTrigCount,
          AddrLastTsLo,
          AddrLastTsHi,
          AddrLastInfo,
          AddrRearmTsLo,
          AddrRearmTsHi,
          AddrStatus
      };
      for (int unsigned index = 0; index < base.plusarg("CONFIGS", 9); index++) begin
        configuration = base.new_config(base.alternate(index), 0);
        configuration.finish();
        base.frequent_trigger(configuration, build.spc);
        base.arm_config(configuration);
        env.start_traffic(configuration, 1 << 20, 1);

        // Reset is asserted right after the outputs of the next clock are read
        offset = 1 + index % 3;
        limit  = env.clock + 50000;
        while (env.clock < limit && !record_due(offset, offset)) env.tick();
        if (!record_due(offset, offset)) begin
          env.error($sformatf("configuration %0d: no record came due to place the reset", index));
          env.drain();
          continue;
        end
        placed[offset]++;
        env.reset_request = 1;
        env.tick();
        env.run_clocks(pick(1, 4));
        env.vif.rst_ni = 1'b1;
        env.wait_out_of_reset();
        env.check_sample_ready();

        // A stale record would show here as one that the scoreboard does not expect
        env.run_clocks(RecordDelay + 4);
        foreach (addrs[i]) env.read_check(addrs[i], 32'h0, "after a reset around a record");
        env.drain();
        env.run_config(configuration, 40, 0);
      end
      $display("resets in the clock of a record, one and two clocks before it: %0d, %0d, %0d",
               placed[1], placed[2], placed[3]);
    endtask

    task run(string name, output bit found);
      found = 1;
      case (name)
        "commit_burst": commit_burst();
        "snapshot_race": snapshot_race(0);
        "snapshot_stage": snapshot_race(1);
        "overrun_edge": overrun_edge();
        "bist_traffic": bist_traffic(0);
        "bist_start_record": bist_traffic(1);
        "reset_record": reset_record();
        default: found = 0;
      endcase
    endtask
  endclass
