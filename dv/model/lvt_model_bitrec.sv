class lvt_model_bitrec;

  int unsigned slot;
  int unsigned spc;
  lvt_model_cfg cfg;

  // decision floor
  bit has_last;
  longint last_decision;

  // restart
  bit restarting;  // the next word is the restart word
  longint restart_base;

  // async bit timing, times in 1/256 sample
  bit hunting;
  longint hunt_after;  // hunting takes falling edges after this sample
  int unsigned bit_index;
  int unsigned frame_bits;
  longint bit_start;  // B_i of the last decision
  longint nominal_start;  // Bn
  longint window_end;  // dn
  longint next_start;  // B_(i+1)
  longint next_decision;  // d_(i+1)
  bit resynced;
  bit first_after_sync;

  // UART idle wait after a restart
  bit idle_wait;
  longint idle_from;  // first sample of the current high run, -1 when low

  // LIN break
  longint low_from;  // falling edge of the current low period, -1 when none

  // UART and LIN start candidates, pending start decisions in edge order
  longint candidate_edge[$];
  longint candidate_decision[$];

  // false starts of the last word, for tracing only
  longint false_starts[$];

  // CAN hard sync
  longint recessive_run;  // high samples since the last rising edge, saturated at H

  // I2C
  bit captured;
  bit capture_valid;

  // +MODEL_TRACE_FROM and +MODEL_TRACE_TO print the words in that sample range
  longint trace_from;
  longint trace_to;

  function new(int unsigned slot, lvt_build_t build);
    this.slot = slot;
    spc = build.spc;
    if (!$value$plusargs("MODEL_TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("MODEL_TRACE_TO=%d", trace_to)) trace_to = -1;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  // A restart forgets the last decision, so the first decision of an epoch
  // is never moved by the floor.
  function void restart();
    has_last = 0;
    last_decision = 0;
    restarting = 1;
    hunting = 1;
    hunt_after = -1;
    bit_index = 0;
    resynced = 0;
    first_after_sync = 0;
    idle_wait = 1;
    idle_from = -1;
    low_from = -1;
    candidate_edge.delete();
    candidate_decision.delete();
    recessive_run = 0;
    capture_valid = 0;
  endfunction

  static function longint floor_fixed(longint value);
    return value >>> FracW;
  endfunction

  static function longint ceil_fixed(longint value);
    return (value + (longint'(1) << FracW) - 1) >>> FracW;
  endfunction

  // H = ceil(9.5 T) in whole samples
  function longint idle_threshold();
    return (cfg.period_fixed[slot] * 19 + 511) >>> (FracW + 1);
  endfunction

  function longint apply_floor(longint sample);
    if (has_last && sample < last_decision + DecisionFloor) return last_decision + DecisionFloor;
    return sample;
  endfunction

  function void emit(ref lvt_model_decision_t decisions[$], input longint sample, input bit value,
                     input bit sof);
    lvt_model_decision_t decision;
    decision.sample = sample;
    decision.value = value;
    decision.sof = sof;
    decisions.push_back(decision);
    has_last = 1;
    last_decision = sample;
  endfunction

  static function void add_marker(ref lvt_model_marker_t markers[$], input longint sample,
                                  input marker_kind_e kind);
    lvt_model_marker_t marker;
    marker.sample = sample;
    marker.kind = kind;
    markers.push_back(marker);
  endfunction

  // WORD
  // level[line][pos] and previous[line] are the slot's line levels.
  function void run_word(input longint base, input bit level[NumLines][MaxSpc],
                         input bit previous[NumLines], ref lvt_model_decision_t decisions[$],
                         ref lvt_model_marker_t markers[$]);
    lvt_model_marker_t word_markers[$];

    decisions.delete();
    markers.delete();
    false_starts.delete();
    if (restarting) begin
      restarting = 0;
      restart_base = base;
      idle_from = base;
      if (cfg.proto[slot] == PROTO_CAN) start_bit(base);
    end
    case (cfg.proto[slot])
      PROTO_UART, PROTO_LIN, PROTO_CAN: run_async(base, level, previous, decisions, word_markers);
      PROTO_SPI: run_spi(base, level, previous, decisions, word_markers);
      PROTO_I2C: run_i2c(base, level, previous, decisions, word_markers);
      default: ;
    endcase

    // earliest two markers of the word
    foreach (word_markers[i]) begin
      if (i < NumMarkers) markers.push_back(word_markers[i]);
    end
    if (base >= trace_from && base <= trace_to) trace_word(base, level, decisions);
  endfunction

  function void trace_word(longint base, const ref bit level[NumLines][MaxSpc],
                           const ref lvt_model_decision_t decisions[$]);
    string text;
    text = "";
    for (int p = 0; p < spc; p++) text = {text, level[LineData][p] ? "1" : "0"};
    foreach (decisions[i]) begin
      text = {text, $sformatf(" d%0d:%0d%s", decisions[i].sample - base, decisions[i].value,
                              decisions[i].sof ? "s" : "")};
    end
    foreach (false_starts[i]) text = {text, $sformatf(" false%0d", false_starts[i] - base)};
    $display(
        "model slot %0d word at sample %0d: proto %0d T %0d/256 SP %0d/256, data %s, next start %0d/256, next decision %0d",
        slot, base, cfg.proto[slot], cfg.period_fixed[slot], cfg.sample_point_fixed[slot], text,
        next_start, next_decision);
  endfunction

  // ASYNC BIT TIMING
  function void schedule_next();
    nominal_start = bit_start + cfg.period_fixed[slot];
    window_end = floor_fixed(nominal_start + cfg.sample_point_fixed[slot]);
    next_start = nominal_start;
    next_decision = apply_floor(window_end);
    resynced = 0;
  endfunction

  function void hard_sync(longint sample);
    hunting = 0;
    bit_index = 0;
    first_after_sync = 1;
    next_start = sample << FracW;
    next_decision = apply_floor(floor_fixed(next_start + cfg.sample_point_fixed[slot]));
    resynced = 1;
  endfunction

  // CAN after a restart: bit 0 starts at the first sample of the restart
  // word, with no frame-start flag and no resync window before its decision.
  function void start_bit(longint sample);
    hunting = 0;
    bit_index = 0;
    first_after_sync = 0;
    next_start = sample << FracW;
    next_decision = apply_floor(floor_fixed(next_start + cfg.sample_point_fixed[slot]));
    resynced = 1;
  endfunction

  function void soft_resync(longint sample);
    longint phase;
    longint jump;
    phase = (sample << FracW) - nominal_start;
    jump  = cfg.sjw[slot] << FracW;
    if (phase <= jump && phase >= -jump) next_start = sample << FracW;
    else if (phase > 0) next_start = nominal_start + jump;
    else next_start = nominal_start - jump;
    next_decision = apply_floor(floor_fixed(next_start + cfg.sample_point_fixed[slot]));
    resynced = 1;
  endfunction

  function int unsigned uart_frame_bits();
    if (cfg.proto[slot] == PROTO_LIN) return 10;
    return 1 + cfg.uart_data_bits[slot] + (cfg.uart_parity[slot] != PARITY_NONE) +
        (cfg.uart_stop2[slot] ? 2 : 1);
  endfunction

  function void run_async(input longint base, input bit level[NumLines][MaxSpc],
                          input bit previous[NumLines], ref lvt_model_decision_t decisions[$],
                          ref lvt_model_marker_t markers[$]);
    bit now;
    bit prior;
    bit falling;
    bit rising;
    bit is_can;
    bit is_lin;
    bit start_ok;
    bit started;
    longint sample;

    is_can = (cfg.proto[slot] == PROTO_CAN);
    is_lin = (cfg.proto[slot] == PROTO_LIN);
    frame_bits = uart_frame_bits();
    for (int p = 0; p < spc; p++) begin
      sample = base + p;
      now = level[LineData][p];
      prior = (p == 0) ? previous[LineData] : level[LineData][p-1];
      falling = prior && !now;
      rising = !prior && now;

      // LIN break, a low period of at least 11 bits
      if (is_lin) begin
        if (falling) low_from = sample;
        if (rising && low_from >= 0) begin
          if ((sample - low_from) * 256 >= 11 * cfg.period_fixed[slot])
            add_marker(markers, sample, MARK_BREAK_END);
          low_from = -1;
        end
      end

      // CAN hard sync after H high samples, from the restart word on
      if (is_can) begin
        if (falling && recessive_run >= idle_threshold()) begin
          hard_sync(sample);
        end else if (!hunting && !resynced && falling && sample <= window_end) begin
          soft_resync(sample);
        end
        if (!now) recessive_run = 0;
        else if (recessive_run < idle_threshold()) recessive_run++;
        if (!hunting && sample == next_decision) begin
          emit(decisions, sample, now, first_after_sync);
          first_after_sync = 0;
          bit_start = next_start;
          schedule_next();
        end
        continue;
      end

      // UART idle wait: a high run from the restart word or the last rising edge
      if (rising) idle_from = sample;

      // start candidates, each decided at its own start sample
      started = 0;
      while (hunting && candidate_decision.size() > 0 && candidate_decision[0] == sample) begin
        if (!now) begin
          started = 1;
          break;
        end
        false_starts.push_back(sample);
        void'(candidate_edge.pop_front());
        void'(candidate_decision.pop_front());

        // Bit recovery holds one candidate, so after a false start it only
        // finds the edges of this word and the word before.
        while (candidate_edge.size() > 0 && candidate_edge[0] < base - spc) begin
          void'(candidate_edge.pop_front());
          void'(candidate_decision.pop_front());
        end
      end

      // The first candidate read low starts the frame at its own edge, and
      // the later candidates fall inside the frame.
      if (started) begin
        emit(decisions, sample, 0, 1);
        idle_wait = 0;
        idle_from = -1;
        hunting = 0;
        bit_index = 1;
        bit_start = candidate_edge[0] << FracW;
        candidate_edge.delete();
        candidate_decision.delete();
        schedule_next();
        continue;
      end

      // a new candidate on every falling edge while hunting
      if (hunting) begin
        start_ok = falling && sample > hunt_after;
        if (start_ok && idle_wait && !is_lin) begin
          start_ok = idle_from >= 0 &&
              sample - idle_from >= ceil_fixed(frame_bits * cfg.period_fixed[slot]);
        end
        if (!now) idle_from = -1;

        // The wait ended in the high run before this edge, so a false start
        // from it leaves later edges free of the wait.
        if (start_ok) begin
          idle_wait = 0;
          candidate_edge.push_back(sample);
          candidate_decision.push_back(
              apply_floor(floor_fixed((sample << FracW) + cfg.sample_point_fixed[slot])));
        end
        continue;
      end
      if (!now) idle_from = -1;

      // soft resync, first edge of the window only
      if (!resynced && now != prior && sample <= window_end) soft_resync(sample);

      // decision
      if (sample == next_decision) begin
        emit(decisions, sample, now, 0);
        bit_start = next_start;
        bit_index++;

        // hunting resumes with falling edges after the last stop bit
        if (bit_index == frame_bits) begin
          hunting = 1;
          hunt_after = sample;
        end else begin
          schedule_next();
        end
      end
    end
  endfunction

  // SPI
  function void run_spi(input longint base, input bit level[NumLines][MaxSpc],
                        input bit previous[NumLines], ref lvt_model_decision_t decisions[$],
                        ref lvt_model_marker_t markers[$]);
    bit select_now;
    bit select_before;
    bit clock_now;
    bit clock_before;
    bit rising_active;
    bit active_edge;
    bit cs_high;
    longint sample;

    rising_active = (cfg.spi_cpol[slot] == cfg.spi_cpha[slot]);
    cs_high = cfg.spi_cs_high[slot];
    for (int p = 0; p < spc; p++) begin
      sample = base + p;
      select_now = (level[LineSelect][p] == cs_high);
      select_before = (p == 0) ? (previous[LineSelect] == cs_high) :
          (level[LineSelect][p-1] == cs_high);
      clock_now = level[LineClock][p];
      clock_before = (p == 0) ? previous[LineClock] : level[LineClock][p-1];

      // select markers
      if (select_now && !select_before) add_marker(markers, sample, MARK_CS_ASSERT);
      if (!select_now && select_before) add_marker(markers, sample, MARK_CS_RELEASE);

      // active clock edge
      active_edge = rising_active ? (clock_now && !clock_before) : (!clock_now && clock_before);
      if (!active_edge || !select_now) continue;
      // a dropped edge is not a decision and does not restart the floor
      if (has_last && sample < last_decision + DecisionFloor) begin
        add_marker(markers, sample, MARK_RATE_ERR);
        continue;
      end
      emit(decisions, sample, level[LineData][p], 0);
    end
  endfunction

  // I2C
  // The marker kind is always MARK_START. Whether a START is repeated
  // depends on the transfer state, which the decoder keeps.
  function void run_i2c(input longint base, input bit level[NumLines][MaxSpc],
                        input bit previous[NumLines], ref lvt_model_decision_t decisions[$],
                        ref lvt_model_marker_t markers[$]);
    bit scl;
    bit scl_before;
    bit sda;
    bit sda_before;
    longint sample;

    for (int p = 0; p < spc; p++) begin
      sample = base + p;
      scl = level[LineClock][p];
      sda = level[LineData][p];
      scl_before = (p == 0) ? previous[LineClock] : level[LineClock][p-1];
      sda_before = (p == 0) ? previous[LineData] : level[LineData][p-1];

      // START and STOP drop a captured bit. SCL must be high at the SDA edge
      // and the sample before, so an SDA edge with an SCL edge is data.
      if (scl && scl_before && sda_before && !sda) begin
        add_marker(markers, sample, MARK_START);
        capture_valid = 0;
      end
      if (scl && scl_before && !sda_before && sda) begin
        add_marker(markers, sample, MARK_STOP);
        capture_valid = 0;
      end

      // capture on SCL rising, decide on SCL falling
      if (scl && !scl_before) begin
        captured = sda;
        capture_valid = 1;
      end
      if (!scl && scl_before && capture_valid) begin
        capture_valid = 0;
        if (has_last && sample < last_decision + DecisionFloor) begin
          add_marker(markers, sample, MARK_RATE_ERR);
          continue;
        end
        emit(decisions, sample, captured, 0);
      end
    end
  endfunction

endclass
