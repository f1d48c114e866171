  // LINE TOGGLES FOR STALE-WINDOW PROBES
  // One channel toggles at random spacings. A steady stretch holds it at one
  // level from steady_from to steady_to, and the toggles go on after it.
  class lvt_toggle_gen extends lvt_bus_gen;
    int unsigned channel;
    int unsigned shortest;
    int unsigned longest;
    longint unsigned steady_from;
    longint unsigned steady_to;  // 0 for no steady stretch
    bit steady_level;
    bit logging;
    longint unsigned log_time[$];
    bit log_level[$];

    function new(lvt_stimulus stim, lvt_slot_setup lines, int unsigned glitch_n[NumLines],
                 int unsigned channel, int unsigned shortest, int unsigned longest,
                 longint unsigned start_at);
      super.new(stim, lines, glitch_n);
      this.channel  = channel;
      this.shortest = shortest;
      this.longest  = longest;
      if (horizon < start_at) horizon = start_at;
      frames_left = 1 << 30;
    endfunction

    function void change(longint unsigned at_sample, bit value);
      if (value == stim.last_level(channel)) return;
      if (!stim.put(channel, at_sample, value)) begin
        put_failures++;
        return;
      end
      if (logging) begin
        log_time.push_back(at_sample);
        log_level.push_back(value);
      end
    endfunction

    // The steady level goes down at most `longest` samples before the
    // stretch, so the toggle before it never lands inside the stretch
    virtual function void emit_frame();
      if (steady_to != 0 && horizon + longest >= steady_from && horizon <= steady_to) begin
        if (horizon > steady_from) put_failures++;
        else change(horizon, steady_level);
        horizon = steady_to + 1;
        return;
      end
      change(horizon, !stim.last_level(channel));
      horizon = horizon + pick(shortest, longest);
    endfunction

    // Words from `first` on, up to `last`, whose first edge is falling
    function int unsigned falling_first(longint unsigned first, longint unsigned last,
                                        int unsigned spc);
      int unsigned count;
      longint unsigned word_start;
      count = 0;
      for (word_start = first; word_start < last; word_start += spc) begin
        foreach (log_time[i]) begin
          if (log_time[i] < word_start) continue;
          if (log_time[i] < word_start + spc && !log_level[i]) count++;
          break;
        end
      end
      return count;
    endfunction
  endclass

  // CONFIGURATION CHANGES WITH OLD-EPOCH WORDS IN FLIGHT
  // Bit recovery sees the words between a commit and the slot's restart
  // word under the new configuration, and the sequencer drops them. Each
  // round changes one slot in one way while the lines carry traffic.
  class lvt_stale_tests;
    lvt_tests base;
    lvt_env env;
    lvt_build_t build;
    lvt_config configuration;

    typedef enum int unsigned {
      KIND_ASYNC_SWAP,
      KIND_PERIOD_JUMP,
      KIND_TIMING,
      KIND_UART_FORMAT,
      KIND_DATA_MOVE,
      KIND_ENTER_SYNC,
      KIND_SYNC_CHANGE,
      KIND_SYNC_MOVE,
      KIND_OFF_BACK,
      KIND_DOUBLE,
      KIND_COUNT
    } kind_e;

    // Each lane is four channels that one slot owns: clock, data, select
    // and a spare for line moves. Slots past the lanes listen on a lane.
    int unsigned lanes;
    int unsigned lane_channel[MaxSlots][4];
    int unsigned spare_channel[MaxSlots];
    lvt_bus_gen frame_gen[MaxSlots];
    lvt_toggle_gen toggles[MaxSlots][$];
    int unsigned zeros[NumLines];

    longint unsigned stim_base;  // stimulus sample of accepted word 0
    longint unsigned inspected;
    int unsigned seen[string];
    int unsigned records_of[string];
    int unsigned rotation[string];
    longint unsigned last_arm_clock;
    string doing;  // kind of the current round, for the commit log
    bit [1:0] arm_before;
    int unsigned put_failures;

    function new(lvt_tests base);
      this.base = base;
      env = base.env;
      build = base.build;
      lanes = build.num_channels / 4;
      if (lanes > build.num_slots) lanes = build.num_slots;
      foreach (zeros[l]) zeros[l] = 0;
    endfunction

    function void note(string key);
      if (seen.exists(key)) seen[key]++;
      else seen[key] = 1;
    endfunction

    // Next entry of a per-key rotation
    function int unsigned next(string key, int unsigned size);
      int unsigned value;
      if (!rotation.exists(key)) rotation[key] = 0;
      value = rotation[key] % size;
      rotation[key]++;
      return value;
    endfunction

    function int unsigned lane_of(int unsigned s);
      return s % lanes;
    endfunction

    // SLOT SETUPS
    // A setup is never changed once a generator holds it. Every change
    // starts from a copy.
    function lvt_slot_setup copy_setup(lvt_slot_setup from);
      lvt_slot_setup to;
      to = new();
      to.proto = from.proto;
      to.traffic_roll = 1;
      to.spc = from.spc;
      to.period_int = from.period_int;
      to.period_frac = from.period_frac;
      to.sample_int = from.sample_int;
      to.sample_frac = from.sample_frac;
      to.sjw = from.sjw;
      to.data_bits = from.data_bits;
      to.parity = from.parity;
      to.stop2 = from.stop2;
      to.word_bits = from.word_bits;
      to.msb_first = from.msb_first;
      to.cpol = from.cpol;
      to.cpha = from.cpha;
      to.cs_high = from.cs_high;
      to.lin_enhanced = from.lin_enhanced;
      to.clock_invert = from.clock_invert;
      to.data_invert = from.data_invert;
      to.select_invert = from.select_invert;
      to.mismatch_ppm = from.mismatch_ppm;
      to.jitter = 0;
      to.half_min = from.half_min;
      to.half_max = from.half_max;
      to.error_percent = from.error_percent;
      to.drop_percent = from.drop_percent;
      to.glitch_percent = 0;
      to.min_gap_percent = from.min_gap_percent;
      to.hot_value = from.hot_value;
      to.pattern_percent = 0;
      to.bus_period_fixed = 0.0;
      to.can_gap_data = 0;
      foreach (to.channel[l]) to.channel[l] = from.channel[l];
      return to;
    endfunction

    // A centred setting puts the sample point in the middle of the bit and
    // the SJW at about a third of it, so CAN stays inside the envelope of the
    // specification at up to 3%. Otherwise both are drawn.
    function void set_period(lvt_slot_setup setup, int unsigned period, bit centred);
      longint unsigned half;
      setup.period_int  = period;
      setup.period_frac = (period < 64 && chance(50)) ? 0 : pick(0, 255);
      if (period >= PeriodTop) setup.period_frac = 0;
      if (centred) begin
        half = (longint'(setup.period_int) * 256 + setup.period_frac) / 2;
        setup.sample_int = int'(half / 256);
        setup.sample_frac = int'(half % 256);
        setup.sjw = (period * 35 + 99) / 100;
      end else begin
        setup.sample_int  = pick(1, (period > 64) ? 40 : period - 1);
        setup.sample_frac = pick(0, 255);
        setup.sjw = pick(0, (period > 1000) ? 1000 : period - 5);
      end
      if (setup.sjw + 5 > period) setup.sjw = period - 5;
    endfunction

    function void set_async(lvt_slot_setup setup, proto_e proto, int unsigned period);
      setup.proto = proto;
      set_period(setup, period, 1);
      setup.mismatch_ppm = int'(pick(0, 50000)) - 25000;
      setup.data_bits = pick(5, 9);
      setup.parity = pick(0, 4);
      setup.stop2 = chance(30);
      setup.lin_enhanced = chance(50);
      setup.error_percent = 8;
      setup.min_gap_percent = 30;
    endfunction

    function void set_spi(lvt_slot_setup setup);
      setup.proto = PROTO_SPI;
      setup.word_bits = pick(4, 12);
      setup.msb_first = chance(50);
      setup.cpol = chance(50);
      setup.cpha = chance(50);
      setup.cs_high = chance(50);
      setup.half_min = pick(3, 6);
      setup.half_max = setup.half_min + pick(0, 5);
      setup.error_percent = 12;
      setup.drop_percent = 10;
      setup.min_gap_percent = 30;
    endfunction

    function void set_i2c(lvt_slot_setup setup);
      setup.proto = PROTO_I2C;
      setup.half_min = pick(4, 8);
      setup.half_max = setup.half_min + pick(0, 6);
      setup.error_percent = 10;
    endfunction

    function int unsigned short_period();
      return pick(8, 24);
    endfunction

    // COMPARATORS
    // Three comparators with an empty mask match every instance of their
    // field at its first bit, and the fourth looks at one bit of it.
    function void set_comparators(int unsigned s);
      field_id_e fields[NumComparators];
      int unsigned width;
      case (configuration.slots[s].proto)
        PROTO_UART: fields = '{UART_DATA, UART_FRAME_ERR, UART_BREAK, UART_DATA};
        PROTO_LIN: fields = '{LIN_BREAK, LIN_SYNC, LIN_FRAME_ERR, LIN_PID};
        PROTO_CAN: fields = '{CAN_SOF, CAN_STUFF_ERR, CAN_FORM_ERR, CAN_ID};
        PROTO_SPI: fields = '{SPI_WORD, SPI_CS_ABORT, BITRATE_ERR, SPI_WORD};
        PROTO_I2C: fields = '{I2C_START, I2C_STOP, BITRATE_ERR, I2C_ADDR};
        default: return;
      endcase
      for (int unsigned c = 0; c < NumComparators; c++) begin
        configuration.cmp[s][c] = '0;
        configuration.cmp[s][c].enable = 1;
        configuration.cmp[s][c].kind = CMP_MASK_EQ;
        configuration.cmp[s][c].field = fields[c];
        configuration.cmp[s][c].occ_any = 1;
        configuration.cmp[s][c].a = $urandom;
      end
      width = configuration.field_width(s, fields[3], 0);
      configuration.cmp[s][3].b = 32'h1 << pick(0, width - 1);
    endfunction

    function void set_tree();
      for (int unsigned k = 0; k < MaxConditions; k++) configuration.cond[k] = '0;
      configuration.cond[0].enable = 1;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        configuration.cond[0].slot_mask[s] = 1'b1;
        configuration.cond[0].cmp_mask[s]  = 4'hF;
      end
      configuration.trigger_branch(BR_COND, 0);
      configuration.num_states_used = 1;
      configuration.single_shot = 0;
      configuration.holdoff_length_lo = build.spc;
      configuration.holdoff_length_hi = 0;
    endfunction

    // Single shot and longer holdoffs now and then, so commits also land in
    // DONE and HOLDOFF
    function void draw_sequence();
      configuration.single_shot = chance(15);
      configuration.holdoff_length_lo = chance(70) ? build.spc : pick(build.spc, 600);
    endfunction

    function void change_slot(int unsigned s, lvt_slot_setup setup);
      configuration.slots[s] = setup;
      set_comparators(s);
    endfunction

    // SET-UP
    function void make_configuration();
      lvt_slot_setup setup;
      proto_e order[5] = '{PROTO_UART, PROTO_LIN, PROTO_CAN, PROTO_SPI, PROTO_I2C};
      configuration = base.new_config(PROTO_UART, 0);
      configuration.finish();
      foreach (configuration.glitch[ch]) configuration.glitch[ch] = 0;
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) configuration.cmp[s][c] = '0;
      end
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        setup = copy_setup(configuration.slots[s]);
        setup.clock_invert = 0;
        setup.data_invert = 0;
        setup.select_invert = 0;
        set_async(setup, PROTO_UART, short_period());
        set_spi(setup);
        set_i2c(setup);
        if (s >= build.num_slots) begin
          setup.proto = PROTO_OFF;
          configuration.slots[s] = setup;
          continue;
        end
        case (order[s%5])
          PROTO_SPI: set_spi(setup);
          PROTO_I2C: set_i2c(setup);
          default: set_async(setup, order[s%5], short_period());
        endcase
        for (int unsigned role = 0; role < 4; role++) lane_channel[s][role] = 4 * lane_of(s) + role;

        // A listening slot reads the lane's select line as data and its data
        // line as clock
        if (s >= lanes) begin
          lane_channel[s][LineClock]  = 4 * lane_of(s) + LineData;
          lane_channel[s][LineData]   = 4 * lane_of(s) + LineSelect;
          lane_channel[s][LineSelect] = 4 * lane_of(s) + LineClock;
        end
        for (int l = 0; l < NumLines; l++) setup.channel[l] = lane_channel[s][l];
        spare_channel[s] = lane_channel[s][3];
        change_slot(s, setup);
      end
      set_tree();
    endfunction

    // LANE TRAFFIC
    function bit lane_quiet(int unsigned lane);
      for (int unsigned role = 0; role < 4; role++) begin
        if (env.stim.change_time[4*lane+role].size() > 0) return 0;
      end
      return 1;
    endfunction

    function longint unsigned lane_end(int unsigned lane);
      longint unsigned latest;
      latest = env.stim.now;
      for (int unsigned role = 0; role < 4; role++) begin
        if (env.stim.last_time(4 * lane + role) + 1 > latest)
          latest = env.stim.last_time(4 * lane + role) + 1;
      end
      return latest;
    endfunction

    function void stop_lane(int unsigned lane);
      if (frame_gen[lane] != null) begin
        frame_gen[lane].frames_left = 0;
        frame_gen[lane] = null;
      end
      foreach (toggles[lane][i]) toggles[lane][i].frames_left = 0;
      toggles[lane].delete();
    endfunction

    function lvt_toggle_gen toggle(int unsigned lane, int unsigned channel, int unsigned shortest,
                                   int unsigned longest, longint unsigned start_at);
      lvt_slot_setup lines;
      lvt_toggle_gen gen;
      lines = new();
      lines.proto = PROTO_OFF;
      foreach (lines.channel[l]) lines.channel[l] = channel;
      gen = new(env.stim, lines, zeros, channel, shortest, longest, start_at);
      env.gens.push_back(gen);
      toggles[lane].push_back(gen);
      return gen;
    endfunction

    // Frames of the slot's own protocol, after its lines go to their idle
    // levels. An OFF slot's lane gets slow toggles on its data line.
    function void start_frames(int unsigned s);
      lvt_slot_setup setup;
      longint unsigned at_sample;
      int unsigned lane;
      lane  = lane_of(s);
      setup = configuration.slots[s];
      stop_lane(lane);
      if (setup.proto == PROTO_OFF) begin
        void'(toggle(lane, setup.channel[LineData], 1, 200, env.stim.now));
        return;
      end
      at_sample = lane_end(lane);
      case (setup.proto)
        PROTO_SPI: begin
          void'(env.stim.put(setup.channel[LineClock], at_sample, setup.cpol));
          void'(env.stim.put(setup.channel[LineSelect], at_sample, !setup.cs_high));
        end
        PROTO_I2C: begin
          void'(env.stim.put(setup.channel[LineClock], at_sample, 1'b1));
          void'(env.stim.put(setup.channel[LineData], at_sample, 1'b1));
        end
        default: void'(env.stim.put(setup.channel[LineData], at_sample, 1'b1));
      endcase
      frame_gen[lane] = new_bus_gen(env.stim, setup, zeros);
      frame_gen[lane].frames_left = 1 << 20;
      env.gens.push_back(frame_gen[lane]);
    endfunction

    // Fast toggles on the clock, data and select channels of a slot. The
    // select line may instead sit at one level or toggle slowly.
    function void fast_lines(int unsigned s, longint unsigned start_at);
      lvt_slot_setup setup;
      int unsigned lane;
      int unsigned mode;
      setup = configuration.slots[s];
      lane  = lane_of(s);
      void'(toggle(lane, setup.channel[LineClock], 1, 3, start_at));
      void'(toggle(lane, setup.channel[LineData], 1, 3, start_at));
      mode = pick(0, 2);
      if (mode == 0) void'(toggle(lane, setup.channel[LineSelect], 1, 3, start_at));
      else if (mode == 1) void'(toggle(lane, setup.channel[LineSelect], 4, 24, start_at));
    endfunction

    // CLOCK STEPS
    function void inspect();
      record_t record;
      string proto;
      int unsigned index;
      while (inspected < env.acq.captured) begin
        index = env.acq.entries.size() - int'(env.acq.captured - inspected);
        inspected++;
        if (index >= env.acq.entries.size()) continue;
        record = env.acq.entries[index].record;
        if (record.field inside {[1 : 5]}) proto = "UART";
        else if (record.field inside {[8 : 9]}) proto = "SPI";
        else if (record.field inside {[12 : 18]}) proto = "I2C";
        else if (record.field inside {[20 : 28]}) proto = "LIN";
        else if (record.field inside {[32 : 45]}) proto = "CAN";
        else proto = "bit-rate error";
        if (records_of.exists(proto)) records_of[proto]++;
        else records_of[proto] = 1;
      end
    endfunction

    function void prune();
      for (int i = env.gens.size() - 1; i >= 0; i--) begin
        if (env.gens[i].frames_left == 0) begin
          put_failures += env.gens[i].put_failures;
          env.gens.delete(i);
        end
      end
    endfunction

    task step();
      env.tick();
      inspect();
    endtask

    task steps(int unsigned count);
      repeat (count) step();
    endtask

    task run_words(int unsigned count);
      longint unsigned target;
      target = env.scoreboard.words + count;
      while (env.scoreboard.words < target) step();
    endtask

    task wait_lane(int unsigned lane);
      longint unsigned limit;
      limit = env.clock + 40000;
      while (!lane_quiet(lane) && env.clock < limit) step();
      if (!lane_quiet(lane)) env.error($sformatf("lane %0d still busy after 40,000 clocks", lane));
    endtask

    // Every clock carries a word until the next draw
    task no_bubbles();
      env.driver.bubble_percent = 0;
      env.driver.bubbles_pending = 0;
    endtask

    function void draw_bubbles();
      if (chance(40)) begin
        env.driver.bubble_percent = pick(10, 40);
        env.driver.bubble_burst   = pick(1, 4);
      end else begin
        env.driver.bubble_percent = 0;
      end
    endfunction

    // COMMITS
    function string describe(lvt_slot_setup setup);
      string text;
      text = $sformatf("%s lines %0d/%0d/%0d", setup.proto.name(), setup.channel[LineClock],
                       setup.channel[LineData], setup.channel[LineSelect]);
      case (setup.proto)
        PROTO_SPI:
        text = {text, $sformatf(" cpol %0d cpha %0d cs high %0d, %0d bits", setup.cpol, setup.cpha,
                                setup.cs_high, setup.word_bits)};
        PROTO_I2C: ;
        PROTO_OFF: ;
        default:
        text = {
          text,
          $sformatf(
              " T %0d+%0d/256 SP %0d+%0d/256 SJW %0d, %0d bits, parity %0d, stop %0d",
              setup.period_int,
              setup.period_frac,
              setup.sample_int,
              setup.sample_frac,
              setup.sjw,
              setup.data_bits,
              setup.parity,
              setup.stop2 + 1
          )
        };
      endcase
      return text;
    endfunction

    // What a commit changes in each slot, with a log line per changed slot
    function void classify(lvt_slot_setup earlier[MaxSlots]);
      lvt_slot_setup now;
      bit lines_moved;
      $display("clock %0d (%0t): commit %0d (%s), first new word %0d, arm state before %0d",
               last_arm_clock, $realtime, env.commits, doing, env.scoreboard.flush_words,
               arm_before);
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        now = configuration.slots[s];
        if (now != earlier[s])
          $display("  slot %0d: %s -> %s", s, describe(earlier[s]), describe(now));
        lines_moved = 0;
        foreach (now.channel[l]) if (now.channel[l] != earlier[s].channel[l]) lines_moved = 1;
        if (earlier[s].asynchronous() && now.asynchronous()) begin
          if (earlier[s].proto != now.proto)
            note($sformatf("async %s->%s", earlier[s].proto.name(), now.proto.name()));
          if (earlier[s].period_int >= 1 << 16 && now.period_int == 8) note("period 2^16 or more -> 8");
          if (earlier[s].period_int < 1 << 16 && now.period_int >= 1 << 16)
            note("period up to 2^16 or more");
          if (earlier[s].period_int == 8 && now.period_int == 16) note("period 8 -> 16");
          if (earlier[s].proto == now.proto && earlier[s].period_int == now.period_int &&
              (earlier[s].sample_int != now.sample_int || earlier[s].sjw != now.sjw))
            note("sample point or SJW");
          if (earlier[s].proto == PROTO_UART && now.proto == PROTO_UART &&
              (earlier[s].data_bits != now.data_bits || earlier[s].parity != now.parity ||
               earlier[s].stop2 != now.stop2))
            note("UART format");
        end
        if (earlier[s].proto == PROTO_SPI && now.proto == PROTO_SPI) begin
          if (earlier[s].cpol != now.cpol) note("SPI CPOL");
          if (earlier[s].cpha != now.cpha) note("SPI CPHA");
          if (earlier[s].cs_high != now.cs_high) note("SPI select polarity");
          if (lines_moved) note("SPI lines moved");
        end
        if (earlier[s].proto == PROTO_I2C && now.proto == PROTO_I2C && lines_moved)
          note("I2C lines moved");
        if (earlier[s].proto == PROTO_SPI && now.proto == PROTO_I2C) note("SPI->I2C");
        if (earlier[s].proto == PROTO_I2C && now.proto == PROTO_SPI) note("I2C->SPI");
        if (earlier[s].proto != PROTO_OFF && now.proto == PROTO_OFF) note("slot OFF");
        if (earlier[s].proto == PROTO_OFF && now.proto != PROTO_OFF) note("slot back from OFF");
      end
    endfunction

    // Registers whose shadow differs from the configuration
    function void changes(ref bit [31:0] target[int unsigned]);
      bit [31:0] all[int unsigned];
      configuration.put_all(all);
      foreach (all[addr]) begin
        if (env.image.regs.exists(addr) && env.image.regs[addr] == all[addr]) continue;
        target[addr] = all[addr];
      end
    endfunction

    function int unsigned post_changes();
      bit [31:0] target[int unsigned];
      changes(target);
      foreach (target[addr]) void'(env.post(1, 12'(addr), target[addr], 4'hF));
      return target.size();
    endfunction

    // ARM with the shadows already written. The STATUS read after it is
    // checked on completion.
    task arm_now(bit read_status, output longint unsigned clock);
      lvt_apb_req request;
      string state;
      arm_before = env.scoreboard.model.arm_state();
      case (env.scoreboard.model.arm_state())
        ARM_DISARMED: state = "DISARMED";
        ARM_ARMED: state = "ARMED";
        ARM_HOLDOFF: state = "HOLDOFF";
        default: state = "DONE";
      endcase
      note({"commit from ", state});
      note((env.driver.bubble_percent != 0 || env.driver.bubbles_pending != 0) ?
               "commit with bubbles" : "commit with a word every clock");
      request = env.post(1, AddrCtrl, CtrlArm, 4'hF);
      while (!request.done) step();
      clock = request.clock;
      last_arm_clock = clock;
      if (read_status) void'(env.post(0, AddrStatus, 0, 0));
    endtask

    // Other slots change with the focus slot now and then, in protocol,
    // timing or format, on the lines they have
    function void background(int unsigned focus);
      lvt_slot_setup setup;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        changed[s] = 0;
        if (s == focus || !chance(30)) continue;
        setup = copy_setup(configuration.slots[s]);
        case (pick(0, 5))
          0: set_async(setup, PROTO_UART, short_period());
          1: set_async(setup, PROTO_LIN, short_period());
          2: set_async(setup, PROTO_CAN, short_period());
          3: set_spi(setup);
          4: set_i2c(setup);
          default: set_period(setup, setup.period_int, 0);
        endcase
        change_slot(s, setup);
        changed[s] = 1;
      end
    endfunction

    // A commit is staged first: the focus slot's new setup, background
    // changes of the other slots and the shadow writes, with a DISARM ahead
    // of one commit in five. It is fired later, when the stimulus reaches
    // `at_sample` (0 for at once).
    lvt_slot_setup staged_from[MaxSlots];
    bit changed[MaxSlots];

    task stage(int unsigned focus, lvt_slot_setup setup);
      lvt_apb_req request;
      for (int unsigned s = 0; s < MaxSlots; s++) staged_from[s] = configuration.slots[s];
      change_slot(focus, setup);
      background(focus);
      draw_sequence();
      if (chance(20)) begin
        request = env.post(1, AddrCtrl, CtrlDisarm, 4'hF);
        while (!request.done) step();
        steps(pick(0, 30));
      end
      void'(post_changes());
      env.wait_apb();
    endtask

    task fire(longint unsigned at_sample, bit read_status, output longint unsigned clock);
      if (at_sample != 0) begin
        if (env.stim.now > at_sample)
          env.error($sformatf("commit planned at sample %0d, stimulus already at %0d", at_sample,
                              env.stim.now));
        while (env.stim.now < at_sample) step();
      end
      arm_now(read_status, clock);
      classify(staged_from);
      for (int unsigned s = 0; s < lanes; s++) begin
        if (changed[s]) start_frames(s);
      end
    endtask

    // Three commits in ten are followed by a second one, and the STATUS
    // read is left out after the first so that the two can be 2 clocks apart
    task commit(int unsigned focus, lvt_slot_setup setup, bit allow_second);
      longint unsigned clock;
      bit second;
      second = allow_second && chance(30);
      stage(focus, setup);
      fire(0, !second, clock);
      if (second) second_commit(focus, chance(40));
    endtask

    // A second commit 2 to 40 clocks after the first. With `stall`, bubbles
    // follow the first ARM, so the second lands before the first epoch's
    // restart word is accepted.
    task second_commit(int unsigned focus, bit stall);
      lvt_slot_setup earlier[MaxSlots];
      lvt_slot_setup setup;
      bit [31:0] target[int unsigned];
      longint unsigned first;
      longint unsigned words;
      longint unsigned clock;
      int unsigned spacing;
      int unsigned busy;
      first = last_arm_clock;
      words = env.scoreboard.flush_words;
      spacing = chance(50) ? pick(2, 5) : pick(6, 40);
      if (stall) env.driver.bubbles_pending = spacing + pick(1, 8);
      for (int unsigned s = 0; s < MaxSlots; s++) earlier[s] = configuration.slots[s];
      setup = copy_setup(configuration.slots[focus]);
      case (pick(0, 4))
        0, 1: setup = null;
        2: if (setup.asynchronous()) set_period(setup, setup.period_int, 0);
        3: if (setup.proto == PROTO_SPI) setup.cpha = !setup.cpha;
        default: begin
          if (setup.asynchronous())
            set_async(setup, chance(50) ? PROTO_LIN : PROTO_UART, short_period());
          else if (setup.proto == PROTO_SPI) set_i2c(setup);
          else set_spi(setup);
        end
      endcase
      if (setup != null) change_slot(focus, setup);
      changes(target);
      busy = 2 * (target.size() + 1);
      if (spacing > busy) steps(spacing - busy);
      void'(post_changes());
      arm_now(1, clock);
      classify(earlier);
      spacing = int'(clock - first);
      if (spacing <= 5) note("second commit 2 to 5 clocks after the first");
      else if (spacing <= 40) note("second commit 6 to 40 clocks after the first");
      else note("second commit more than 40 clocks after the first");
      if (env.scoreboard.flush_words == words) note("second commit before the first restart word");
      if (target.size() == 0) note("second commit with no change");
    endtask

    // Prepares the focus slot: the protocol given, on its own lines, with
    // frames running, committed now when it differs
    task prepare(int unsigned s, proto_e proto, int unsigned period = 0);
      lvt_slot_setup setup;
      if (configuration.slots[s].proto == proto &&
          (period == 0 || configuration.slots[s].period_int == period))
        return;
      setup = copy_setup(configuration.slots[s]);
      case (proto)
        PROTO_SPI: set_spi(setup);
        PROTO_I2C: set_i2c(setup);
        default: set_async(setup, proto, (period != 0) ? period : short_period());
      endcase
      commit(s, setup, 1);
      start_frames(s);
      run_words(pick(20, 80));
    endtask

    // Sample of the first word after the ARM when the ARM is posted once
    // the stimulus reaches `at_sample`, with a word in every clock
    function longint unsigned restart_sample(longint unsigned at_sample);
      return at_sample + 2 * build.spc;
    endfunction

    function bit restart_as_planned(longint unsigned planned, string what);
      longint unsigned actual;
      actual = stim_base + env.scoreboard.flush_words * build.spc;
      if (actual == planned) return 1;
      env.error($sformatf("%s: restart word at stimulus sample %0d, planned at %0d", what, actual,
                          planned));
      return 0;
    endfunction

    // First word boundary at least `lead` samples ahead
    function longint unsigned boundary_after(longint unsigned at_sample, longint unsigned lead);
      return ((at_sample + lead + build.spc - 1) / build.spc) * build.spc;
    endfunction

    function longint unsigned break_length(int unsigned s);
      return longint'($ceil(11.0 * configuration.slots[s].period_real()));
    endfunction

    // KINDS
    // Swaps among UART, LIN and CAN in mid-frame, each ordered pair in turn
    task async_swap(int unsigned s);
      proto_e from[6] = '{PROTO_UART, PROTO_LIN, PROTO_LIN, PROTO_CAN, PROTO_UART, PROTO_CAN};
      proto_e to[6] = '{PROTO_LIN, PROTO_UART, PROTO_CAN, PROTO_LIN, PROTO_CAN, PROTO_UART};
      lvt_slot_setup setup;
      int unsigned pair;
      pair = next("async swap", 6);
      prepare(s, from[pair]);
      run_words(pick(10, 120));
      setup = copy_setup(configuration.slots[s]);
      set_async(setup, to[pair], short_period());
      commit(s, setup, 1);
      start_frames(s);
    endtask

    // T of 2^16 or more with the data line toggling, then 8, then 16
    task period_jump(int unsigned s);
      proto_e order[3] = '{PROTO_UART, PROTO_LIN, PROTO_CAN};
      int unsigned big[4] = '{1 << 20, 1 << 20, PeriodTop, 1 << 16};
      lvt_slot_setup setup;
      int unsigned lane;
      lane = lane_of(s);
      prepare(s, order[next("period jump", 3)], 8 + 8 * pick(0, 1));
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      void'(toggle(lane, configuration.slots[s].channel[LineData], chance(50) ? 1 : 4,
                   chance(50) ? 3 : 40, env.stim.now));

      setup = copy_setup(configuration.slots[s]);
      set_period(setup, big[pick(0, 3)], chance(50));
      commit(s, setup, 0);
      run_words(pick(10, 60));

      setup = copy_setup(configuration.slots[s]);
      set_period(setup, 8, 0);
      commit(s, setup, 1);
      run_words(pick(5, 40));

      setup = copy_setup(configuration.slots[s]);
      set_period(setup, 16, 1);
      commit(s, setup, 0);
      run_words(pick(2, 20));
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    task timing(int unsigned s);
      proto_e order[3] = '{PROTO_CAN, PROTO_LIN, PROTO_UART};
      lvt_slot_setup setup;
      prepare(s, order[next("timing", 3)]);
      run_words(pick(10, 120));
      setup = copy_setup(configuration.slots[s]);
      set_period(setup, setup.period_int, 0);
      commit(s, setup, 1);
      start_frames(s);
    endtask

    task uart_format(int unsigned s);
      lvt_slot_setup setup;
      prepare(s, PROTO_UART);
      run_words(pick(10, 120));
      setup = copy_setup(configuration.slots[s]);
      setup.data_bits = 5 + (setup.data_bits - 5 + pick(1, 4)) % 5;
      setup.parity = pick(0, 4);
      setup.stop2 = !setup.stop2;
      commit(s, setup, 1);
      start_frames(s);
    endtask

    // The data line is held low for longer than a LIN break, and the commit
    // moves the slot's data line to its spare channel, which toggles in the
    // words before the restart word. Both channels are low from the sample
    // before the restart word through that word, because the specification
    // leaves the first word after a change of line selection undefined.
    task data_move(int unsigned s);
      proto_e from[4] = '{PROTO_LIN, PROTO_LIN, PROTO_UART, PROTO_CAN};
      proto_e to[3] = '{PROTO_LIN, PROTO_UART, PROTO_CAN};
      lvt_slot_setup setup;
      lvt_toggle_gen mover;
      longint unsigned low_end;
      longint unsigned at_sample;
      longint unsigned restart;
      longint unsigned clock;
      int unsigned lane;
      int unsigned old_data;
      lane = lane_of(s);
      prepare(s, from[next("data move from", 4)]);
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      no_bubbles();

      old_data = configuration.slots[s].channel[LineData];
      void'(env.stim.put(old_data, env.stim.now, 1'b0));
      void'(env.stim.put(spare_channel[s], env.stim.now, 1'b1));
      low_end = env.stim.now + break_length(s) + pick(8, 200);
      setup = copy_setup(configuration.slots[s]);
      set_async(setup, to[next("data move to", 3)], short_period());
      setup.channel[LineData] = spare_channel[s];
      spare_channel[s] = old_data;
      stage(s, setup);

      at_sample = boundary_after((low_end > env.stim.now) ? low_end : env.stim.now, 8 * build.spc);
      restart = restart_sample(at_sample);
      mover = toggle(lane, setup.channel[LineData], 1, pick(2, 5),
                     restart - 6 * build.spc - pick(0, 8));
      mover.steady_from = restart - 1;
      mover.steady_to = restart + build.spc;
      mover.steady_level = 1'b0;
      mover.logging = 1;
      fire(at_sample, 1, clock);
      if (restart_as_planned(restart, "data line move")) begin
        note("data move after a break-length low");
        if (mover.falling_first(restart - 4 * build.spc, restart, build.spc) > 0)
          note("data move, first edge falling in a stale word");
      end
      run_words(pick(4, 30));
      if (chance(50)) void'(env.stim.put(old_data, lane_end(lane), 1'b1));
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    // UART, LIN or CAN into SPI or I2C with the lines toggling every 1 to 3
    // samples. In half the cases the data line is first held low for longer
    // than a break, and in half of those the commit comes while it is still
    // low, so the line rises only under the new protocol. Half the entries
    // leave again for UART, LIN or CAN while the lines toggle.
    task enter_sync(int unsigned s);
      proto_e from[3] = '{PROTO_UART, PROTO_LIN, PROTO_CAN};
      lvt_slot_setup setup;
      longint unsigned start_at;
      int unsigned lane;
      int unsigned entry;
      bit low;
      bit across;
      string key;
      lane  = lane_of(s);
      entry = next("enter sync", 6);
      prepare(s, from[entry/2]);
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      start_at = env.stim.now;
      low = chance(50);
      across = low && chance(50);
      if (low) begin
        void'(env.stim.put(configuration.slots[s].channel[LineData], start_at, 1'b0));
        start_at += break_length(s) + pick(8, 100);
      end
      if (!across) fast_lines(s, start_at);
      while (env.stim.now < start_at) step();
      if (!across) run_words(pick(3, 20));

      setup = copy_setup(configuration.slots[s]);
      if (entry % 2 == 0) set_spi(setup);
      else set_i2c(setup);
      commit(s, setup, 1);
      key = $sformatf("fast entry %s->%s", from[entry/2].name(), setup.proto.name());
      note(key);
      if (across) begin
        note({key, " with the line still low"});
        fast_lines(s, lane_end(lane) + pick(1, 6));
      end
      run_words(pick(10, 80));

      if (chance(50)) begin
        key = $sformatf("fast exit %s->", setup.proto.name());
        setup = copy_setup(configuration.slots[s]);
        set_async(setup, from[next("exit sync", 3)], short_period());
        commit(s, setup, 1);
        note({key, "async"});
        if (low) note({key, "async after a break-length low"});
        run_words(pick(5, 40));
      end
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    // SPI polarity, phase, select polarity and word changes, and SPI to I2C
    // and back, on fast lines
    task sync_change(int unsigned s);
      lvt_slot_setup setup;
      int unsigned lane;
      int unsigned change;
      lane = lane_of(s);
      change = next("sync change", 6);
      prepare(s, (change == 5) ? PROTO_I2C : PROTO_SPI);
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      fast_lines(s, env.stim.now);
      run_words(pick(3, 20));

      setup = copy_setup(configuration.slots[s]);
      case (change)
        0: setup.cpol = !setup.cpol;
        1: setup.cpha = !setup.cpha;
        2: setup.cs_high = !setup.cs_high;
        3: begin
          setup.cpol = !setup.cpol;
          setup.cpha = !setup.cpha;
          setup.word_bits = pick(4, 32);
          setup.msb_first = !setup.msb_first;
        end
        4: set_i2c(setup);
        default: set_spi(setup);
      endcase
      commit(s, setup, 1);
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    // The lines of an SPI or I2C slot move among the lane's channels, which
    // toggle every 1 to 3 samples except from the sample before the restart
    // word through that word
    task sync_move(int unsigned s);
      lvt_slot_setup setup;
      lvt_toggle_gen gen[4];
      longint unsigned at_sample;
      longint unsigned restart;
      longint unsigned clock;
      int unsigned lane;
      int unsigned order[$];
      bit level;
      lane = lane_of(s);
      prepare(s, (next("sync move", 2) == 0) ? PROTO_SPI : PROTO_I2C);
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      no_bubbles();
      for (int unsigned role = 0; role < 4; role++) begin
        gen[role] = toggle(lane, 4 * lane + role, 1, 3, env.stim.now);
      end

      setup = copy_setup(configuration.slots[s]);
      for (int unsigned role = 0; role < 4; role++) order.push_back(4 * lane + role);
      do order.shuffle();
      while (order[LineClock] == setup.channel[LineClock] &&
             order[LineData] == setup.channel[LineData] &&
             order[LineSelect] == setup.channel[LineSelect]);
      for (int l = 0; l < NumLines; l++) setup.channel[l] = order[l];
      spare_channel[s] = order[3];
      if (setup.proto == PROTO_SPI && chance(50)) setup.cpol = !setup.cpol;
      stage(s, setup);

      at_sample = boundary_after(env.stim.now, 6 * build.spc + pick(0, 10 * build.spc));
      restart = restart_sample(at_sample);
      level = chance(50);
      foreach (gen[role]) begin
        gen[role].steady_from = restart - 1;
        gen[role].steady_to = restart + build.spc;
        gen[role].steady_level = level;
      end
      fire(at_sample, 1, clock);
      void'(restart_as_planned(restart, "sync line move"));
      run_words(pick(10, 60));
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    // OFF and back. Half the time the slot runs LIN with the data line held
    // low for longer than a break, and the lines toggle while it is OFF.
    // Otherwise frames run on, and the slot comes back a few clocks or a
    // few words after the OFF commit, within a few clocks until that has
    // been seen once.
    task off_back(int unsigned s);
      proto_e back[5] = '{PROTO_LIN, PROTO_UART, PROTO_CAN, PROTO_SPI, PROTO_I2C};
      lvt_slot_setup setup;
      longint unsigned low_end;
      longint unsigned first;
      int unsigned lane;
      bit low;
      lane = lane_of(s);
      low  = next("off back", 2) == 0;
      if (low) begin
        prepare(s, PROTO_LIN);
        run_words(pick(10, 60));
        stop_lane(lane);
        wait_lane(lane);
        void'(env.stim.put(configuration.slots[s].channel[LineData], env.stim.now, 1'b0));
        low_end = env.stim.now + break_length(s) + pick(8, 100);
        while (env.stim.now < low_end) step();
      end else begin
        run_words(pick(10, 80));
      end

      setup = copy_setup(configuration.slots[s]);
      setup.proto = PROTO_OFF;
      commit(s, setup, 0);
      first = last_arm_clock;
      if (low) begin
        run_words(pick(1, 20));
        void'(env.stim.put(configuration.slots[s].channel[LineData], lane_end(lane), 1'b1));
        fast_lines(s, lane_end(lane) + pick(1, 6));
        run_words(pick(1, 20));
      end else if (!seen.exists("OFF and back 40 clocks or less apart")) begin
        steps(pick(0, 4));
      end else if (chance(50)) begin
        steps(pick(0, 30));
      end else begin
        run_words(pick(5, 60));
      end

      setup = copy_setup(configuration.slots[s]);
      case (back[next(low ? "off back low" : "off back frames", 5)])
        PROTO_SPI: set_spi(setup);
        PROTO_I2C: set_i2c(setup);
        PROTO_LIN: set_async(setup, PROTO_LIN, short_period());
        PROTO_UART: set_async(setup, PROTO_UART, short_period());
        default: set_async(setup, PROTO_CAN, short_period());
      endcase
      commit(s, setup, 1);
      note(low ? "OFF and back after a break-length low" : "OFF and back with frames");
      if (last_arm_clock - first <= 40) note("OFF and back 40 clocks or less apart");
      run_words(pick(5, 40));
      stop_lane(lane);
      wait_lane(lane);
      start_frames(s);
    endtask

    // Two commits 2 to 40 clocks apart that both change the slot, with a
    // stall after the first in half the cases
    task double_commit(int unsigned s);
      proto_e order[5] = '{PROTO_UART, PROTO_SPI, PROTO_LIN, PROTO_I2C, PROTO_CAN};
      lvt_slot_setup setup;
      longint unsigned clock;
      bit stall;
      stall = next("double", 2) == 0;
      if (stall) draw_bubbles();
      else no_bubbles();
      run_words(pick(10, 80));
      setup = copy_setup(configuration.slots[s]);
      case (order[next("double proto", 5)])
        PROTO_SPI: set_spi(setup);
        PROTO_I2C: set_i2c(setup);
        PROTO_UART: set_async(setup, PROTO_UART, short_period());
        PROTO_LIN: set_async(setup, PROTO_LIN, short_period());
        default: set_async(setup, PROTO_CAN, short_period());
      endcase
      stage(s, setup);
      fire(0, 0, clock);
      second_commit(s, stall);
      start_frames(s);
    endtask

    // RUN
    task stale_window();
      kind_e kind;
      int unsigned rounds;
      int unsigned s;
      string required[$];
      proto_e order[3] = '{PROTO_UART, PROTO_LIN, PROTO_CAN};

      make_configuration();
      env.drain();
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        void'(env.stim.put(ch, env.stim.now, 1'b1));
      end
      env.run_words(4);
      env.write_config(configuration, 0);
      env.arm();
      env.apb.idle_percent = 0;
      stim_base = env.stim.now - env.scoreboard.words * build.spc;
      inspected = env.acq.captured;
      for (int unsigned lane = 0; lane < lanes; lane++) start_frames(lane);
      run_words(100);

      rounds = base.plusarg("ROUNDS", 500);
      for (int unsigned round = 0; round < rounds; round++) begin
        kind = kind_e'(round % KIND_COUNT);
        s = (round / KIND_COUNT + round) % lanes;
        doing = $sformatf("round %0d, %s on slot %0d", round, kind.name(), s);
        if (!(kind inside {KIND_DATA_MOVE, KIND_SYNC_MOVE, KIND_DOUBLE})) draw_bubbles();
        case (kind)
          KIND_ASYNC_SWAP: async_swap(s);
          KIND_PERIOD_JUMP: period_jump(s);
          KIND_TIMING: timing(s);
          KIND_UART_FORMAT: uart_format(s);
          KIND_DATA_MOVE: data_move(s);
          KIND_ENTER_SYNC: enter_sync(s);
          KIND_SYNC_CHANGE: sync_change(s);
          KIND_SYNC_MOVE: sync_move(s);
          KIND_OFF_BACK: off_back(s);
          default: double_commit(s);
        endcase
        if (round % 4 == 3) begin
          void'(env.post(0, AddrRearmTsLo, 0, 0));
          void'(env.post(0, AddrRearmTsHi, 0, 0));
        end
        prune();
        run_words(pick(20, 100));
      end

      for (int unsigned lane = 0; lane < lanes; lane++) stop_lane(lane);
      prune();
      env.drain();

      foreach (seen[key]) $display("stale window: %0d x %s", seen[key], key);
      foreach (records_of[key]) $display("stale window: %0d records of %s", records_of[key], key);
      $display("stale window: %0d rounds, %0d commits, %0d records matched, %0d dropped by flushes",
               rounds, env.commits, env.scoreboard.matched, env.scoreboard.dropped);
      if (put_failures != 0)
        env.error($sformatf("generators scheduled %0d changes out of order", put_failures));

      // Corners that the run must reach
      foreach (order[i]) begin
        foreach (order[j]) begin
          if (i != j) required.push_back($sformatf("async %s->%s", order[i].name(), order[j].name()));
        end
        required.push_back($sformatf("fast entry %s->PROTO_SPI", order[i].name()));
        required.push_back($sformatf("fast entry %s->PROTO_I2C", order[i].name()));
      end
      required.push_back("fast exit PROTO_SPI->async after a break-length low");
      required.push_back("fast exit PROTO_I2C->async after a break-length low");
      required.push_back("period 2^16 or more -> 8");
      required.push_back("period 8 -> 16");
      required.push_back("period up to 2^16 or more");
      required.push_back("sample point or SJW");
      required.push_back("UART format");
      required.push_back("data move after a break-length low");
      required.push_back("data move, first edge falling in a stale word");
      required.push_back("SPI CPOL");
      required.push_back("SPI CPHA");
      required.push_back("SPI select polarity");
      required.push_back("SPI->I2C");
      required.push_back("I2C->SPI");
      required.push_back("SPI lines moved");
      required.push_back("I2C lines moved");
      required.push_back("OFF and back after a break-length low");
      required.push_back("OFF and back with frames");
      required.push_back("OFF and back 40 clocks or less apart");
      required.push_back("second commit 2 to 5 clocks after the first");
      required.push_back("second commit 6 to 40 clocks after the first");
      required.push_back("second commit before the first restart word");
      required.push_back("commit from DISARMED");
      required.push_back("commit from ARMED");
      required.push_back("commit with bubbles");
      required.push_back("commit with a word every clock");
      foreach (required[i]) begin
        if (!seen.exists(required[i])) env.error($sformatf("never reached: %s", required[i]));
      end
      foreach (order[i]) begin
        if (!records_of.exists(order[i].name().substr(6, order[i].name().len() - 1)))
          env.error($sformatf("no record from a %s field", order[i].name()));
      end
      if (!records_of.exists("SPI")) env.error("no record from an SPI field");
      if (!records_of.exists("I2C")) env.error("no record from an I2C field");
    endtask

    task run(string name, output bit found);
      found = 1;
      case (name)
        "stale_window": stale_window();
        default: found = 0;
      endcase
    endtask
  endclass
