class lvt_model_cfg;

  lvt_build_t build;

  // CHANNELS
  int unsigned glitch[MaxChannels];

  // QUALIFIERS
  int unsigned qual_kind[NumQualifiers];
  int unsigned qual_clock_channel[NumQualifiers];
  bit qual_clock_falling[NumQualifiers];
  bit [MaxChannels-1:0] qual_data_mask[NumQualifiers];
  longint qual_setup[NumQualifiers];
  longint qual_hold[NumQualifiers];
  int unsigned qual_pulse_channel[NumQualifiers];
  bit qual_pulse_low[NumQualifiers];
  int unsigned qual_pulse_mode[NumQualifiers];
  longint qual_min[NumQualifiers];
  longint qual_max[NumQualifiers];

  // SLOTS
  int unsigned proto[MaxSlots];
  int unsigned line_channel[MaxSlots][NumLines];
  bit line_invert[MaxSlots][NumLines];
  longint period_fixed[MaxSlots];  // 1/256 sample
  longint sample_point_fixed[MaxSlots];  // 1/256 sample
  longint sjw[MaxSlots];
  int unsigned uart_data_bits[MaxSlots];
  int unsigned uart_parity[MaxSlots];
  bit uart_stop2[MaxSlots];
  int unsigned spi_word_bits[MaxSlots];
  bit spi_msb_first[MaxSlots];
  bit spi_cpol[MaxSlots];
  bit spi_cpha[MaxSlots];
  bit spi_cs_high[MaxSlots];
  bit lin_enhanced[MaxSlots];

  // COMPARATORS
  bit cmp_enable[MaxSlots][NumComparators];
  int unsigned cmp_kind[MaxSlots][NumComparators];
  int unsigned cmp_field[MaxSlots][NumComparators];
  bit cmp_occ_any[MaxSlots][NumComparators];
  int unsigned cmp_occurrence[MaxSlots][NumComparators];
  bit [31:0] cmp_a[MaxSlots][NumComparators];
  bit [31:0] cmp_b[MaxSlots][NumComparators];
  bit cmp_format[MaxSlots][NumComparators];  // CAN extended id, I2C 10-bit address

  // CONDITIONS
  bit cond_enable[MaxConditions];
  bit cond_top_and[MaxConditions];
  bit [MaxSlots-1:0] cond_slot_mask[MaxConditions];
  bit [NumQualifiers-1:0] cond_qual_mask[MaxConditions];
  bit [NumComparators-1:0] cond_cmp_mask[MaxConditions][MaxSlots];
  bit cond_slot_and[MaxConditions][MaxSlots];

  // SEQUENCER
  bit branch_enable[MaxStates][NumBranches];
  int unsigned branch_kind[MaxStates][NumBranches];
  int unsigned branch_index[MaxStates][NumBranches];
  int unsigned branch_window[MaxStates][NumBranches];
  int unsigned branch_window_timer[MaxStates][NumBranches];
  int unsigned branch_action[MaxStates][NumBranches];
  int unsigned branch_target[MaxStates][NumBranches];
  int unsigned counter_state[MaxCounters];
  int unsigned counter_cond[MaxCounters];
  longint counter_limit[MaxCounters];
  int unsigned timer_state[MaxTimers];
  longint timer_length[MaxTimers];
  bit holdoff_by_events;
  int unsigned holdoff_cond;
  longint holdoff_length;
  longint holdoff_events;
  bit single_shot;

  // lowest failing address of the last load
  bit failed;
  bit [11:0] fail_addr;

  function new(lvt_build_t build);
    this.build = build;
  endfunction

  // REGISTER ACCESS
  static function bit [31:0] reset_value(int unsigned addr);
    if (addr >= 'h200 && addr < 'h400) begin
      case (addr & 'h3F)
        'h08: return 8;
        'h0C: return 4;
        'h14: return 1;
        'h18: return 8;
        'h1C: return 8;
        default: return 0;
      endcase
    end
    if (addr >= 'h700 && addr < 'h740 && (addr & 'hF) == 'h4) return 1;
    if (addr >= 'h740 && addr < 'h780 && (addr & 'hF) == 'h4) return 16;
    if (addr == 'h784) return 16;
    if (addr == 'h78C) return 1;
    return 0;
  endfunction

  static function bit [31:0] read(const ref bit [31:0] regs[int unsigned], input int unsigned addr);
    if (regs.exists(addr)) return regs[addr];
    return reset_value(addr);
  endfunction

  function void fail(int unsigned addr);
    if (!failed || addr < fail_addr) fail_addr = 12'(addr);
    failed = 1;
  endfunction

  // Ids of the specification's field table, FIELD_NONE included. Every
  // other id refuses the commit.
  static function bit defined_field(int unsigned id);
    return id inside {0, [1 : 5], 8, 9, [12 : 18], [20 : 28], [32 : 45], 56, [60 : 63]};
  endfunction

  // DECODE AND RANGE CHECKS
  // Returns 1 when every field is legal. Checks cover every instance the build
  // has, whether the slot, comparator or branch is in use or not.
  function bit load(const ref bit [31:0] regs[int unsigned]);
    bit [31:0] value;
    int unsigned base;
    longint period;
    longint sample_point;

    failed = 0;
    fail_addr = 0;

    // glitch filters
    for (int ch = 0; ch < MaxChannels; ch++) begin
      glitch[ch] = 0;
      if (ch >= build.num_channels) continue;
      value = read(regs, 'h100 + 4 * ch);
      glitch[ch] = value[4:0];
      if (glitch[ch] > build.spc) fail('h100 + 4 * ch);
    end

    // qualifiers
    for (int q = 0; q < NumQualifiers; q++) begin
      base = 'h180 + 'h20 * q;
      value = read(regs, base);
      qual_kind[q] = value[1:0];
      qual_clock_channel[q] = value[7:4];
      qual_clock_falling[q] = value[8];
      qual_pulse_channel[q] = value[15:12];
      qual_pulse_low[q] = value[16];
      qual_pulse_mode[q] = value[21:20];
      if (qual_kind[q] > 2 || qual_clock_channel[q] >= build.num_channels ||
          qual_pulse_channel[q] >= build.num_channels)
        fail(base);
      value = read(regs, base + 'h04);
      // mask bits of absent channels are ignored, not refused
      qual_data_mask[q] = value[15:0];
      value = read(regs, base + 'h08);
      qual_setup[q] = value[7:0];
      qual_hold[q] = value[15:8];
      qual_min[q] = read(regs, base + 'h0C);
      qual_max[q] = read(regs, base + 'h10);
    end

    // slots
    for (int s = 0; s < MaxSlots; s++) begin
      proto[s] = PROTO_OFF;
      if (s >= build.num_slots) continue;
      base = 'h200 + 'h40 * s;

      value = read(regs, base);
      proto[s] = value[2:0];
      if (proto[s] > 5) fail(base);

      value = read(regs, base + 'h04);
      line_channel[s][LineClock] = value[3:0];
      line_invert[s][LineClock] = value[4];
      line_channel[s][LineData] = value[11:8];
      line_invert[s][LineData] = value[12];
      line_channel[s][LineSelect] = value[19:16];
      line_invert[s][LineSelect] = value[20];
      for (int line = 0; line < NumLines; line++) begin
        if (line_channel[s][line] >= build.num_channels) fail(base + 'h04);
      end

      // A rule across several registers is charged to its lowest-addressed
      // register, so SP < T and T - SJW >= 5.0 report SLOT_PERIOD, not the
      // register of the field that broke them.
      value = read(regs, base + 'h10);
      period = longint'(read(regs, base + 'h08) & 32'h01FF_FFFF) * 256 + value[7:0];
      sample_point = longint'(read(regs, base + 'h0C) & 32'h01FF_FFFF) * 256 + value[15:8];
      period_fixed[s] = period;
      sample_point_fixed[s] = sample_point;
      value = read(regs, base + 'h14);
      sjw[s] = value[23:0];
      if (period < 8 * 256 || period > (longint'(1) << 32)) fail(base + 'h08);
      if (sample_point >= period) fail(base + 'h08);
      if (period - sjw[s] * 256 < 5 * 256) fail(base + 'h08);
      if (sample_point < 256) fail(base + 'h0C);

      value = read(regs, base + 'h18);
      uart_data_bits[s] = value[3:0];
      uart_parity[s] = value[6:4];
      uart_stop2[s] = value[8];
      if (uart_data_bits[s] < 5 || uart_data_bits[s] > 9 || uart_parity[s] > 4) fail(base + 'h18);

      value = read(regs, base + 'h1C);
      spi_word_bits[s] = value[5:0];
      spi_msb_first[s] = value[8];
      spi_cpol[s] = value[9];
      spi_cpha[s] = value[10];
      spi_cs_high[s] = value[11];
      if (spi_word_bits[s] < 4 || spi_word_bits[s] > 32) fail(base + 'h1C);

      value = read(regs, base + 'h20);
      lin_enhanced[s] = value[0];
    end

    // comparators
    for (int s = 0; s < MaxSlots; s++) begin
      for (int c = 0; c < NumComparators; c++) begin
        cmp_enable[s][c] = 0;
        if (s >= build.num_slots) continue;
        base = 'h400 + 'h40 * s + 'h10 * c;
        value = read(regs, base);
        cmp_enable[s][c] = value[0];
        cmp_kind[s][c] = value[2:1];
        cmp_field[s][c] = value[13:8];
        cmp_occ_any[s][c] = value[16];
        cmp_occurrence[s][c] = value[23:20];
        cmp_format[s][c] = value[24];
        if (!defined_field(cmp_field[s][c])) fail(base);
        cmp_a[s][c] = read(regs, base + 'h04);
        cmp_b[s][c] = read(regs, base + 'h08);
      end
    end

    // conditions
    for (int k = 0; k < MaxConditions; k++) begin
      cond_enable[k] = 0;
      if (k >= build.num_conditions) continue;
      base = 'h500 + 'h10 * k;
      value = read(regs, base);
      cond_enable[k] = value[0];
      cond_top_and[k] = value[1];
      cond_slot_mask[k] = value[7:4];
      cond_qual_mask[k] = value[9:8];
      value = read(regs, base + 'h04);
      for (int s = 0; s < MaxSlots; s++) begin
        cond_cmp_mask[k][s] = value[8*s+:4];
        cond_slot_and[k][s] = value[8*s+4];
        if (s >= build.num_slots) begin
          cond_slot_mask[k][s] = 0;
          cond_cmp_mask[k][s]  = 0;
        end
      end
    end

    // branches
    for (int st = 0; st < MaxStates; st++) begin
      for (int b = 0; b < NumBranches; b++) begin
        branch_enable[st][b] = 0;
        if (st >= build.num_states) continue;
        base = 'h600 + 'h10 * st + 4 * b;
        value = read(regs, base);
        branch_enable[st][b] = value[0];
        branch_kind[st][b] = value[2:1];
        branch_index[st][b] = value[6:4];
        branch_window[st][b] = value[9:8];
        branch_window_timer[st][b] = value[12];
        branch_action[st][b] = value[17:16];
        branch_target[st][b] = value[22:20];
        if (branch_kind[st][b] == 3 || branch_window[st][b] == 3 || branch_action[st][b] == 3)
          fail(base);
        if (branch_target[st][b] >= build.num_states) fail(base);
        case (branch_kind[st][b])
          BR_COND: if (branch_index[st][b] >= build.num_conditions) fail(base);
          BR_COUNTER: if (branch_index[st][b] >= build.num_counters) fail(base);
          BR_TIMEOUT: if (branch_index[st][b] >= build.num_timers) fail(base);
          default: ;
        endcase
        if (branch_window[st][b] != WIN_NONE && branch_window_timer[st][b] >= build.num_timers)
          fail(base);
      end
    end

    // counters
    for (int k = 0; k < MaxCounters; k++) begin
      counter_state[k] = MaxStates;
      if (k >= build.num_counters) continue;
      base = 'h700 + 'h10 * k;
      value = read(regs, base);
      counter_state[k] = value[2:0];
      counter_cond[k] = value[6:4];
      if (counter_state[k] >= build.num_states || counter_cond[k] >= build.num_conditions)
        fail(base);
      value = read(regs, base + 'h04);
      counter_limit[k] = value[24:0];
      if (counter_limit[k] < 1 || counter_limit[k] > (longint'(1) << 24)) fail(base + 'h04);
    end

    // timers
    for (int k = 0; k < MaxTimers; k++) begin
      timer_state[k] = MaxStates;
      if (k >= build.num_timers) continue;
      base = 'h740 + 'h10 * k;
      value = read(regs, base);
      timer_state[k] = value[2:0];
      if (timer_state[k] >= build.num_states) fail(base);
      value = read(regs, base + 'h08);
      timer_length[k] = (longint'(value[7:0]) << 32) + longint'(read(regs, base + 'h04));
      if (timer_length[k] < build.spc) fail(base + 'h04);
    end

    // holdoff
    value = read(regs, 'h780);
    holdoff_by_events = value[0];
    holdoff_cond = value[6:4];
    if (holdoff_cond >= build.num_conditions) fail('h780);
    value = read(regs, 'h788);
    holdoff_length = (longint'(value[7:0]) << 32) + longint'(read(regs, 'h784));
    if (holdoff_length < build.spc) fail('h784);
    value = read(regs, 'h78C);
    holdoff_events = value[24:0];
    if (holdoff_events < 1 || holdoff_events > (longint'(1) << 24)) fail('h78C);

    value = read(regs, 'h010);
    single_shot = value[0];

    return !failed;
  endfunction

endclass
