class lvt_model_bitrec;

  int unsigned slot;
  int unsigned spc;
  lvt_model_cfg cfg;

  // decision floor
  bit has_last;
  longint last_decision;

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

  function new(int unsigned slot, lvt_build_t build);
    this.slot = slot;
    spc = build.spc;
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
    hunting = 1;
    hunt_after = -1;
    bit_index = 0;
    resynced = 0;
  endfunction

  static function longint floor_fixed(longint value);
    return value >>> FracW;
  endfunction

  function longint apply_floor(longint sample);
    if (has_last && sample < last_decision + DecisionFloor) return last_decision + DecisionFloor;
    return sample;
  endfunction

  // WORD
  // level[line][pos] and previous[line] are the slot's line levels.
  function void run_word(input longint base, input bit level[NumLines][MaxSpc],
                         input bit previous[NumLines], ref lvt_model_decision_t decisions[$],
                         ref lvt_model_marker_t markers[$]);
    lvt_model_marker_t word_markers[$];

    decisions.delete();
    markers.delete();
    case (cfg.proto[slot])
      PROTO_UART: run_uart(base, level, previous, decisions);
      PROTO_SPI: run_spi(base, level, previous, decisions, word_markers);
      // LIN, CAN and I2C are not modelled yet and decide nothing
      default: ;
    endcase

    // earliest two markers of the word
    foreach (word_markers[i]) begin
      if (i < NumMarkers) markers.push_back(word_markers[i]);
    end
  endfunction

  // UART
  function void schedule_next();
    nominal_start = bit_start + cfg.period_fixed[slot];
    window_end = floor_fixed(nominal_start + cfg.sample_point_fixed[slot]);
    next_start = nominal_start;
    next_decision = apply_floor(window_end);
    resynced = 0;
  endfunction

  function void run_uart(input longint base, input bit level[NumLines][MaxSpc],
                         input bit previous[NumLines], ref lvt_model_decision_t decisions[$]);
    bit now;
    bit prior;
    longint sample;
    longint phase;
    longint jump;
    lvt_model_decision_t decision;

    for (int p = 0; p < spc; p++) begin
      sample = base + p;
      now = level[LineData][p];
      prior = (p == 0) ? previous[LineData] : level[LineData][p-1];

      // hard sync from hunting
      if (hunting) begin
        if (prior && !now && sample > hunt_after) begin
          hunting = 0;
          bit_index = 0;
          frame_bits = 1 + cfg.uart_data_bits[slot] + (cfg.uart_parity[slot] != PARITY_NONE) +
              (cfg.uart_stop2[slot] ? 2 : 1);
          next_start = sample << FracW;
          next_decision = apply_floor(floor_fixed(next_start + cfg.sample_point_fixed[slot]));
          resynced = 1;
        end
        continue;
      end

      // soft resync, first edge of the window only
      if (!resynced && now != prior && sample <= window_end) begin
        phase = (sample << FracW) - nominal_start;
        jump  = cfg.sjw[slot] << FracW;
        if (phase <= jump && phase >= -jump) next_start = sample << FracW;
        else if (phase > 0) next_start = nominal_start + jump;
        else next_start = nominal_start - jump;
        next_decision = apply_floor(floor_fixed(next_start + cfg.sample_point_fixed[slot]));
        resynced = 1;
      end

      // A start bit decided high is a false start. It emits nothing and
      // leaves the floor history alone, so the next start decision is only
      // held off by the last decision actually emitted.
      if (sample == next_decision && bit_index == 0 && now) begin
        hunting = 1;
        hunt_after = sample;
        continue;
      end

      // decision
      if (sample == next_decision) begin
        decision.sample = sample;
        decision.value = now;
        decision.sof = (bit_index == 0);
        decisions.push_back(decision);
        has_last = 1;
        last_decision = sample;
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
    lvt_model_decision_t decision;
    lvt_model_marker_t marker;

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
      marker.sample = sample;
      if (select_now && !select_before) begin
        marker.kind = MARK_CS_ASSERT;
        markers.push_back(marker);
      end
      if (!select_now && select_before) begin
        marker.kind = MARK_CS_RELEASE;
        markers.push_back(marker);
      end

      // active clock edge
      active_edge = rising_active ? (clock_now && !clock_before) : (!clock_now && clock_before);
      if (!active_edge || !select_now) continue;
      // a dropped edge is not a decision and does not restart the floor
      if (has_last && sample < last_decision + DecisionFloor) begin
        marker.kind = MARK_RATE_ERR;
        markers.push_back(marker);
        continue;
      end
      decision.sample = sample;
      decision.value = level[LineData][p];
      decision.sof = 0;
      decisions.push_back(decision);
      has_last = 1;
      last_decision = sample;
    end
  endfunction

endclass
