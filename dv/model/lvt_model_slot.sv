class lvt_model_slot;

  int unsigned slot;
  int unsigned spc;
  int unsigned decision_lanes;
  lvt_model_cfg cfg;

  lvt_model_bitrec bitrec;
  lvt_model_uart uart;
  lvt_model_spi spi;
  lvt_model_i2c i2c;
  lvt_model_lin lin;
  lvt_model_can can;
  lvt_model_comparator comparators[NumComparators];

  // field events of the current word, in position order
  fe_lane_t lanes[$];
  fe_marker_t markers[$];
  int unsigned lane_decision[$];  // decision of the word that made each lane

  bit fired[NumComparators];

  lvt_model_decision_t decisions[$];
  lvt_model_marker_t bit_markers[$];

  // field log, off unless a test asks for it
  bit log_enable;
  lvt_model_field_t field_log[$];
  lvt_model_field_t log_open[int unsigned];  // open instances by field id

  function new(int unsigned slot, lvt_build_t build);
    this.slot = slot;
    spc = build.spc;
    decision_lanes = build.decision_lanes;
    bitrec = new(slot, build);
    uart = new(slot);
    spi = new(slot);
    i2c = new(slot);
    lin = new(slot);
    can = new(slot);
    foreach (comparators[c]) comparators[c] = new(slot, c);
    log_enable = 0;
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
    bitrec.configure(cfg);
    uart.configure(cfg);
    spi.configure(cfg);
    i2c.configure(cfg);
    lin.configure(cfg);
    can.configure(cfg);
    foreach (comparators[c]) comparators[c].configure(cfg);
  endfunction

  function void restart();
    bitrec.restart();
    uart.restart();
    spi.restart();
    i2c.restart();
    lin.restart();
    can.restart();
    foreach (comparators[c]) comparators[c].restart();
    log_open.delete();
  endfunction

  // LINES, BIT RECOVERY AND DECODER
  function void run_word(input longint base, input lvt_word_t filtered,
                         input bit previous[MaxChannels]);
    decode_word(base, filtered, previous);
    if (log_enable) log_word(base);
  endfunction

  function void decode_word(input longint base, input lvt_word_t filtered,
                            input bit previous[MaxChannels]);
    bit level[NumLines][MaxSpc];
    bit line_previous[NumLines];
    int unsigned channel;
    bit invert;

    lanes.delete();
    markers.delete();
    lane_decision.delete();
    if (cfg.proto[slot] == PROTO_OFF) return;

    for (int line = 0; line < NumLines; line++) begin
      channel = cfg.line_channel[slot][line];
      invert = cfg.line_invert[slot][line];
      line_previous[line] = previous[channel] ^ invert;
      for (int p = 0; p < spc; p++) level[line][p] = filtered[channel][p] ^ invert;
    end
    decode_lines(base, level, line_previous);
  endfunction

  // Entry from the slot lines (after crossbar and inversion), as the
  // self-test line generator drives them
  function void decode_lines(input longint base, input bit level[NumLines][MaxSpc],
                             input bit line_previous[NumLines]);
    int unsigned proto;
    int unsigned pos;
    int unsigned lanes_before;
    int unsigned lane;

    lanes.delete();
    markers.delete();
    lane_decision.delete();
    proto = cfg.proto[slot];
    if (proto == PROTO_OFF) return;

    bitrec.run_word(base, level, line_previous, decisions, bit_markers);
    if (decisions.size() > decision_lanes) begin
      $error("lvt_model: slot %0d has %0d decisions in the word at sample %0d", slot,
             decisions.size(), base);
    end

    if (decisions.size() == 0 && bit_markers.size() == 0) return;
    for (int p = 0; p < spc; p++) begin
      pos = p;
      foreach (bit_markers[i]) begin
        if (bit_markers[i].sample != base + p) continue;
        case (proto)
          PROTO_SPI: spi.mark(bit_markers[i], pos, markers);
          PROTO_I2C: i2c.mark(bit_markers[i], pos, markers);
          PROTO_LIN: lin.mark(bit_markers[i], pos, markers);
          default: ;
        endcase
      end
      foreach (decisions[i]) begin
        if (decisions[i].sample != base + p) continue;
        lanes_before = lanes.size();
        case (proto)
          PROTO_UART: uart.decode(decisions[i], pos, lanes, markers);
          PROTO_SPI: spi.decode(decisions[i], pos, lanes);
          PROTO_I2C: i2c.decode(decisions[i], pos, lanes);
          PROTO_LIN: lin.decode(decisions[i], pos, lanes);
          PROTO_CAN: can.decode(decisions[i], pos, lanes, markers);
          default: ;
        endcase
        lane = i;
        for (int j = lanes_before; j < lanes.size(); j++) lane_decision.push_back(lane);
      end
    end
  endfunction

  // FIELD LOG
  function void log_event(field_id_e field, longint sample);
    lvt_model_field_t entry;

    entry.slot = slot;
    entry.field = field;
    entry.occurrence = 0;
    entry.value = 1;
    entry.width = 1;
    entry.error = 1;
    entry.first_sample = sample;
    entry.last_sample = sample;
    field_log.push_back(entry);
  endfunction

  function void log_close(int unsigned field);
    field_log.push_back(log_open[field]);
    log_open.delete(field);
  endfunction

  // Walks the word in the order the comparators see it: markers before
  // lanes at one position. An instance cut by a frame start or an abort is
  // never logged. A standard CAN identifier closes at its IDE lane (value
  // bits 10 to 0) and a 10-bit I2C read address at its R/W lane (A9 and A8
  // only), because neither has a last lane.
  function void log_word(longint base);
    fe_lane_t lane;
    lvt_model_field_t entry;

    for (int p = 0; p < spc; p++) begin
      foreach (markers[i]) begin
        if (markers[i].pos != p) continue;
        if (markers[i].frame_start || markers[i].abort) log_open.delete();
        if (markers[i].field != FIELD_NONE) log_event(markers[i].field, base + p);
      end

      foreach (lanes[i]) begin
        lane = lanes[i];
        if (lane.pos != p) continue;
        if (lane.valid && lane.field == CAN_IDE && !lane.value && log_open.exists(CAN_ID)) begin
          log_open[CAN_ID].value = log_open[CAN_ID].value >> 18;
          log_open[CAN_ID].width = 11;
          log_close(CAN_ID);
        end
        if (lane.valid && lane.field == I2C_RW && lane.value && log_open.exists(I2C_ADDR) &&
            log_open[I2C_ADDR].width == 10)
          log_close(I2C_ADDR);
        if (lane.valid) begin
          if (lane.first) begin
            entry.slot = slot;
            entry.field = lane.field;
            entry.occurrence = lane.occurrence;
            entry.value = 0;
            entry.width = int'(lane.width_m1) + 1;
            entry.error = 0;
            entry.first_sample = base + p;
            entry.last_sample = base + p;
            log_open[lane.field] = entry;
          end
          if (log_open.exists(lane.field)) begin
            // the prefix of a 10-bit address is not part of its value
            if (int'(lane.width_m1) + 1 != log_open[lane.field].width) begin
              log_open[lane.field].value = 0;
              log_open[lane.field].width = int'(lane.width_m1) + 1;
            end
            log_open[lane.field].value[lane.weight] = lane.value;
            log_open[lane.field].last_sample = base + p;
            if (lane.last) log_close(lane.field);
          end
        end
        if (lane.err_valid) log_event(lane.err_field, base + p);
      end
    end
  endfunction

  // COMPARATORS AT ONE POSITION
  function void step(int unsigned pos);
    foreach (fired[c]) fired[c] = 0;
    if (lanes.size() == 0 && markers.size() == 0) return;

    // clears
    foreach (markers[i]) begin
      if (markers[i].pos != pos) continue;
      if (markers[i].frame_start || markers[i].abort) begin
        foreach (comparators[c]) comparators[c].end_frame();
      end
      if (markers[i].field != FIELD_NONE) begin
        foreach (comparators[c]) comparators[c].clear_on_first(markers[i].field, 0, 1);
      end
    end
    foreach (lanes[i]) begin
      if (lanes[i].pos != pos) continue;
      foreach (comparators[c]) begin
        if (lanes[i].valid)
          comparators[c].clear_on_first(lanes[i].field, lanes[i].occurrence, lanes[i].first);
        if (lanes[i].err_valid) comparators[c].clear_on_first(lanes[i].err_field, 0, 1);
      end
    end

    // bits, markers first
    foreach (markers[i]) begin
      if (markers[i].pos != pos || markers[i].field == FIELD_NONE) continue;
      foreach (comparators[c]) begin
        if (comparators[c].take_bit(markers[i].field, 0, 1, 0, 0, 1, 1, 1)) fired[c] = 1;
      end
    end
    foreach (lanes[i]) begin
      if (lanes[i].pos != pos) continue;
      foreach (comparators[c]) begin
        if (lanes[i].valid && comparators[c].take_bit(
                lanes[i].field,
                lanes[i].occurrence,
                lanes[i].value,
                lanes[i].weight,
                lanes[i].width_m1,
                lanes[i].first,
                lanes[i].last,
                lanes[i].msb_first
            ))
          fired[c] = 1;
        if (lanes[i].err_valid && comparators[c].take_bit(lanes[i].err_field, 0, 1, 0, 0, 1, 1, 1))
          fired[c] = 1;
        if (lanes[i].valid && lanes[i].field == CAN_IDE && comparators[c].take_ide(lanes[i].value))
          fired[c] = 1;
      end
    end
  endfunction

  // Entry from the field-event register, as the self-test field generator
  // loads it. Lanes and markers are in position order.
  function void load_field_events(const ref fe_lane_t word_lanes[$],
                                  const ref fe_marker_t word_markers[$]);
    lanes   = word_lanes;
    markers = word_markers;
    lane_decision.delete();
  endfunction

  function bit level(int unsigned c);
    return comparators[c].level;
  endfunction

  function bit has_events();
    return lanes.size() != 0 || markers.size() != 0;
  endfunction

  function bit any_fired();
    foreach (fired[c]) begin
      if (fired[c]) return 1;
    end
    return 0;
  endfunction

endclass
