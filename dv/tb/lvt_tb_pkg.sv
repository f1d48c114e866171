package lvt_tb_pkg;
  import lvt_pkg::*;
  import lvt_model_pkg::*;

  // CONSTANTS
  localparam int unsigned WordChannels = MaxChannels;
  localparam int unsigned WordSamples = MaxSpc;
  localparam int unsigned RecordDelay = 11;  // clocks after the next accepted word
  localparam int unsigned StatusDelay = 10;  // sequencer output stage, one clock before the port
  localparam int unsigned AcceptRing = 1024;
  localparam int unsigned FracScale = 256;
  localparam int unsigned PeriodTop = 1 << 24;
  localparam int MismatchMaxPpm = 30000;
  localparam int unsigned MessageLimit = 30;
  localparam bit [31:0] IdValue = 32'h4C56_5401;
  localparam longint unsigned TimeMax = (64'h1 << TimeW) - 1;

  typedef bit [WordChannels-1:0][WordSamples-1:0] sample_word_t;

  bit test_ended;  // set once the test prints its result line

  // GLOBAL REGISTERS
  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrBuild0 = 12'h004;
  localparam bit [11:0] AddrBuild1 = 12'h008;
  localparam bit [11:0] AddrCtrl = 12'h00C;
  localparam bit [11:0] AddrMode = 12'h010;
  localparam bit [11:0] AddrStatus = 12'h014;
  localparam bit [11:0] AddrError = 12'h018;
  localparam bit [11:0] AddrErrorAddr = 12'h01C;
  localparam bit [11:0] AddrIrqStatus = 12'h020;
  localparam bit [11:0] AddrIrqEnable = 12'h024;
  localparam bit [11:0] AddrTrigCount = 12'h028;
  localparam bit [11:0] AddrLastTsLo = 12'h030;
  localparam bit [11:0] AddrLastTsHi = 12'h034;
  localparam bit [11:0] AddrLastInfo = 12'h038;
  localparam bit [11:0] AddrRearmTsLo = 12'h040;
  localparam bit [11:0] AddrRearmTsHi = 12'h044;

  localparam bit [31:0] CtrlArm = 32'h1;
  localparam bit [31:0] CtrlDisarm = 32'h2;

  // CONFIGURATION REGISTER OFFSETS
  localparam int unsigned QualCtrl = 'h00;
  localparam int unsigned QualMask = 'h04;
  localparam int unsigned QualMargin = 'h08;
  localparam int unsigned QualMin = 'h0C;
  localparam int unsigned QualMax = 'h10;
  localparam int unsigned SlotProto = 'h00;
  localparam int unsigned SlotLines = 'h04;
  localparam int unsigned SlotPeriod = 'h08;
  localparam int unsigned SlotSample = 'h0C;
  localparam int unsigned SlotFrac = 'h10;
  localparam int unsigned SlotSjw = 'h14;
  localparam int unsigned SlotUart = 'h18;
  localparam int unsigned SlotSpi = 'h1C;
  localparam int unsigned SlotExt = 'h20;
  localparam int unsigned CmpCtrl = 'h0;
  localparam int unsigned CmpA = 'h4;
  localparam int unsigned CmpB = 'h8;
  localparam int unsigned CondCtrl = 'h0;
  localparam int unsigned CondSlots = 'h4;
  localparam int unsigned CounterCtrl = 'h0;
  localparam int unsigned CounterLimit = 'h4;
  localparam int unsigned TimerState = 'h0;
  localparam int unsigned TimerLenLo = 'h4;
  localparam int unsigned TimerLenHi = 'h8;
  localparam bit [11:0] AddrHoldoffCtrl = 12'h780;
  localparam bit [11:0] AddrHoldoffLenLo = 12'h784;
  localparam bit [11:0] AddrHoldoffLenHi = 12'h788;
  localparam bit [11:0] AddrHoldoffEvents = 12'h78C;

  function automatic bit [11:0] glitch_addr(int unsigned channel);
    return 12'(12'h100 + 4 * channel);
  endfunction

  function automatic bit [11:0] qual_addr(int unsigned qual, int unsigned offset);
    return 12'(12'h180 + 'h20 * qual + offset);
  endfunction

  function automatic bit [11:0] slot_addr(int unsigned slot, int unsigned offset);
    return 12'(12'h200 + 'h40 * slot + offset);
  endfunction

  function automatic bit [11:0] cmp_addr(int unsigned slot, int unsigned cmp, int unsigned offset);
    return 12'(12'h400 + 'h40 * slot + 'h10 * cmp + offset);
  endfunction

  function automatic bit [11:0] cond_addr(int unsigned cond, int unsigned offset);
    return 12'(12'h500 + 'h10 * cond + offset);
  endfunction

  function automatic bit [11:0] branch_addr(int unsigned state, int unsigned branch);
    return 12'(12'h600 + 'h10 * state + 4 * branch);
  endfunction

  function automatic bit [11:0] counter_addr(int unsigned counter, int unsigned offset);
    return 12'(12'h700 + 'h10 * counter + offset);
  endfunction

  function automatic bit [11:0] timer_addr(int unsigned timer, int unsigned offset);
    return 12'(12'h740 + 'h10 * timer + offset);
  endfunction

  function automatic lvt_build_t build_params(bit small_build);
    lvt_build_t build;
    if (small_build) begin
      build.num_channels = 4;
      build.spc = 8;
      build.num_slots = 2;
      build.num_states = 4;
      build.num_counters = 2;
      build.num_timers = 1;
      build.num_conditions = 4;
      build.decision_lanes = 2;
    end else begin
      build.num_channels = 16;
      build.spc = 16;
      build.num_slots = 4;
      build.num_states = 8;
      build.num_counters = 4;
      build.num_timers = 2;
      build.num_conditions = 8;
      build.decision_lanes = 3;
    end
    return build;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // REGISTER IMAGE
  class lvt_reg_image;
    lvt_build_t build;
    bit [31:0] regs[int unsigned];
    bit [31:0] masks[int unsigned];

    function new(lvt_build_t build);
      this.build = build;
      reset();
    endfunction

    function void define(bit [11:0] addr, bit [31:0] reset_value, bit [31:0] mask);
      regs[int'(addr)]  = reset_value;
      masks[int'(addr)] = mask;
    endfunction

    function void reset();
      regs.delete();
      masks.delete();
      define(AddrMode, 0, 32'h1);
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        define(glitch_addr(ch), 0, 32'h1F);
      end
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        define(qual_addr(q, QualCtrl), 0, 32'h0031_F1F3);
        define(qual_addr(q, QualMask), 0, 32'h0000_FFFF);
        define(qual_addr(q, QualMargin), 0, 32'h0000_FFFF);
        define(qual_addr(q, QualMin), 0, 32'hFFFF_FFFF);
        define(qual_addr(q, QualMax), 0, 32'hFFFF_FFFF);
      end
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        define(slot_addr(s, SlotProto), 0, 32'h7);
        define(slot_addr(s, SlotLines), 0, 32'h001F_1F1F);
        define(slot_addr(s, SlotPeriod), 8, 32'h01FF_FFFF);
        define(slot_addr(s, SlotSample), 4, 32'h01FF_FFFF);
        define(slot_addr(s, SlotFrac), 0, 32'h0000_FFFF);
        define(slot_addr(s, SlotSjw), 1, 32'h00FF_FFFF);
        define(slot_addr(s, SlotUart), 8, 32'h0000_017F);
        define(slot_addr(s, SlotSpi), 8, 32'h0000_0F3F);
        define(slot_addr(s, SlotExt), 0, 32'h1);
        for (int unsigned c = 0; c < NumComparators; c++) begin
          define(cmp_addr(s, c, CmpCtrl), 0, 32'h01F1_3F07);
          define(cmp_addr(s, c, CmpA), 0, 32'hFFFF_FFFF);
          define(cmp_addr(s, c, CmpB), 0, 32'hFFFF_FFFF);
        end
      end
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        define(cond_addr(k, CondCtrl), 0, 32'h0000_03F3);
        define(cond_addr(k, CondSlots), 0, 32'h1F1F_1F1F);
      end
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          define(branch_addr(st, b), 0, 32'h0073_1377);
        end
      end
      for (int unsigned k = 0; k < build.num_counters; k++) begin
        define(counter_addr(k, CounterCtrl), 0, 32'h77);
        define(counter_addr(k, CounterLimit), 1, 32'h01FF_FFFF);
      end
      for (int unsigned k = 0; k < build.num_timers; k++) begin
        define(timer_addr(k, TimerState), 0, 32'h7);
        define(timer_addr(k, TimerLenLo), 16, 32'hFFFF_FFFF);
        define(timer_addr(k, TimerLenHi), 0, 32'hFF);
      end
      define(AddrHoldoffCtrl, 0, 32'h71);
      define(AddrHoldoffLenLo, 16, 32'hFFFF_FFFF);
      define(AddrHoldoffLenHi, 0, 32'hFF);
      define(AddrHoldoffEvents, 1, 32'h01FF_FFFF);
    endfunction

    function bit shadowed(bit [11:0] addr);
      return regs.exists(int'(addr));
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] byte_mask;
      bit [31:0] keep;
      if (!shadowed(addr)) return;
      byte_mask = '0;
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) byte_mask[8*b+:8] = 8'hFF;
      end
      keep = byte_mask & masks[int'(addr)];
      regs[int'(addr)] = (regs[int'(addr)] & ~keep) | (data & keep);
    endfunction

    function bit global_mapped(bit [11:0] addr);
      case (addr)
        AddrId, AddrBuild0, AddrBuild1, AddrCtrl, AddrMode, AddrStatus, AddrError, AddrErrorAddr,
        AddrIrqStatus, AddrIrqEnable, AddrTrigCount, AddrLastTsLo, AddrLastTsHi, AddrLastInfo,
        AddrRearmTsLo, AddrRearmTsHi:
        return 1;
        default: return 0;
      endcase
    endfunction

    function bit mapped(bit [11:0] addr);
      bit [11:0] word_addr;
      word_addr = {addr[11:2], 2'b00};
      return global_mapped(word_addr) || shadowed(word_addr);
    endfunction
  endclass

  // SLOT SETUP
  class lvt_slot_setup;
    proto_e focus;  // protocol forced on the first slot
    bit first;
    bit mix_all;  // other slots may take any protocol
    bit long_period;
    int unsigned long_log2 = 24;
    int unsigned period_log2_max = 12;  // top band of an ordinary draw
    int unsigned spc;

    // Directed tests put these data bytes into frames
    int unsigned pattern_percent;
    bit [7:0] pattern[2];

    // Weighted draws are rolls mapped in post_randomize, since dist and
    // arithmetic constraints slow the solver by an order of magnitude.
    rand proto_e proto;
    rand int unsigned traffic_roll;  // 0 keeps the slot idle
    rand int unsigned band_roll;
    rand int unsigned period_log2;
    rand bit [23:0] period_mantissa;
    rand int unsigned period_frac;
    rand int unsigned sample_share;  // sample point in percent of the period
    rand int unsigned sample_frac;
    rand int unsigned sample_style;
    rand int unsigned sjw_roll;
    rand int unsigned sjw_style;
    rand int unsigned data_bits;
    rand int unsigned parity;
    rand bit stop2;
    rand int unsigned word_bits;
    rand bit msb_first;
    rand bit cpol;
    rand bit cpha;
    rand bit cs_high;
    rand bit lin_enhanced;
    rand bit clock_invert;
    rand bit data_invert;
    rand bit select_invert;
    rand int mismatch_ppm;
    rand int unsigned jitter;
    rand int unsigned half_min;
    rand int unsigned half_span;
    rand int unsigned error_roll;
    rand int unsigned error_level;
    rand int unsigned glitch_percent;
    rand int unsigned drop_roll;
    rand int unsigned drop_level;
    rand int unsigned min_gap_percent;
    rand bit [31:0] hot_value;

    // Derived in post_randomize
    int unsigned period_int;
    int unsigned sample_int;
    int unsigned sjw;
    int unsigned half_max;
    int unsigned error_percent;
    int unsigned drop_percent;

    // Non-random results of the channel allocation
    int unsigned channel[NumLines];
    real bus_period_fixed;  // overrides the mismatch when set
    bit can_gap_data;  // CAN frames of 0x07, 0x87 data bytes

    constraint c_proto {
      proto inside {PROTO_OFF, PROTO_UART, PROTO_LIN, PROTO_CAN, PROTO_SPI, PROTO_I2C};
      (!mix_all && !first) -> proto inside {PROTO_OFF, PROTO_UART, PROTO_SPI};
      first -> proto == focus;
      traffic_roll < 7;
      first -> traffic_roll != 0;
    }

    constraint c_timing {
      band_roll < 100;
      period_log2 inside {[3 : 24]};
      period_frac < FracScale;
      sample_share inside {[1 : 99]};
      sample_frac < FracScale;
      sample_style < 10;
      sjw_roll < 1000;
      sjw_style < 10;
    }

    constraint c_format {
      data_bits inside {[5 : 9]};
      parity <= 4;
      word_bits inside {[4 : 32]};
    }

    constraint c_bus {
      mismatch_ppm inside {[-MismatchMaxPpm : MismatchMaxPpm]};
      jitter <= 2;
      half_min inside {[4 : 40]};
      half_span <= 56;
      error_roll < 10;
      error_level inside {[1 : 20]};
      glitch_percent <= 40;
      drop_roll < 2;
      drop_level inside {[1 : 30]};
      min_gap_percent <= 100;
    }

    // Periods are log-uniform within a band, and the bands favour short
    // periods so that a run of thousands of frames stays short.
    function void post_randomize();
      int unsigned log2;
      int unsigned top;
      top = (period_log2_max < 24) ? period_log2_max : 24;
      if (band_roll < 35) log2 = 3;
      else if (band_roll < 90) log2 = 4 + band_roll % 3;
      else if (band_roll < 98 || top < 10) log2 = 7 + band_roll % 3;
      else log2 = 10 + period_log2 % (top - 9);
      if (long_period) begin
        period_int = (1 << long_log2) - period_mantissa % (1 << (long_log2 - 4));
      end else begin
        period_int = (1 << log2) + period_mantissa % (1 << log2);
      end
      if (period_int >= PeriodTop) begin
        period_int  = PeriodTop;
        period_frac = 0;
      end

      // One CAN configuration in about fourteen runs 8 samples per bit with
      // SJW 3 and data bytes that leave ten bits between falling edges.
      can_gap_data = proto == PROTO_CAN && !long_period && band_roll < 35 && sjw_style >= 8;
      if (can_gap_data) begin
        period_int  = 8;
        period_frac = 0;
      end

      if (sample_style < 8) sample_int = period_int * (25 + sample_share / 2) / 100;
      else sample_int = 1 + longint'(period_int - 1) * sample_share / 100;
      if (sample_int < 1) sample_int = 1;
      if (sample_int >= period_int) sample_int = period_int - 1;

      if (sjw_style < 7) sjw = 1 + sjw_roll % ((period_int + 8) / 8);
      else if (sjw_style < 9) sjw = 0;
      else sjw = period_int - 5;
      if (sjw + 5 > period_int) sjw = period_int - 5;

      if (can_gap_data) sjw = 3;

      if (period_int < 16) jitter = 0;
      half_max = half_min + half_span;
      if (half_max > 60) half_max = 60;

      // An I2C slot mostly runs SCL near its minimum period, and takes the
      // long bands of the period draw as SCL half periods
      if (proto == PROTO_I2C && band_roll < 60) begin
        half_min = 4 + half_min % 6;
        half_max = half_min + half_span % 12;
      end
      if (proto == PROTO_I2C && band_roll >= 95) begin
        half_min = period_int / 2;
        half_max = half_min + half_span;
      end
      error_percent = (error_roll < 2) ? 0 : error_level;
      drop_percent  = (drop_roll == 0) ? 0 : drop_level;
    endfunction

    function bit traffic();
      return traffic_roll != 0;
    endfunction

    function bit asynchronous();
      return proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN};
    endfunction

    function real period_real();
      return real'(period_int) + real'(period_frac) / FracScale;
    endfunction

    function real bus_period();
      if (bus_period_fixed > 0.0) return bus_period_fixed;
      return period_real() * (1.0 + real'(mismatch_ppm) / 1.0e6);
    endfunction

    function int unsigned width();
      return (proto == PROTO_SPI) ? word_bits : data_bits;
    endfunction

    function bit [31:0] width_mask();
      return (width() >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width()) - 1);
    endfunction

    // Shortest pulse the bus makes, so a glitch filter never eats a real bit
    function int unsigned shortest_pulse();
      if (proto == PROTO_SPI || proto == PROTO_I2C) return half_min;
      return int'($floor(bus_period())) - 2 * jitter - 1;
    endfunction

    function bit invert_of(int unsigned line);
      case (line)
        LineClock: return clock_invert;
        LineData:  return data_invert;
        default:   return select_invert;
      endcase
    endfunction

    function bit [NumLines-1:0] lines();
      if (proto == PROTO_SPI) return 3'b111;
      if (proto == PROTO_I2C) return 3'b011;
      return 3'b010;
    endfunction
  endclass

  `include "lvt_tb_fields.svh"

  // CONFIGURATION
  // One randomize() call per configuration draws every knob below, and the
  // register arrays are filled from the knobs afterwards. Verilator solves
  // only a few calls a second under load and mishandles array size
  // constraints, so nothing is randomized per comparator or per branch.
  class lvt_config;
    lvt_build_t build;
    proto_e focus;
    bit long_period;
    bit mix_all;  // other slots may run LIN, CAN or I2C
    int unsigned period_log2_max = 12;
    lvt_slot_setup slots[MaxSlots];

    // Build sizes seen by the constraints
    int unsigned num_channels;
    int unsigned spc;
    int unsigned num_states;
    int unsigned num_counters;
    int unsigned num_timers;
    int unsigned num_conditions;

    rand int unsigned num_states_used;
    rand bit single_shot;
    rand int unsigned bubble_percent;
    rand int unsigned bubble_burst;
    rand int unsigned frames;

    // LINE SELECTION AND GLITCH KNOBS
    rand int unsigned channel_key[MaxChannels];  // allocation order
    rand bit [ChanW-1:0] spare_channel[MaxSlots][NumLines];  // lines the protocol leaves unused
    rand bit glitch_on[MaxChannels];
    rand bit [GlitchW-1:0] glitch_draw[MaxChannels];

    // COMPARATOR KNOBS
    rand bit cmp_on[MaxSlots][NumComparators];
    rand bit [1:0] cmp_kind_draw[MaxSlots][NumComparators];
    rand int unsigned cmp_field_roll[MaxSlots][NumComparators];
    rand bit cmp_any_draw[MaxSlots][NumComparators];
    rand bit [OccW-1:0] cmp_occ_draw[MaxSlots][NumComparators];
    rand bit cmp_format_draw[MaxSlots][NumComparators];
    rand int unsigned cmp_value_style[MaxSlots][NumComparators];
    rand int unsigned cmp_mask_style[MaxSlots][NumComparators];
    rand bit [31:0] cmp_value_draw[MaxSlots][NumComparators];
    rand bit [31:0] cmp_other_draw[MaxSlots][NumComparators];
    rand int unsigned cmp_bit_draw[MaxSlots][NumComparators];
    rand int unsigned cmp_spread_draw[MaxSlots][NumComparators];

    // CONDITION KNOBS
    rand bit cond_on[MaxConditions];
    rand bit cond_top_and_draw[MaxConditions];
    rand bit cond_qual_only[MaxConditions];
    rand bit cond_slot_draw[MaxConditions][MaxSlots];
    rand bit [NumComparators-1:0] cond_cmp_draw[MaxConditions][MaxSlots];
    rand bit cond_cmp_all[MaxConditions][MaxSlots];
    rand bit cond_slot_and_draw[MaxConditions][MaxSlots];
    rand bit cond_qual_draw[MaxConditions][NumQualifiers];

    // BRANCH KNOBS
    rand int unsigned states_roll;
    int unsigned states_used;  // states of a full sequence draw
    rand int unsigned branch_count[MaxStates];
    rand bit br_on[MaxStates][NumBranches];
    rand bit [1:0] br_kind[MaxStates][NumBranches];
    rand bit [CondW-1:0] br_index[MaxStates][NumBranches];
    rand bit br_bound[MaxStates][NumBranches];  // counter or timer of the own state
    rand bit [1:0] br_window[MaxStates][NumBranches];
    rand bit br_window_timer[MaxStates][NumBranches];
    rand bit [1:0] br_action[MaxStates][NumBranches];
    rand bit [StateW-1:0] br_target[MaxStates][NumBranches];
    rand int unsigned br_cond_pick[MaxStates][NumBranches];
    rand int unsigned trigger_slot;
    rand bit restart_first;
    rand bit restart_swap;
    rand int unsigned restart_slot;

    // COUNTER, TIMER AND HOLDOFF KNOBS
    rand int unsigned counter_state_draw[MaxCounters];
    rand int unsigned counter_cond_pick[MaxCounters];
    rand int unsigned counter_limit_draw[MaxCounters];
    rand int unsigned timer_state_draw[MaxTimers];
    rand longint unsigned timer_length_draw[MaxTimers];
    rand bit holdoff_events_on;
    rand int unsigned holdoff_cond_pick;
    rand int unsigned holdoff_events_draw;
    rand longint unsigned holdoff_length_draw;

    // QUALIFIER KNOBS
    rand int unsigned qual_kind_roll[NumQualifiers];
    rand bit qual_falling_draw[NumQualifiers];
    rand bit qual_extra[NumQualifiers];
    rand bit [ChanW-1:0] qual_extra_channel[NumQualifiers];
    rand bit [ChanW-1:0] qual_clock_draw[NumQualifiers];
    rand bit [ChanW-1:0] qual_data_draw[NumQualifiers];
    rand bit [MarginW-1:0] qual_setup_draw[NumQualifiers];
    rand bit [MarginW-1:0] qual_hold_draw[NumQualifiers];
    rand bit qual_low_draw[NumQualifiers];
    rand bit [1:0] qual_mode_draw[NumQualifiers];
    rand bit [PulseW-1:0] qual_min_draw[NumQualifiers];
    rand bit [PulseW-1:0] qual_span_draw[NumQualifiers];

    constraint c_seq {
      num_states_used inside {[1 : 2]};
      single_shot dist {
        0 := 4,
        1 := 1
      };
    }

    constraint c_traffic {
      bubble_percent dist {
        0 := 4,
        [1 : 5] := 4,
        [6 : 30] := 2
      };
      bubble_burst inside {[1 : 4]};
      frames inside {[20 : 150]};
    }

    constraint c_lines {
      foreach (channel_key[ch]) channel_key[ch] < 1024;
      foreach (spare_channel[s, l]) spare_channel[s][l] < num_channels;
      foreach (glitch_on[ch]) {
        glitch_on[ch] dist {
          0 := 35,
          1 := 65
        };
        glitch_draw[ch] inside {[1 : spc]};
      }
    }

    constraint c_cmp {
      foreach (cmp_on[s, c]) {
        cmp_on[s][c] dist {
          1 := 3,
          0 := 1
        };
        cmp_field_roll[s][c] < 100;
        cmp_any_draw[s][c] dist {
          1 := 7,
          0 := 3
        };
        cmp_occ_draw[s][c] dist {
          0 :/ 60,
          [1 : 3] :/ 30,
          [4 : 15] :/ 10
        };
        cmp_value_style[s][c] < 10;
        cmp_mask_style[s][c] < 10;
        cmp_bit_draw[s][c] < 32;
        cmp_spread_draw[s][c] < 4;
      }
    }

    // Condition 0 on slot 0 is forced when the arrays are filled. The solver
    // fixes a dist bucket first and then fails on a clashing equality.
    constraint c_cond {
      foreach (cond_on[k]) {
        cond_on[k] dist {
          1 := 1,
          0 := 1
        };
        cond_top_and_draw[k] dist {
          1 := 1,
          0 := 4
        };
        cond_qual_only[k] dist {
          1 := 3,
          0 := 7
        };
      }
      foreach (cond_slot_draw[k, s]) {
        cond_slot_draw[k][s] dist {
          1 := 45,
          0 := 55
        };
        cond_cmp_all[k][s] dist {
          1 := 3,
          0 := 7
        };
        cond_slot_and_draw[k][s] dist {
          1 := 1,
          0 := 4
        };
      }
      foreach (cond_qual_draw[k, q]) {
        cond_qual_draw[k][q] dist {
          1 := 3,
          0 := 7
        };
      }
    }

    constraint c_branch {
      states_roll dist {
        0 := 3,
        1 := 3,
        [2 : MaxStates - 1] := 1
      };
      trigger_slot dist {
        0 := 7,
        [1 : NumBranches - 1] := 1
      };
      restart_slot inside {[1 : NumBranches - 1]};
      restart_first dist {
        1 := 2,
        0 := 3
      };
      restart_swap dist {
        1 := 1,
        0 := 4
      };
      foreach (branch_count[st]) branch_count[st] inside {[1 : NumBranches]};
      foreach (br_kind[st, b]) {
        br_on[st][b] dist {
          1 := 1,
          0 := 1
        };
        br_kind[st][b] dist {
          BR_COND := 5,
          BR_COUNTER := 3,
          BR_TIMEOUT := 2
        };
        (br_kind[st][b] == BR_COND) -> br_index[st][b] < num_conditions;
        (br_kind[st][b] == BR_COUNTER) -> br_index[st][b] < num_counters;
        (br_kind[st][b] == BR_TIMEOUT) -> br_index[st][b] < num_timers;
        br_bound[st][b] dist {
          1 := 9,
          0 := 1
        };
        br_window[st][b] dist {
          WIN_NONE   := 6,
          WIN_WITHIN := 2,
          WIN_AFTER  := 2
        };
        br_window_timer[st][b] < num_timers;
        br_action[st][b] dist {
          ACT_ADVANCE := 40,
          ACT_TRIGGER := 35,
          ACT_RESTART := 25
        };
        br_cond_pick[st][b] < 1024;
      }
    }

    // Short limits, windows and holdoffs are common so that every limit,
    // timeout and re-arm path is taken, and the top of each range appears.
    constraint c_counters {
      foreach (counter_state_draw[k]) {
        counter_cond_pick[k] < 1024;
        counter_limit_draw[k] dist {
          [1 : 5] :/ 80,
          [6 : 256] :/ 9,
          [257 : LimitMax - 1] :/ 7,
          LimitMax :/ 4
        };
      }
      foreach (timer_state_draw[k]) {
        timer_length_draw[k] inside {[spc : TimeMax]};
        timer_length_draw[k] dist {
          [spc : 300] :/ 60,
          [301 : 3000] :/ 24,
          [3001 : 64'h100_0000] :/ 8,
          [64'h100_0001 : TimeMax - 1] :/ 5,
          TimeMax :/ 3
        };
      }
      holdoff_events_on dist {
        1 := 2,
        0 := 3
      };
      holdoff_cond_pick < 1024;
      holdoff_events_draw dist {
        [1 : 5] :/ 85,
        [6 : 256] :/ 7,
        [257 : LimitMax - 1] :/ 5,
        LimitMax :/ 3
      };
      holdoff_length_draw inside {[spc : TimeMax]};
      holdoff_length_draw dist {
        spc :/ 25,
        [spc + 1 : 400] :/ 35,
        [401 : 20000] :/ 20,
        [20001 : 400000] :/ 12,
        [400001 : 64'h100_0000] :/ 4,
        [64'h100_0001 : TimeMax - 1] :/ 3,
        TimeMax :/ 1
      };
    }

    constraint c_qualifiers {
      foreach (qual_kind_roll[q]) {
        qual_kind_roll[q] < 10;
        qual_extra[q] dist {
          1 := 1,
          0 := 3
        };
        qual_extra_channel[q] < num_channels;
        qual_clock_draw[q] < num_channels;
        qual_data_draw[q] < num_channels;
        qual_setup_draw[q] dist {
          [ 0 :  12] :/ 85,
          [13 : 255] :/ 15
        };
        qual_hold_draw[q] dist {
          [ 0 :  12] :/ 85,
          [13 : 255] :/ 15
        };
        qual_min_draw[q] dist {
          [0 : 40] :/ 85,
          [41 : 4095] :/ 10,
          [4096 : 32'hFFFF_FFFF] :/ 5
        };
        qual_span_draw[q] dist {
          [0 : 40] :/ 85,
          [41 : 4095] :/ 10,
          [4096 : 32'hFFFF_FFFF] :/ 5
        };
      }
    }

    bit [NumLines-1:0] line_used[MaxSlots];
    bit [4:0] glitch[MaxChannels];
    bit channel_used[MaxChannels];
    int unsigned channel_limit[MaxChannels];

    cmp_cfg_t cmp[MaxSlots][NumComparators];
    cond_cfg_t cond[MaxConditions];
    branch_cfg_t branch[MaxStates][NumBranches];
    int unsigned holdoff_length_lo;
    int unsigned holdoff_length_hi;
    int unsigned idle_next;  // next knob set that idle_branch() hands out

    // Counters, timers, event holdoff and qualifiers, written only with seq_extras
    bit seq_extras;
    int unsigned counter_state[MaxCounters];
    int unsigned counter_cond[MaxCounters];
    int unsigned counter_limit[MaxCounters];
    int unsigned timer_state[MaxTimers];
    longint unsigned timer_length[MaxTimers];
    bit holdoff_by_events;
    int unsigned holdoff_cond;
    int unsigned holdoff_events;
    qual_cfg_t qual[NumQualifiers];
    bit qual_driven[NumQualifiers];  // a generator owns the qualifier channels
    int unsigned qual_data_channel[NumQualifiers];

    function new(lvt_build_t build);
      this.build = build;
      num_channels = build.num_channels;
      spc = build.spc;
      num_states = build.num_states;
      num_counters = build.num_counters;
      num_timers = build.num_timers;
      num_conditions = build.num_conditions;
      for (int s = 0; s < MaxSlots; s++) begin
        slots[s] = new();
      end
      for (int k = 0; k < MaxCounters; k++) begin
        counter_state[k] = 0;
        counter_cond[k]  = 0;
        counter_limit[k] = 1;
      end
      for (int k = 0; k < MaxTimers; k++) begin
        timer_state[k]  = 0;
        timer_length[k] = 16;
      end
      holdoff_events = 1;
      for (int q = 0; q < NumQualifiers; q++) begin
        qual[q] = '0;
      end
    endfunction

    // Random draw of the slots and every knob. Tests may change the slot
    // setups before finish() fills the register arrays.
    function bit draw(proto_e focus, bit long_period, int unsigned long_log2 = 24);
      this.focus = focus;
      this.long_period = long_period;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        slots[s].focus = focus;
        slots[s].first = (s == 0);
        slots[s].long_period = long_period && (s == 0);
        slots[s].long_log2 = long_log2;
        slots[s].spc = build.spc;
        slots[s].mix_all = mix_all;
        slots[s].period_log2_max = period_log2_max;
        if (slots[s].randomize() == 0) return 0;
      end
      if (this.randomize() == 0) return 0;
      if (long_period) begin
        slots[0].data_bits = 5;
        slots[0].parity = PARITY_NONE;
        slots[0].stop2 = 0;
        slots[0].error_percent = 0;
        frames = 1;
      end
      return 1;
    endfunction

    function void post_randomize();
      idle_next   = 0;
      states_used = 1 + states_roll % num_states;
    endfunction

    function void finish();
      allocate_channels();
      draw_glitch();
      build_tree();
    endfunction

    // A new tree for a commit while armed: one more draw, then the arrays.
    // The slots, channels and glitch lengths stay as they are.
    function void draw_tree();
      int unsigned keep_states;
      bit keep_single;
      keep_states = num_states_used;
      keep_single = single_shot;
      if (this.randomize() == 0) $fatal(1, "tree draw failed");
      num_states_used = keep_states;
      single_shot = keep_single;
      build_tree();
    endfunction

    function void build_tree();
      draw_comparators();
      draw_conditions();
      draw_branches();
      draw_holdoff();
    endfunction

    function bit slot_active(int unsigned s);
      return s < build.num_slots && slots[s].proto != PROTO_OFF;
    endfunction

    // CHANNEL ALLOCATION
    function void allocate_channels();
      int unsigned order[$];
      int unsigned next;
      int unsigned needed;
      int unsigned held;
      int position;
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        channel_used[ch]  = 0;
        channel_limit[ch] = build.spc;
      end

      // Channels in the order of their keys
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        order.push_back(ch);
        position = int'(order.size()) - 1;
        while (position > 0 && channel_key[order[position-1]] > channel_key[ch]) begin
          held = order[position-1];
          order[position-1] = ch;
          order[position] = held;
          position--;
        end
      end

      next = 0;
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        line_used[s] = '0;
        for (int l = 0; l < NumLines; l++) begin
          slots[s].channel[l] = spare_channel[s][l];
        end
        if (!slot_active(s)) continue;
        line_used[s] = slots[s].lines();
        needed = $countones(line_used[s]);
        if (next + needed > build.num_channels) begin
          slots[s].proto = PROTO_OFF;
          line_used[s]   = '0;
          continue;
        end
        for (int l = 0; l < NumLines; l++) begin
          if (line_used[s][l]) begin
            slots[s].channel[l] = order[next];
            channel_used[order[next]] = 1;
            next++;
          end
        end
      end
    endfunction

    // A glitch length never reaches the shortest pulse of a slot on that
    // channel, so the filter never eats a real bit.
    function void draw_glitch();
      int unsigned limit;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (!slot_active(s)) continue;
        for (int l = 0; l < NumLines; l++) begin
          if (!line_used[s][l]) continue;
          limit = slots[s].shortest_pulse();
          if (limit < channel_limit[slots[s].channel[l]])
            channel_limit[slots[s].channel[l]] = limit;
        end
      end
      for (int unsigned ch = 0; ch < MaxChannels; ch++) begin
        glitch[ch] = '0;
        if (ch >= build.num_channels || !glitch_on[ch]) continue;
        limit = (channel_limit[ch] < 1) ? 1 : channel_limit[ch];
        glitch[ch] = 5'((glitch_draw[ch] <= limit) ? glitch_draw[ch] : 1 + (glitch_draw[ch] - 1) % limit);
      end
    endfunction

    // COMPARATORS
    function field_id_e draw_field(proto_e proto, int unsigned roll);
      if (proto inside {PROTO_LIN, PROTO_CAN, PROTO_I2C}) return proto_field(proto, roll);
      if (proto == PROTO_SPI) begin
        if (roll < 78) return SPI_WORD;
        if (roll < 93) return SPI_CS_ABORT;
        return BITRATE_ERR;
      end
      if (roll < 64) return UART_DATA;
      if (roll < 73) return UART_PARITY;
      if (roll < 82) return UART_PARITY_ERR;
      if (roll < 91) return UART_FRAME_ERR;
      return UART_BREAK;
    endfunction

    function int unsigned field_width(int unsigned s, field_id_e field, bit format = 0);
      if (field == UART_DATA || field == SPI_WORD) return slots[s].width();
      return proto_field_width(field, format);
    endfunction

    function bit [31:0] random_mask(int unsigned s, int unsigned c, int unsigned width);
      bit [31:0] full;
      full = (width >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
      case (cmp_mask_style[s][c])
        0: return '0;
        1, 2, 3: return full;
        4: return 32'h1 << (cmp_bit_draw[s][c] % width);
        5: return cmp_other_draw[s][c];
        default: return cmp_other_draw[s][c] & full;
      endcase
    endfunction

    function void draw_comparator(int unsigned s, int unsigned c);
      cmp_cfg_t entry;
      int unsigned width;
      bit [31:0] hot;
      bit [31:0] spread;
      bit [31:0] full;
      bit [31:0] value;
      bit [31:0] other;
      entry = '0;
      entry.enable = cmp_on[s][c];
      entry.kind = cmp_kind_e'(cmp_kind_draw[s][c]);
      entry.field = draw_field(slots[s].proto, cmp_field_roll[s][c]);
      entry.occ_any = cmp_any_draw[s][c];
      entry.format = cmp_format_draw[s][c];  // ignored outside CAN_ID and I2C_ADDR
      entry.occurrence = cmp_occ_draw[s][c];
      if (slots[s].proto == PROTO_SPI || counted_field(entry.field)) begin
        entry.occurrence = cmp_occ_draw[s][c] % 4;
      end
      width = field_width(s, entry.field, entry.format);
      full = (width >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
      hot = (width == 1) ? 32'h1 : (slots[s].hot_value & full);
      spread = 32'(cmp_spread_draw[s][c]) << (cmp_bit_draw[s][c] % ((width > 2) ? width - 1 : 1));
      value = cmp_value_draw[s][c];
      other = cmp_other_draw[s][c];
      case (entry.kind)
        CMP_MASK_EQ, CMP_MASK_NE: begin
          entry.a = (cmp_value_style[s][c] < 8) ? hot : (value & full);
          entry.b = (width == 1) ? 32'h1 : random_mask(s, c, width);
        end
        CMP_IN_RANGE: begin
          entry.a = (hot > spread) ? hot - spread : 0;
          entry.b = (full - hot > spread) ? hot + spread : full;
          if (cmp_value_style[s][c] == 0) entry.b = other;
        end
        default: begin
          entry.a = value & full;
          entry.b = other & full;
          if (entry.a > entry.b) begin
            entry.a = other & full;
            entry.b = (cmp_value_style[s][c] < 5) ? full : value & full;
          end
        end
      endcase
      cmp[s][c] = entry;
    endfunction

    function void draw_comparators();
      for (int unsigned s = 0; s < MaxSlots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          cmp[s][c] = '0;
          if (slot_active(s)) draw_comparator(s, c);
        end
      end
    endfunction

    // CONDITIONS
    function bit [NumComparators-1:0] enabled_comparators(int unsigned s);
      bit [NumComparators-1:0] mask;
      for (int unsigned c = 0; c < NumComparators; c++) begin
        mask[c] = cmp[s][c].enable;
      end
      return mask;
    endfunction

    function void draw_condition(int unsigned k);
      cond_cfg_t entry;
      bit [NumComparators-1:0] enabled;
      bit [NumComparators-1:0] chosen;
      entry = '0;
      entry.enable = cond_on[k] || k == 0;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (!slot_active(s) || !(cond_slot_draw[k][s] || (k == 0 && s == 0))) continue;
        enabled = enabled_comparators(s);
        if (enabled == '0) begin
          cmp[s][0].enable = 1;
          enabled = 4'b0001;
        end
        chosen = enabled & cond_cmp_draw[k][s];
        if (chosen == '0 || cond_cmp_all[k][s]) chosen = enabled;
        entry.slot_mask[s] = 1;
        entry.cmp_mask[s]  = chosen;
        entry.slot_and[s]  = cond_slot_and_draw[k][s];
      end
      entry.top_and = cond_top_and_draw[k];
      cond[k] = entry;
    endfunction

    function void draw_conditions();
      for (int unsigned k = 0; k < MaxConditions; k++) begin
        cond[k] = '0;
        if (k < build.num_conditions) draw_condition(k);
      end
    endfunction

    function int unsigned enabled_condition(int unsigned roll);
      int unsigned candidates[$];
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        if (cond[k].enable && cond[k].slot_mask != '0) candidates.push_back(k);
      end
      return candidates[roll%candidates.size()];
    endfunction

    // BRANCHES
    // Disabled branches carry drawn fields too, so the commit range checks
    // see every encoding. Each call hands out the next knob set.
    function branch_cfg_t idle_branch();
      branch_cfg_t entry;
      int unsigned st;
      int unsigned b;
      st = (idle_next / NumBranches) % build.num_states;
      b  = idle_next % NumBranches;
      idle_next++;
      entry = '0;
      entry.kind = BR_COND;
      entry.index = CondW'(br_cond_pick[st][b] % build.num_conditions);
      entry.window = WIN_NONE;
      entry.window_timer = br_window_timer[st][b];
      entry.action = action_e'(br_action[st][b]);
      entry.target = StateW'(br_target[st][b] % build.num_states);
      return entry;
    endfunction

    function branch_cfg_t cond_branch(action_e action, int unsigned target, int unsigned roll);
      branch_cfg_t entry;
      entry = idle_branch();
      entry.enable = 1;
      entry.index = CondW'(enabled_condition(roll));
      entry.action = action;
      entry.target = StateW'(target);
      return entry;
    endfunction

    // Branch 0 of state 0 triggers, and every other branch is idle
    function void trigger_branch(branch_kind_e kind, int unsigned index);
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) branch[st][b] = idle_branch();
      end
      branch[0][0].enable = 1;
      branch[0][0].kind = kind;
      branch[0][0].index = CondW'(index);
      branch[0][0].window = WIN_NONE;
      branch[0][0].action = ACT_TRIGGER;
    endfunction

    function void draw_branches();
      int unsigned slot_index;
      idle_next = 0;
      for (int unsigned st = 0; st < MaxStates; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          branch[st][b] = (st < build.num_states) ? idle_branch() : '0;
        end
      end
      slot_index = trigger_slot;
      if (num_states_used == 1) begin
        branch[0][slot_index] = cond_branch(ACT_TRIGGER, 0, br_cond_pick[0][0]);
        if (slot_index > 0 && restart_first)
          branch[0][0] = cond_branch(ACT_RESTART, 0, br_cond_pick[0][1]);
      end else begin
        branch[0][slot_index] = cond_branch(ACT_ADVANCE, 1, br_cond_pick[0][0]);
        branch[1][0] = cond_branch(ACT_TRIGGER, 0, br_cond_pick[1][0]);
        if (restart_first)
          branch[1][restart_slot] = cond_branch(ACT_RESTART, 0, br_cond_pick[1][1]);
        if (restart_swap) begin
          branch[1][1] = branch[1][0];
          branch[1][0] = cond_branch(ACT_RESTART, 0, br_cond_pick[1][2]);
        end
      end
    endfunction

    function void draw_holdoff();
      holdoff_length_lo = holdoff_length_draw[31:0];
      holdoff_length_hi = 32'(holdoff_length_draw[39:32]);
    endfunction

    function longint unsigned holdoff_length();
      return {holdoff_length_hi[7:0], holdoff_length_lo};
    endfunction

    // SEQUENCER DRAW
    function void finish_sequence();
      seq_extras = 1;
      allocate_channels();
      draw_qualifiers();
      draw_glitch();
      draw_comparators();
      draw_conditions();
      add_qualifier_leaves();
      draw_sequence();
    endfunction

    function void draw_qualifiers();
      int unsigned spare[$];
      int unsigned roll;
      int unsigned clock_channel;
      int unsigned data_channel;
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        if (!channel_used[ch]) spare.push_back(ch);
      end
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        qual[q] = '0;
        qual_driven[q] = 0;
        roll = qual_kind_roll[q];
        if (roll < 2) continue;
        if (roll < 6) begin
          qual[q].kind = QUAL_SETUP_HOLD;
          if (spare.size() >= 2) begin
            clock_channel = spare.pop_front();
            data_channel = spare.pop_front();
            qual_driven[q] = 1;
            channel_used[clock_channel] = 1;
            channel_used[data_channel] = 1;
          end else begin
            clock_channel = qual_clock_draw[q];
            data_channel  = qual_data_draw[q];
          end
          qual[q].clock_channel = ChanW'(clock_channel);
          qual[q].clock_falling = qual_falling_draw[q];
          qual[q].data_mask = MaxChannels'(1 << data_channel);
          if (qual_extra[q]) qual[q].data_mask[qual_extra_channel[q]] = 1'b1;
          qual[q].setup = qual_setup_draw[q];
          qual[q].hold = qual_hold_draw[q];
          qual_data_channel[q] = data_channel;
        end else begin
          qual[q].kind = QUAL_PULSE;
          if (spare.size() >= 1) begin
            data_channel = spare.pop_front();
            qual_driven[q] = 1;
            channel_used[data_channel] = 1;
          end else begin
            data_channel = qual_data_draw[q];
          end
          qual[q].pulse_channel = ChanW'(data_channel);
          qual[q].pulse_low = qual_low_draw[q];
          qual[q].pulse_mode = pulse_mode_e'(qual_mode_draw[q]);
          qual[q].pulse_min = qual_min_draw[q];
          qual[q].pulse_max = (qual_span_draw[q] > ~qual_min_draw[q]) ? '1 :
              qual_min_draw[q] + qual_span_draw[q];
          qual_data_channel[q] = data_channel;
        end
      end
    endfunction

    // Qualifiers join enabled conditions as leaves, and a condition may be
    // made of qualifiers alone.
    function void add_qualifier_leaves();
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        for (int unsigned q = 0; q < NumQualifiers; q++) begin
          if (qual[q].kind == QUAL_OFF) continue;
          if (cond_qual_draw[k][q]) cond[k].qual_mask[q] = 1'b1;
        end
        if (k > 0 && cond[k].qual_mask != '0 && cond_qual_only[k]) begin
          cond[k].slot_mask = '0;
          cond[k].cmp_mask = '0;
          cond[k].enable = 1;
        end
      end
    endfunction

    // One pick in ten may name a disabled or empty condition
    function int unsigned any_condition(int unsigned roll);
      if (roll % 10 != 0) return enabled_condition(roll / 10);
      return (roll / 10) % build.num_conditions;
    endfunction

    function int unsigned bound_counter(int unsigned state, bit bound, int unsigned roll);
      int unsigned candidates[$];
      for (int unsigned k = 0; k < build.num_counters; k++) begin
        if (counter_state[k] == state) candidates.push_back(k);
      end
      if (candidates.size() == 0 || !bound) return roll % build.num_counters;
      return candidates[roll%candidates.size()];
    endfunction

    function int unsigned bound_timer(int unsigned state, bit bound, int unsigned roll);
      int unsigned candidates[$];
      for (int unsigned k = 0; k < build.num_timers; k++) begin
        if (timer_state[k] == state) candidates.push_back(k);
      end
      if (candidates.size() == 0 || !bound) return roll % build.num_timers;
      return candidates[roll%candidates.size()];
    endfunction

    function branch_cfg_t random_branch(int unsigned st, int unsigned b);
      branch_cfg_t entry;
      entry = '0;
      entry.enable = 1;
      entry.kind = branch_kind_e'(br_kind[st][b]);
      case (entry.kind)
        BR_COND: entry.index = CondW'(any_condition(br_cond_pick[st][b]));
        BR_COUNTER: entry.index = CondW'(bound_counter(st, br_bound[st][b], br_index[st][b]));
        default: entry.index = CondW'(bound_timer(st, br_bound[st][b], br_index[st][b]));
      endcase
      entry.window = window_e'(br_window[st][b]);
      entry.window_timer = 1'(bound_timer(st, 1'b1, br_window_timer[st][b]));
      entry.action = action_e'(br_action[st][b]);
      entry.target = StateW'(br_target[st][b] % states_used);
      return entry;
    endfunction

    function void draw_sequence();
      bit triggers;
      num_states_used = states_used;
      for (int unsigned k = 0; k < build.num_counters; k++) begin
        counter_state[k] = counter_state_draw[k] % states_used;
        counter_cond[k]  = any_condition(counter_cond_pick[k]);
        counter_limit[k] = counter_limit_draw[k];
      end
      for (int unsigned k = 0; k < build.num_timers; k++) begin
        timer_state[k]  = timer_state_draw[k] % states_used;
        timer_length[k] = timer_length_draw[k];
      end
      idle_next = 0;
      for (int unsigned st = 0; st < MaxStates; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          branch[st][b] = (st < build.num_states) ? idle_branch() : '0;
        end
      end
      triggers = 0;
      for (int unsigned st = 0; st < states_used; st++) begin
        for (int unsigned b = 0; b < branch_count[st]; b++) begin
          branch[st][b] = random_branch(st, b);
          if (branch[st][b].action == ACT_TRIGGER) triggers = 1;
        end
      end
      if (!triggers) branch[states_used-1][0].action = ACT_TRIGGER;
      holdoff_by_events = holdoff_events_on;
      holdoff_cond = any_condition(holdoff_cond_pick);
      holdoff_events = holdoff_events_draw;
      draw_holdoff();
    endfunction


    function string describe_sequence();
      string text;
      if (holdoff_by_events) begin
        text = $sformatf(
            "%0d states, holdoff of %0d events of condition %0d, single shot %0d",
            num_states_used,
            holdoff_events,
            holdoff_cond,
            single_shot
        );
      end else begin
        text = $sformatf(
            "%0d states, holdoff of %0d samples, single shot %0d",
            num_states_used,
            holdoff_length(),
            single_shot
        );
      end
      for (int unsigned st = 0; st < num_states_used; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          if (!branch[st][b].enable) continue;
          text = {
            text,
            $sformatf(
                "; s%0d.b%0d %s %0d window %0d timer %0d %s%s",
                st,
                b,
                branch[st][b].kind.name(),
                branch[st][b].index,
                branch[st][b].window,
                branch[st][b].window_timer,
                branch[st][b].action.name(),
                (branch[st][b].action == ACT_ADVANCE) ? $sformatf(
                    " %0d", branch[st][b].target
                ) : ""
            )
          };
        end
      end
      for (int unsigned k = 0; k < build.num_counters; k++) begin
        text = {
          text,
          $sformatf(
              "; counter %0d state %0d cond %0d limit %0d",
              k,
              counter_state[k],
              counter_cond[k],
              counter_limit[k]
          )
        };
      end
      for (int unsigned k = 0; k < build.num_timers; k++) begin
        text = {
          text, $sformatf("; timer %0d state %0d length %0d", k, timer_state[k], timer_length[k])
        };
      end
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        text = {
          text,
          $sformatf(
              "; qual %0d kind %0d clock %0d data mask 0x%0h setup %0d hold %0d pulse ch %0d low %0d mode %0d min %0d max %0d",
              q,
              qual[q].kind,
              qual[q].clock_channel,
              qual[q].data_mask,
              qual[q].setup,
              qual[q].hold,
              qual[q].pulse_channel,
              qual[q].pulse_low,
              qual[q].pulse_mode,
              qual[q].pulse_min,
              qual[q].pulse_max
          )
        };
      end
      return text;
    endfunction

    function string describe();
      string text;
      text = "";
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (!slot_active(s)) continue;
        if (slots[s].proto == PROTO_UART) begin
          text = {
            text,
            $sformatf(
                "slot %0d UART data ch %0d inv %0d, T %0d+%0d/256, SP %0d+%0d/256, SJW %0d, %0d bits, parity %0d, stop %0d, mismatch %0d ppm, traffic %0d; ",
                s,
                slots[s].channel[LineData],
                slots[s].data_invert,
                slots[s].period_int,
                slots[s].period_frac,
                slots[s].sample_int,
                slots[s].sample_frac,
                slots[s].sjw,
                slots[s].data_bits,
                slots[s].parity,
                slots[s].stop2 + 1,
                slots[s].mismatch_ppm,
                slots[s].traffic()
            )
          };
        end else if (slots[s].proto != PROTO_SPI) begin
          text = {
            text,
            $sformatf(
                "slot %0d %s ch %0d/%0d, T %0d+%0d/256, SP %0d+%0d/256, SJW %0d, mismatch %0d ppm, half %0d..%0d, traffic %0d; ",
                s,
                slots[s].proto.name(),
                slots[s].channel[LineClock],
                slots[s].channel[LineData],
                slots[s].period_int,
                slots[s].period_frac,
                slots[s].sample_int,
                slots[s].sample_frac,
                slots[s].sjw,
                slots[s].mismatch_ppm,
                slots[s].half_min,
                slots[s].half_max,
                slots[s].traffic()
            )
          };
        end else begin
          text = {
            text,
            $sformatf(
                "slot %0d SPI ch %0d/%0d/%0d, %0d bits, msb %0d, cpol %0d, cpha %0d, cs high %0d, half %0d..%0d, traffic %0d; ",
                s,
                slots[s].channel[LineClock],
                slots[s].channel[LineData],
                slots[s].channel[LineSelect],
                slots[s].word_bits,
                slots[s].msb_first,
                slots[s].cpol,
                slots[s].cpha,
                slots[s].cs_high,
                slots[s].half_min,
                slots[s].half_max,
                slots[s].traffic()
            )
          };
        end
      end
      text = {text, $sformatf("single shot %0d, holdoff %0d", single_shot, holdoff_length())};
      return text;
    endfunction

    // REGISTER VALUES
    function bit [31:0] lines_value(int unsigned s);
      bit [31:0] value;
      value = '0;
      value[3:0] = 4'(slots[s].channel[LineClock]);
      value[4] = slots[s].clock_invert;
      value[11:8] = 4'(slots[s].channel[LineData]);
      value[12] = slots[s].data_invert;
      value[19:16] = 4'(slots[s].channel[LineSelect]);
      value[20] = slots[s].select_invert;
      return value;
    endfunction

    function bit [31:0] cmp_ctrl_value(cmp_cfg_t entry);
      bit [31:0] value;
      value = '0;
      value[0] = entry.enable;
      value[2:1] = entry.kind;
      value[13:8] = entry.field;
      value[16] = entry.occ_any;
      value[23:20] = entry.occurrence;
      value[24] = entry.format;
      return value;
    endfunction

    function bit [31:0] branch_value(branch_cfg_t entry);
      bit [31:0] value;
      value = '0;
      value[0] = entry.enable;
      value[2:1] = entry.kind;
      value[6:4] = entry.index;
      value[9:8] = entry.window;
      value[12] = entry.window_timer;
      value[17:16] = entry.action;
      value[22:20] = entry.target;
      return value;
    endfunction

    function void put_tree(ref bit [31:0] target[int unsigned]);
      bit [31:0] value;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          target[int'(cmp_addr(s, c, CmpCtrl))] = cmp_ctrl_value(cmp[s][c]);
          target[int'(cmp_addr(s, c, CmpA))] = cmp[s][c].a;
          target[int'(cmp_addr(s, c, CmpB))] = cmp[s][c].b;
        end
      end
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        value = '0;
        value[0] = cond[k].enable;
        value[1] = cond[k].top_and;
        value[7:4] = cond[k].slot_mask;
        value[9:8] = cond[k].qual_mask;
        target[int'(cond_addr(k, CondCtrl))] = value;
        value = '0;
        for (int unsigned s = 0; s < build.num_slots; s++) begin
          value[8*s+:4] = cond[k].cmp_mask[s];
          value[8*s+4]  = cond[k].slot_and[s];
        end
        target[int'(cond_addr(k, CondSlots))] = value;
      end
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          target[int'(branch_addr(st, b))] = branch_value(branch[st][b]);
        end
      end
      target[int'(AddrHoldoffCtrl)] = '0;
      target[int'(AddrHoldoffLenLo)] = holdoff_length_lo;
      target[int'(AddrHoldoffLenHi)] = holdoff_length_hi;
      target[int'(AddrMode)] = {31'b0, single_shot};
      if (seq_extras) put_sequence(target);
    endfunction

    function void put_sequence(ref bit [31:0] target[int unsigned]);
      bit [31:0] value;
      for (int unsigned k = 0; k < build.num_counters; k++) begin
        value = '0;
        value[2:0] = 3'(counter_state[k]);
        value[6:4] = 3'(counter_cond[k]);
        target[int'(counter_addr(k, CounterCtrl))] = value;
        target[int'(counter_addr(k, CounterLimit))] = counter_limit[k];
      end
      for (int unsigned k = 0; k < build.num_timers; k++) begin
        target[int'(timer_addr(k, TimerState))] = timer_state[k];
        target[int'(timer_addr(k, TimerLenLo))] = timer_length[k][31:0];
        target[int'(timer_addr(k, TimerLenHi))] = {24'b0, timer_length[k][39:32]};
      end
      value = '0;
      value[0] = holdoff_by_events;
      value[6:4] = 3'(holdoff_cond);
      target[int'(AddrHoldoffCtrl)] = value;
      target[int'(AddrHoldoffEvents)] = holdoff_events;
    endfunction

    function void put_qualifiers(ref bit [31:0] target[int unsigned]);
      bit [31:0] value;
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        value = '0;
        value[1:0] = qual[q].kind;
        value[7:4] = qual[q].clock_channel;
        value[8] = qual[q].clock_falling;
        value[15:12] = qual[q].pulse_channel;
        value[16] = qual[q].pulse_low;
        value[21:20] = qual[q].pulse_mode;
        target[int'(qual_addr(q, QualCtrl))] = value;
        target[int'(qual_addr(q, QualMask))] = {16'b0, qual[q].data_mask};
        target[int'(qual_addr(q, QualMargin))] = {16'b0, qual[q].hold, qual[q].setup};
        target[int'(qual_addr(q, QualMin))] = qual[q].pulse_min;
        target[int'(qual_addr(q, QualMax))] = qual[q].pulse_max;
      end
    endfunction

    function void put_all(ref bit [31:0] target[int unsigned]);
      bit [31:0] value;
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        target[int'(glitch_addr(ch))] = {27'b0, glitch[ch]};
      end
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        target[int'(slot_addr(s, SlotProto))] = {29'b0, slots[s].proto};
        target[int'(slot_addr(s, SlotLines))] = lines_value(s);
        target[int'(slot_addr(s, SlotPeriod))] = slots[s].period_int;
        target[int'(slot_addr(s, SlotSample))] = slots[s].sample_int;
        target[int'(slot_addr(s, SlotFrac))] = {16'b0, 8'(slots[s].sample_frac),
                                                8'(slots[s].period_frac)};
        target[int'(slot_addr(s, SlotSjw))] = slots[s].sjw;
        value = '0;
        value[3:0] = 4'(slots[s].data_bits);
        value[6:4] = 3'(slots[s].parity);
        value[8] = slots[s].stop2;
        target[int'(slot_addr(s, SlotUart))] = value;
        value = '0;
        value[5:0] = 6'(slots[s].word_bits);
        value[8] = slots[s].msb_first;
        value[9] = slots[s].cpol;
        value[10] = slots[s].cpha;
        value[11] = slots[s].cs_high;
        target[int'(slot_addr(s, SlotSpi))] = value;
        target[int'(slot_addr(s, SlotExt))] = {31'b0, slots[s].lin_enhanced};
      end
      if (seq_extras) put_qualifiers(target);
      put_tree(target);
    endfunction
  endclass

  // STIMULUS: PER-CHANNEL LEVEL CHANGES AT SAMPLE RESOLUTION
  class lvt_stimulus;
    int unsigned spc;
    int unsigned num_channels;
    longint unsigned now;  // first sample of the next word
    bit level[WordChannels];
    bit [WordSamples-1:0] fill;  // samples present in a word of this build
    longint unsigned change_time[WordChannels][$];
    bit change_level[WordChannels][$];

    function new(lvt_build_t build);
      spc = build.spc;
      num_channels = build.num_channels;
      fill = WordSamples'((32'h1 << spc) - 1);
      now = 0;
      for (int ch = 0; ch < WordChannels; ch++) begin
        level[ch] = 1'b0;
      end
    endfunction

    function bit last_level(int unsigned ch);
      if (change_level[ch].size() > 0) return change_level[ch][$];
      return level[ch];
    endfunction

    function longint unsigned last_time(int unsigned ch);
      if (change_time[ch].size() > 0) return change_time[ch][$];
      return now;
    endfunction

    function bit put(int unsigned ch, longint unsigned at_sample, bit value);
      if (value == last_level(ch)) return 1;
      if (at_sample < now || (change_time[ch].size() > 0 && at_sample <= change_time[ch][$]))
        return 0;
      change_time[ch].push_back(at_sample);
      change_level[ch].push_back(value);
      return 1;
    endfunction

    function bit busy();
      for (int unsigned ch = 0; ch < num_channels; ch++) begin
        if (change_time[ch].size() > 0) return 1;
      end
      return 0;
    endfunction

    function longint unsigned settled();
      longint unsigned latest;
      latest = now;
      for (int unsigned ch = 0; ch < num_channels; ch++) begin
        if (last_time(ch) > latest) latest = last_time(ch);
      end
      return latest;
    endfunction

    function sample_word_t next_word();
      sample_word_t word;
      longint unsigned word_end;
      word = '0;
      word_end = now + spc;
      for (int unsigned ch = 0; ch < num_channels; ch++) begin
        if (change_time[ch].size() == 0 || change_time[ch][0] >= word_end) begin
          word[ch] = level[ch] ? fill : '0;
          continue;
        end
        for (int unsigned k = 0; k < spc; k++) begin
          while (change_time[ch].size() > 0 && change_time[ch][0] <= now + k) begin
            void'(change_time[ch].pop_front());
            level[ch] = change_level[ch].pop_front();
          end
          word[ch][k] = level[ch];
        end
      end
      now = word_end;
      return word;
    endfunction
  endclass

  // BUS GENERATORS
  class lvt_bus_gen;
    lvt_stimulus stim;
    lvt_slot_setup setup;
    int unsigned glitch_n[NumLines];
    longint unsigned horizon;  // next frame may start here
    longint unsigned deadline;  // no frame starts at or after this sample, 0 for none
    int unsigned frames_left;
    int unsigned frames_sent;
    int unsigned errors_sent;
    int unsigned glitches_sent;
    int unsigned frames_min_gap;
    int unsigned put_failures;
    static longint unsigned frames_by_proto[int];  // every frame since the start of the run

    // Per-line changes of the frame being built, in logical levels
    longint unsigned line_time[NumLines][$];
    bit line_level[NumLines][$];

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      this.stim = stim;
      this.setup = setup;
      this.glitch_n = glitch_n;
      horizon = stim.now;
      for (int l = 0; l < NumLines; l++) begin
        if (stim.last_time(setup.channel[l]) >= horizon)
          horizon = stim.last_time(setup.channel[l]) + 1;
      end
    endfunction

    function bit invert(int unsigned line);
      case (line)
        LineClock: return setup.clock_invert;
        LineData:  return setup.data_invert;
        default:   return setup.select_invert;
      endcase
    endfunction

    function void line_put(int unsigned line, longint unsigned at_sample, bit value);
      line_time[line].push_back(at_sample);
      line_level[line].push_back(value);
    endfunction

    // A glitch sits at least N samples clear of both edges of its stretch,
    // so the filter removes it without moving either edge.
    function void flush_line(int unsigned line, longint unsigned stretch_end);
      int unsigned n;
      longint unsigned start;
      longint unsigned stop;
      longint unsigned at;
      int unsigned length;
      int unsigned ch;
      bit value;
      n  = glitch_n[line];
      ch = setup.channel[line];
      for (int i = 0; i < line_time[line].size(); i++) begin
        start = line_time[line][i];
        value = line_level[line][i];
        stop  = (i + 1 < line_time[line].size()) ? line_time[line][i+1] : stretch_end;
        if (!stim.put(ch, start, value ^ invert(line))) put_failures++;
        if (n < 2 || stop <= start || !chance(setup.glitch_percent)) continue;
        length = pick(1, n - 1);
        if (stop - start < longint'(2 * n + length + 2)) continue;
        at = start + n + longint'(pick(0, int'(stop - start) - 2 * n - length - 1));
        if (!stim.put(ch, at, !value ^ invert(line))) put_failures++;
        if (!stim.put(ch, at + length, value ^ invert(line))) put_failures++;
        glitches_sent++;
      end
      line_time[line].delete();
      line_level[line].delete();
    endfunction

    virtual function bit idle_level(int unsigned line);
      return 1'b1;
    endfunction

    function void set_idle(longint unsigned at_sample);
      for (int l = 0; l < NumLines; l++) begin
        void'(stim.put(setup.channel[l], at_sample, idle_level(l) ^ invert(l)));
      end
    endfunction

    virtual function void emit_frame();
    endfunction

    // Idle time before the first frame after a commit
    virtual function longint unsigned idle_lead();
      return 0;
    endfunction

    function void note_frame(proto_e proto);
      if (frames_by_proto.exists(int'(proto))) frames_by_proto[int'(proto)]++;
      else frames_by_proto[int'(proto)] = 1;
    endfunction
  endclass

  // UART FRAME
  // Kinds: 0 clean, 1 parity error, 2 stop bit low, 3 break
  class lvt_uart_frame;
    lvt_slot_setup setup;

    rand bit [31:0] value;
    rand bit [6:0] hot_roll;
    rand bit [6:0] error_roll;
    rand bit [1:0] kind_pick;
    rand bit [1:0] extra_bits;
    rand bit [6:0] gap_roll;
    rand bit [8:0] gap_share;
    rand bit [4:0] gap_bits;

    bit [31:0] data;
    int unsigned kind;
    bit bits[$];

    function void post_randomize();
      bit parity_bit;
      data = ((hot_roll % 100 < 40) ? setup.hot_value : value) & setup.width_mask();
      kind = (error_roll % 100 < setup.error_percent) ? 1 + kind_pick % 3 : 0;
      if (kind == 3) data = 0;

      case (setup.parity)
        PARITY_EVEN: parity_bit = ^data;
        PARITY_ODD: parity_bit = ~^data;
        PARITY_MARK: parity_bit = 1'b1;
        default: parity_bit = 1'b0;
      endcase
      if (kind == 1) parity_bit = !parity_bit;
      if (kind == 3) parity_bit = 1'b0;

      bits.delete();
      bits.push_back(1'b0);
      for (int unsigned i = 0; i < setup.data_bits; i++) begin
        bits.push_back(data[i]);
      end
      if (setup.parity != PARITY_NONE) bits.push_back(parity_bit);
      bits.push_back(kind < 2);
      if (setup.stop2) bits.push_back(kind != 3);
      if (kind == 3) begin
        for (int unsigned i = 0; i < extra_bits; i++) bits.push_back(1'b0);
      end
    endfunction

    // Idle time after the frame, in samples
    function longint unsigned gap(real period, output bit minimum);
      minimum = gap_roll % 100 < setup.min_gap_percent;
      if (minimum) return 0;
      if (gap_share % 10 != 0) return longint'($floor(period * real'(gap_share % 301) / 100.0));
      return longint'($floor(period * real'(3 + gap_bits % 18)));
    endfunction
  endclass

  class lvt_uart_gen extends lvt_bus_gen;
    lvt_uart_frame frame;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      frame = new();
      frame.srandom($urandom);
      frame.setup = setup;
      horizon = horizon + idle_lead();
    endfunction

    // A slot restarted by a commit waits for ceil(F x T) idle samples before
    // its first frame. The lead also covers the words between the commit and
    // the first word of the new epoch.
    virtual function longint unsigned idle_lead();
      int unsigned frame_bits;
      frame_bits = 2 + setup.data_bits + (setup.parity != 0) + setup.stop2;
      return longint'($ceil(real'(frame_bits) * setup.period_real())) + 64;
    endfunction

    virtual function bit idle_level(int unsigned line);
      if (line == LineData) return 1'b1;
      return stim.last_level(setup.channel[line]) ^ invert(line);
    endfunction

    virtual function void emit_frame();
      bit bits[$];
      real period;
      longint unsigned start;
      longint unsigned edge_at;
      longint unsigned frame_end;
      longint unsigned idle;
      bit minimum;
      int jitter;

      if (frame.randomize() == 0) $fatal(1, "UART frame draw failed");
      bits   = frame.bits;

      period = setup.bus_period();
      start  = horizon;
      line_put(LineData, start, 1'b0);
      for (int i = 1; i < bits.size(); i++) begin
        jitter  = (setup.jitter > 0) ? int'(pick(0, 2 * setup.jitter)) - int'(setup.jitter) : 0;
        edge_at = start + longint'($floor(real'(i) * period + real'(jitter)));
        if (bits[i] != bits[i-1]) line_put(LineData, edge_at, bits[i]);
      end
      frame_end = start + longint'($floor(real'(bits.size()) * period));

      // A frame that ends low needs one high sample before the next start bit
      horizon   = frame_end;
      if (!bits[$]) begin
        line_put(LineData, frame_end, 1'b1);
        horizon = frame_end + 1;
      end
      idle = frame.gap(period, minimum);
      if (minimum) frames_min_gap++;
      horizon = horizon + idle;
      flush_line(LineData, horizon);
      if (frame.kind != 0) errors_sent++;
      frames_sent++;
      note_frame(PROTO_UART);
    endfunction
  endclass

  // SPI FRAME
  class lvt_spi_frame;
    lvt_slot_setup setup;

    rand bit [6:0] fast_roll;
    rand bit fast_pick;
    rand bit [5:0] half_roll;
    rand bit [1:0] words_pick;
    rand bit [6:0] drop_roll;
    rand bit [4:0] cut_roll;
    rand bit [5:0] lead_roll;
    rand bit [5:0] release_roll;
    rand bit [2:0] trailing_roll;
    rand bit [6:0] gap_roll;
    rand bit [9:0] gap_share;
    rand bit [31:0] fill_seed;

    bit fast;
    bit drop;
    int unsigned half;
    int unsigned words;
    int unsigned bits;
    int unsigned trailing;
    bit [31:0] values[];

    function void post_randomize();
      int unsigned fill;
      fast = fast_roll % 100 < setup.error_percent / 4;
      half  = fast ? 2 + fast_pick : setup.half_min + half_roll % (setup.half_max - setup.half_min + 1);
      words = 1 + words_pick;
      bits = words * setup.word_bits;
      drop = drop_roll % 100 < setup.drop_percent;
      if (drop) bits = bits - (1 + cut_roll % (setup.word_bits - 1));
      trailing = (drop && trailing_roll[0]) ? 1 + trailing_roll[2:1] % 3 : 0;
      values = new[words];
      fill = fill_seed;
      foreach (values[i]) begin
        fill = fill * 1103515245 + 12345;
        values[i] = (fill[30:24] % 100 < 40) ? setup.hot_value : {fill[15:0], fill_seed[31:16] ^ 16'(i)};
        if (i < 2 && fill[13:7] % 100 < setup.pattern_percent) values[i] = 32'(setup.pattern[i]);
        values[i] = values[i] & setup.width_mask();
      end
    endfunction
  endclass

  class lvt_spi_gen extends lvt_bus_gen;
    lvt_spi_frame frame;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      frame = new();
      frame.srandom($urandom);
      frame.setup = setup;
    endfunction

    virtual function bit idle_level(int unsigned line);
      case (line)
        LineClock: return setup.cpol;
        LineSelect: return !setup.cs_high;
        default: return stim.last_level(setup.channel[line]) ^ invert(line);
      endcase
    endfunction

    virtual function void emit_frame();
      int unsigned half;
      int unsigned bits;
      int unsigned trailing;
      bit [31:0] value;
      bit bit_value;
      longint unsigned assert_time;
      longint unsigned slot_start;
      longint unsigned bits_end;
      longint unsigned release_time;
      int unsigned weight;

      if (frame.randomize() == 0) $fatal(1, "SPI frame draw failed");
      half = frame.half;
      bits = frame.bits;

      assert_time = horizon;
      line_put(LineSelect, assert_time, setup.cs_high);
      line_put(LineClock, assert_time, setup.cpol);
      slot_start = assert_time + half + frame.lead_roll % (half + 1);
      value = 0;
      for (int unsigned i = 0; i < bits; i++) begin
        if (i % setup.word_bits == 0) value = frame.values[i/setup.word_bits];
        weight = setup.msb_first ? setup.word_bits - 1 - (i % setup.word_bits) : i % setup.word_bits;
        bit_value = value[weight];
        if (i == 0) line_put(LineData, assert_time, bit_value);
        else line_put(LineData, slot_start, bit_value);
        if (setup.cpha) begin
          line_put(LineClock, slot_start, !setup.cpol);
          line_put(LineClock, slot_start + half, setup.cpol);
        end else begin
          line_put(LineClock, slot_start + half, !setup.cpol);
          line_put(LineClock, slot_start + 2 * half, setup.cpol);
        end
        slot_start += 2 * half;
      end
      bits_end = slot_start;
      release_time = bits_end + 1 + frame.release_roll % half;
      line_put(LineSelect, release_time, !setup.cs_high);

      // Clocking on after CS release must give no decision
      trailing   = frame.trailing;
      slot_start = release_time + half;
      for (int unsigned i = 0; i < trailing; i++) begin
        line_put(LineClock, slot_start, !setup.cpol);
        line_put(LineClock, slot_start + half, setup.cpol);
        slot_start += 2 * half;
      end

      if (frame.gap_roll % 100 < setup.min_gap_percent) begin
        horizon = slot_start + 1 + ((glitch_n[LineSelect] > 1) ? glitch_n[LineSelect] : 1);
      end else begin
        horizon = slot_start + 1 + half + frame.gap_share % (11 * half + 1);
      end
      flush_line(LineSelect, horizon);
      flush_line(LineClock, horizon);
      flush_line(LineData, horizon);
      if (frame.drop || frame.fast) errors_sent++;
      frames_sent++;
      note_frame(PROTO_SPI);
    endfunction
  endclass

  // Toggles on channels that no slot uses
  class lvt_noise_gen extends lvt_bus_gen;
    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      int unsigned ch;
      ch = setup.channel[LineData];
      void'(stim.put(ch, horizon, !stim.last_level(ch)));
      horizon = horizon + pick(1, 300);
    endfunction
  endclass

  // Clock and data pair for a setup/hold qualifier, or pulses for a pulse
  // width qualifier, on channels that no slot uses
  class lvt_qual_gen extends lvt_bus_gen;
    bit setup_hold;
    bit dense;  // short pulses and gaps, for the highest event rate
    int unsigned reach;  // data changes fall this close to a clock edge
    int unsigned pulse_min;
    int unsigned pulse_max;
    int unsigned longest = 1 << 16;  // pulse width cap

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    function void toggle(int unsigned ch, longint unsigned at_sample);
      if (!stim.put(ch, at_sample, !stim.last_level(ch))) put_failures++;
    endfunction

    function int unsigned near(int unsigned value);
      int signed offset;
      offset = int'(pick(0, 4)) - 2;
      if (int'(value) + offset < 1) return 1;
      return int'(value) + offset;
    endfunction

    virtual function void emit_frame();
      int unsigned half;
      int unsigned spread;
      int unsigned width;
      longint unsigned edge_at;
      if (setup_hold) begin
        half = pick(4, 40);
        spread = (half - 1 < reach + 3) ? half - 1 : reach + 3;
        edge_at = horizon + half;
        toggle(setup.channel[LineClock], edge_at);
        if (chance(70)) begin
          toggle(setup.channel[LineData], edge_at - spread + pick(0, 2 * spread));
        end
        horizon = edge_at + spread + 1;
      end else if (dense) begin
        width = pick(1, 4);
        toggle(setup.channel[LineData], horizon + 1);
        toggle(setup.channel[LineData], horizon + 1 + width);
        horizon = horizon + 1 + width + pick(1, 4);
      end else begin
        case (pick(
            0, 3
        ))
          0: width = pick(1, 6);
          1: width = near(pulse_min);
          2: width = near(pulse_max);
          default: width = pick(1, 120);
        endcase

        // Limits reach 2^32 - 1 samples, and the drain before the next
        // commit waits for the trailing edge, so long pulses are cut.
        if (width > longest) width = longest;
        toggle(setup.channel[LineData], horizon + 1);
        toggle(setup.channel[LineData], horizon + 1 + width);
        horizon = horizon + 1 + width + pick(0, 60);
      end
      frames_sent++;
    endfunction
  endclass

  // UART frames that start a fixed pace apart, give or take one sample
  class lvt_paced_uart_gen extends lvt_uart_gen;
    int unsigned pace;
    int unsigned jiggle;  // largest offset from the pace, in samples
    longint unsigned starts[$];

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
    endfunction

    virtual function void emit_frame();
      longint unsigned start;
      start = horizon;
      super.emit_frame();
      starts.push_back(start);
      horizon = start + pace + pick(0, 2 * jiggle) - jiggle;
    endfunction
  endclass

  `include "lvt_tb_can.svh"
  `include "lvt_tb_lin.svh"
  `include "lvt_tb_i2c.svh"

  function automatic lvt_bus_gen new_bus_gen(lvt_stimulus stim, lvt_slot_setup setup,
                                             int unsigned glitch_n[NumLines]);
    case (setup.proto)
      PROTO_SPI: begin
        lvt_spi_gen spi;
        spi = new(stim, setup, glitch_n);
        return spi;
      end
      PROTO_CAN: begin
        lvt_can_gen can;
        can = new(stim, setup, glitch_n);
        return can;
      end
      PROTO_LIN: begin
        lvt_lin_gen lin;
        lin = new(stim, setup, glitch_n);
        return lin;
      end
      PROTO_I2C: begin
        lvt_i2c_gen i2c;
        i2c = new(stim, setup, glitch_n);
        return i2c;
      end
      default: begin
        lvt_uart_gen uart;
        uart = new(stim, setup, glitch_n);
        return uart;
      end
    endcase
  endfunction

  // SAMPLE DRIVER
  class lvt_sample_driver;
    virtual lvt_tb_if vif;
    int unsigned spc;
    int unsigned num_channels;
    int unsigned bubble_percent;
    int unsigned bubble_burst;
    bit late_edge_bubbles;
    int unsigned bubbles_pending;
    bit holding;
    sample_word_t word;
    longint unsigned bubbles;
    longint unsigned late_bubbles;

    function new(virtual lvt_tb_if vif, lvt_build_t build);
      this.vif = vif;
      spc = build.spc;
      num_channels = build.num_channels;
      bubble_burst = 1;
    endfunction

    function bit needs_word();
      if (holding) return 0;
      if (bubbles_pending > 0) return 0;
      if (chance(bubble_percent)) begin
        bubbles_pending = pick(1, bubble_burst);
        return 0;
      end
      return 1;
    endfunction

    function void load(sample_word_t word);
      this.word = word;
      holding   = 1;
    endfunction

    function void drive();
      if (holding) begin
        vif.sample = word;
        vif.sample_valid = 1'b1;
        return;
      end
      for (int unsigned ch = 0; ch < WordChannels; ch++) begin
        vif.sample[ch] = 16'($urandom);
      end
      vif.sample_valid = 1'b0;
      if (bubbles_pending > 0) begin
        bubbles_pending--;
        bubbles++;
      end
    endfunction

    function bit late_edge(sample_word_t word);
      for (int unsigned ch = 0; ch < num_channels; ch++) begin
        for (int unsigned k = spc - 4; k < spc; k++) begin
          if (word[ch][k] != word[ch][k-1]) return 1;
        end
      end
      return 0;
    endfunction

    // Call after the clock edge was sampled
    function bit accepted();
      if (!(holding && vif.sample_ready)) return 0;
      holding = 0;
      if (late_edge_bubbles && late_edge(word)) begin
        bubbles_pending = pick(1, 3);
        late_bubbles++;
      end
      return 1;
    endfunction
  endclass

  // APB AGENT
  class lvt_apb_req;
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit done;
    bit [31:0] rdata;
    bit slverr;
    longint unsigned clock;
  endclass

  class lvt_apb_agent;
    virtual lvt_tb_if vif;
    lvt_apb_req queue[$];
    lvt_apb_req current;
    int unsigned phase;  // 0 idle, 1 setup, 2 access
    int unsigned idle_percent;

    function new(virtual lvt_tb_if vif);
      this.vif = vif;
      phase = 0;
    endfunction

    function bit idle();
      return phase == 0 && queue.size() == 0;
    endfunction

    function void abort();
      queue.delete();
      current = null;
      phase   = 0;
    endfunction

    function void drive();
      case (phase)
        0: begin
          if (queue.size() > 0 && !chance(idle_percent)) begin
            current = queue.pop_front();
            vif.psel = 1'b1;
            vif.penable = 1'b0;
            vif.pwrite = current.write;
            vif.paddr = current.addr;
            vif.pwdata = current.write ? current.data : $urandom;
            vif.pstrb = current.write ? current.strb : 4'b0000;
            vif.pprot = 3'($urandom);
            phase = 1;
          end else begin
            vif.psel = 1'b0;
            vif.penable = 1'b0;
            vif.pwrite = 1'($urandom);
            vif.paddr = 12'($urandom);
            vif.pwdata = $urandom;
            vif.pstrb = 4'($urandom);
          end
        end
        1: begin
          vif.penable = 1'b1;
          phase = 2;
        end
        default: ;
      endcase
    endfunction

    function lvt_apb_req sample (longint unsigned clock);
      lvt_apb_req finished;
      if (phase != 2 || !vif.pready) return null;
      current.rdata = vif.prdata;
      current.slverr = vif.pslverr;
      current.clock = clock;
      current.done = 1;
      finished = current;
      current = null;
      phase = 0;
      return finished;
    endfunction
  endclass

  // ACQUISITION MEMORY
  typedef struct {
    longint unsigned clock;
    record_t record;
  } acq_entry_t;

  class lvt_acq_memory;
    acq_entry_t entries[$];
    longint unsigned captured;
    longint unsigned since_reset;
    int unsigned depth = 4096;

    function void capture(longint unsigned clock, record_t record);
      acq_entry_t entry;
      entry.clock  = clock;
      entry.record = record;
      entries.push_back(entry);
      if (entries.size() > depth) void'(entries.pop_front());
      captured++;
      since_reset++;
    endfunction
  endclass

  // SCOREBOARD
  typedef struct {
    longint unsigned due;
    longint unsigned decide_clock;
    lvt_exp_record_t record;
    bit plain;  // no bubble after the deciding word
    string rate_class;
    bit after_rearm;  // first record after a re-arm
    longint unsigned rearm_word;
  } pending_t;

  typedef struct {
    longint unsigned from;  // first clock in which a read returns it
    bit [1:0] arm;
    bit [2:0] state;
  } status_entry_t;

  typedef struct {
    longint unsigned due;  // first clock in which the live words show it
    longint unsigned flush_clock;  // clock of the write that dropped it
    bit [TsW-1:0] ts;
  } rearm_entry_t;

  class lvt_scoreboard;
    lvt_build_t build;
    lvt_model model;
    longint unsigned words;
    longint unsigned accept_clock[AcceptRing];
    pending_t pending[$];
    bit flushed;
    longint unsigned flush_clock;
    longint unsigned flush_words;

    int unsigned errors;
    longint unsigned matched;
    longint unsigned dropped;
    longint unsigned dropped_reset;
    longint unsigned predicted;
    int latency_min;
    int latency_max;
    longint unsigned latency_count[int];
    longint signed ts_error_max;

    // Latency with no bubble after the deciding word, per protocol and rate class
    string slot_class[MaxSlots];
    int plain_min;
    int plain_max;
    longint unsigned plain_records;
    int class_min[string];
    int class_max[string];
    longint unsigned class_records[string];

    // Re-arm
    longint unsigned rearms_seen;
    bit rearm_open;
    longint unsigned rearm_word;
    longint unsigned rearm_position[int];
    longint unsigned rearms_measured;
    longint unsigned rearms_exact;
    longint unsigned rearms_missed;
    int rearm_max;
    bit rearm_lost;
    longint unsigned rearm_lost_word;

    // REARM_TS as software reads it
    rearm_entry_t rearm_queue[$];  // re-arms not yet in the live words
    rearm_entry_t rearm_last;  // last re-arm in the live words
    bit rearm_valid;
    rearm_entry_t rearm_flushed;  // last re-arm dropped by a flush
    bit rearm_dropped;
    longint unsigned rearms_flushed;

    // STATUS as a read sees it
    status_entry_t status_queue[$];
    status_entry_t status_now;
    longint unsigned idle_words;  // words accepted before the last self-test START
    longint unsigned status_reads;
    longint unsigned status_lagging;  // reads while the output stage trails the model

    function new(lvt_build_t build);
      this.build = build;
      latency_min = 1 << 30;
      latency_max = -1;
      ts_error_max = 0;
      plain_min = 1 << 30;
      plain_max = -1;
      rearm_max = 0;
      foreach (slot_class[s]) slot_class[s] = "slot";
      restart();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MessageLimit) $display("ERROR scoreboard: %s", text);
    endfunction

    function void restart();
      model = new(build);
      words = 0;
      rearms_seen = 0;
      rearm_open = 0;
      rearm_lost = 0;
      dropped_reset += pending.size();
      pending.delete();
      flushed = 0;
      status_queue.delete();
      status_now = '{from : 0, arm: ARM_DISARMED, state: 0};
      idle_words = 0;
      rearm_queue.delete();
      rearm_last = '{default: 0};
      rearm_valid = 0;
      rearm_dropped = 0;
    endfunction

    function string show(lvt_exp_record_t record);
      return $sformatf(
          "word %0d ts %0d state %0d source %0d field %0d",
          record.word_index,
          record.timestamp,
          record.state,
          record.source,
          record.field
      );
    endfunction

    function void collect();
      lvt_exp_record_t record;
      pending_t entry;
      while (model.records.size() > 0) begin
        record = model.records.pop_front();
        predicted++;
        if (record.word_index + 1 >= words || words - record.word_index > AcceptRing / 2) begin
          error($sformatf("model record out of order: %s after %0d words", show(record), words));
          continue;
        end
        entry.record = record;
        entry.decide_clock = accept_clock[record.word_index%AcceptRing];
        entry.due = accept_clock[(record.word_index+1)%AcceptRing] + RecordDelay;
        entry.plain = entry.due == entry.decide_clock + RecordDelay + 1;
        entry.rate_class = class_of(record.source);
        entry.after_rearm = rearm_open && longint'(record.word_index) >= longint'(rearm_word);
        entry.rearm_word = rearm_word;
        if (entry.after_rearm) rearm_open = 0;
        if (flushed && record.word_index < flush_words && entry.due > flush_clock) begin
          dropped++;
          continue;
        end
        pending.push_back(entry);
      end
    endfunction

    function void word_accepted(longint unsigned clock, sample_word_t word);
      accept_clock[words%AcceptRing] = clock;
      words++;
      model.push_word(lvt_word_t'(word));
      note_rearm();
      collect();
      if (words >= 2) status_after(clock + StatusDelay);
    endfunction

    // STATUS
    // Pushing a word lets the model finish the word before it. That word
    // reaches the sequencer output stage StatusDelay clocks after this
    // accept clock, and a STATUS read from then on shows its result.
    function void status_after(longint unsigned from);
      status_entry_t entry;
      entry.from  = from;
      entry.arm   = model.arm_state();
      entry.state = model.seq_state();
      status_queue.push_back(entry);
    endfunction

    // A commit or DISARM in clock w drops the results of older words still
    // in flight and shows its own state from clock w + 1.
    function void status_restart(longint unsigned clock);
      while (status_queue.size() > 0 && status_queue[$].from > clock)
      void'(status_queue.pop_back());
      status_after(clock + 1);
    endfunction

    function bit [31:0] expected_status(longint unsigned clock);
      bit [31:0] value;
      while (status_queue.size() > 0 && status_queue[0].from <= clock) begin
        status_now = status_queue.pop_front();
      end
      value = '0;
      value[1:0] = status_now.arm;
      value[6:4] = status_now.state;
      value[11:8] = run_status(clock);
      return value;
    endfunction

    // The RUN bits belong to the word whose result the sequencer holds, so a
    // commit shows in them only once its RESYNC word has reached that stage.
    // Word W is held from StatusDelay clocks after word W + 1 is accepted.
    // A self-test session leaves every slot IDLE, so no word accepted before
    // its START shows a slot in RUN afterwards.
    function bit [MaxSlots-1:0] run_status(longint unsigned clock);
      for (longint unsigned next = words; next > 1; next--) begin
        if (words - next >= AcceptRing / 2) break;
        if (accept_clock[(next-1)%AcceptRing] + StatusDelay <= clock) begin
          if (next - 2 < idle_words) return '0;
          return model.slot_run_for(next - 2);
        end
      end
      return '0;
    endfunction

    // Accept clocks of the first words after the last flush
    function string epoch_story();
      string text;
      if (!flushed || words <= flush_words || words - flush_words >= AcceptRing) return "";
      text = $sformatf(", words after the write in clock %0d accepted in clocks", flush_clock);
      for (longint unsigned index = flush_words; index < words && index < flush_words + 4; index++)
        text = {text, $sformatf(" %0d", accept_clock[index%AcceptRing])};
      return text;
    endfunction

    function string class_of(bit [2:0] source);
      if (source >= SrcTimer0) return "timer";
      if (source >= SrcQual0) return "qualifier";
      if (source >= build.num_slots) return "slot";
      return slot_class[source];
    endfunction

    // The model holds back one word for the filter look-ahead, so a re-arm
    // is seen one word late. The live words show it from RecordDelay clocks
    // after the next word is accepted, as a record of the same word.
    function void note_rearm();
      longint unsigned ts;
      int position;
      rearm_entry_t entry;
      if (model.rearm_count() == rearms_seen) return;
      rearms_seen = model.rearm_count();
      ts = model.last_rearm_ts();
      rearm_open = 1;
      rearm_word = ts / build.spc;
      entry.ts = TsW'(ts);
      entry.due = accept_clock[(rearm_word+1)%AcceptRing] + RecordDelay;
      entry.flush_clock = 0;
      if (flushed && rearm_word < flush_words && entry.due > flush_clock) begin
        entry.flush_clock = flush_clock;
        drop_rearm(entry);
      end else begin
        rearm_queue.push_back(entry);
      end
      position = int'(ts % build.spc);
      if (rearm_position.exists(position)) rearm_position[position]++;
      else rearm_position[position] = 1;
    endfunction

    function void note_latency(pending_t entry, int latency);
      if (!entry.plain) return;
      plain_records++;
      if (latency < plain_min) plain_min = latency;
      if (latency > plain_max) plain_max = latency;
      if (!class_records.exists(entry.rate_class)) begin
        class_records[entry.rate_class] = 0;
        class_min[entry.rate_class] = latency;
        class_max[entry.rate_class] = latency;
      end
      class_records[entry.rate_class]++;
      if (latency < class_min[entry.rate_class]) class_min[entry.rate_class] = latency;
      if (latency > class_max[entry.rate_class]) class_max[entry.rate_class] = latency;
    endfunction

    // A record that the model places after a re-arm and the design drops
    // is measured against the next record that the design does drive.
    function void note_rearm_result(pending_t entry);
      if (!entry.after_rearm) return;
      rearms_measured++;
      if (entry.record.word_index == entry.rearm_word) rearms_exact++;
    endfunction

    function void note_rearm_late(longint unsigned word_index);
      int late;
      if (!rearm_lost) return;
      rearm_lost = 0;
      if (word_index < rearm_lost_word || words - word_index > AcceptRing / 2) return;
      late = int'(accept_clock[word_index%AcceptRing] - accept_clock[rearm_lost_word%AcceptRing]);
      if (late > rearm_max) rearm_max = late;
    endfunction

    // REARM_TS in clock r: the last re-arm due by then that no flush dropped
    function void rearm_live(longint unsigned clock, output bit valid, output bit [TsW-1:0] ts);
      while (rearm_queue.size() > 0 && rearm_queue[0].due <= clock) begin
        rearm_last  = rearm_queue.pop_front();
        rearm_valid = 1;
      end
      valid = rearm_valid;
      ts = rearm_valid ? rearm_last.ts : '0;
    endfunction

    function string rearm_story();
      string text;
      text = rearm_valid ? $sformatf("re-arm at ts %0d due in clock %0d", rearm_last.ts,
                                     rearm_last.due) : "no re-arm since reset";
      if (rearm_dropped) begin
        text = {
          text,
          $sformatf(
              ", the re-arm at ts %0d due in clock %0d was dropped by the write in clock %0d",
              rearm_flushed.ts,
              rearm_flushed.due,
              rearm_flushed.flush_clock
          )
        };
      end
      return text;
    endfunction

    function void drop_rearm(rearm_entry_t entry);
      rearm_flushed = entry;
      rearm_dropped = 1;
      rearms_flushed++;
    endfunction

    // A commit, DISARM or self-test START in clock w drops every record and
    // re-arm due after w
    function void flush(longint unsigned clock);
      rearm_entry_t entry;
      while (pending.size() > 0 && pending[$].due > clock) begin
        void'(pending.pop_back());
        dropped++;
      end
      while (rearm_queue.size() > 0 && rearm_queue[$].due > clock) begin
        entry = rearm_queue.pop_back();
        entry.flush_clock = clock;
        drop_rearm(entry);
      end
      flushed = 1;
      flush_clock = clock;
      flush_words = words;
      rearm_open = 0;
      rearm_lost = 0;
    endfunction

    function bit commit(longint unsigned clock, lvt_reg_image image, output bit [11:0] err_addr);
      bit accepted;
      accepted = model.commit(image.regs, err_addr);
      if (accepted) begin
        flush(clock);
        status_restart(clock);
      end
      collect();
      return accepted;
    endfunction

    function void disarm(longint unsigned clock);
      model.disarm();
      flush(clock);
      status_restart(clock);
      collect();
    endfunction

    // START in clock w: the session's commit drops every word in flight
    function void self_test_start(longint unsigned clock);
      model.self_test_start();
      flush(clock);
      status_restart(clock);
      idle_words = words;
    endfunction

    function void check_clock(longint unsigned clock, bit trigger, record_t record);
      pending_t entry;
      int latency;
      longint signed ts_error;
      while (pending.size() > 0 && pending[0].due < clock) begin
        entry = pending.pop_front();
        error($sformatf("missing record due in clock %0d: %s", entry.due, show(entry.record)));
        if (entry.after_rearm) begin
          rearms_missed++;
          rearm_lost = 1;
          rearm_lost_word = entry.rearm_word;
        end
      end
      if (!trigger) return;
      if (pending.size() == 0 || pending[0].due != clock) begin
        note_rearm_late(longint'(record.timestamp) / build.spc);
        error($sformatf(
              "unexpected record in clock %0d: ts %0d state %0d source %0d field %0d%s",
              clock,
              record.timestamp,
              record.state,
              record.source,
              record.field,
              (pending.size() > 0) ? $sformatf(
                  ", next due %0d: %s", pending[0].due, show(pending[0].record)
              ) : ""
              ));
        return;
      end
      entry = pending.pop_front();
      latency = int'(clock - entry.decide_clock);
      ts_error = longint'(record.timestamp) - longint'(entry.record.timestamp);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency_count.exists(latency)) latency_count[latency]++;
      else latency_count[latency] = 1;
      note_latency(entry, latency);
      note_rearm_result(entry);
      if ((ts_error < 0 ? -ts_error : ts_error) > (ts_error_max < 0 ? -ts_error_max : ts_error_max)) begin
        ts_error_max = ts_error;
      end
      if (record.timestamp != entry.record.timestamp || record.state != entry.record.state ||
          record.source != entry.record.source || record.field != entry.record.field) begin
        error($sformatf(
              "record in clock %0d: ts %0d state %0d source %0d field %0d, expected %s",
              clock,
              record.timestamp,
              record.state,
              record.source,
              record.field,
              show(
                  entry.record
              )
              ));
        return;
      end
      matched++;
    endfunction

    function void report();
      string text;
      text = "";
      foreach (latency_count[latency]) begin
        text = {text, $sformatf(" %0d:%0d", latency, latency_count[latency])};
      end
      $display(
          "scoreboard: %0d predicted, %0d matched, %0d dropped by flush, %0d by reset, %0d errors",
          predicted, matched, dropped, dropped_reset, errors);
      if (matched > 0) begin
        $display("record latency from the deciding word: min %0d, max %0d clocks (histogram%s)",
                 latency_min, latency_max, text);
        $display("timestamp error: max %0d samples", ts_error_max);
      end
      foreach (class_records[name]) begin
        $display("latency %s: min %0d, max %0d clocks over %0d records without a bubble", name,
                 class_min[name], class_max[name], class_records[name]);
      end
      text = "";
      foreach (rearm_position[position]) begin
        text = {text, $sformatf(" %0d:%0d", position, rearm_position[position])};
      end
      $display(
          "re-arms: %0d measured, %0d with the first record in the re-arm word, %0d missed (positions%s)",
          rearms_measured, rearms_exact, rearms_missed, text);
    endfunction

    function string metric_line(string name);
      return $sformatf(
          "METRIC test=%s latency_min=%0d latency_max=%0d latency_records=%0d ts_error_max=%0d rearm_max=%0d rearms=%0d rearm_exact=%0d rearm_missed=%0d",
          name,
          (plain_records > 0) ? plain_min : 0,
          (plain_records > 0) ? plain_max : 0,
          plain_records,
          ts_error_max,
          rearm_max,
          rearms_measured,
          rearms_exact,
          rearms_missed
      );
    endfunction
  endclass

  // ENVIRONMENT
  `include "lvt_tb_cover.svh"

  class lvt_env;
    virtual lvt_tb_if vif;
    lvt_build_t build;
    lvt_reg_image image;
    lvt_stimulus stim;
    lvt_sample_driver driver;
    lvt_apb_agent apb;
    lvt_scoreboard scoreboard;
    lvt_acq_memory acq;
    lvt_bus_gen gens[$];
    lvt_config configuration;
    lvt_cover cover_points;

    longint unsigned clock;
    longint unsigned max_clocks;
    int unsigned errors;
    bit reset_request;
    int unsigned reset_clocks;
    bit in_reset;
    longint unsigned frames_uart;
    longint unsigned frames_spi;
    longint unsigned frame_errors;
    longint unsigned glitches;
    longint unsigned commits;
    longint unsigned disarms;
    int unsigned longest_periods[$];
    bit verbose;
    bit record_seen;
    record_t held_record;
    bit ready_seen;  // sample_ready_o seen high since the last reset
    longint unsigned ready_clock;
    bit [31:0] rearm_snapshot;  // REARM_TS_HI as the last REARM_TS_LO read left it

    function new(virtual lvt_tb_if vif, lvt_build_t build, longint unsigned max_clocks);
      this.vif = vif;
      this.build = build;
      this.max_clocks = max_clocks;
      image = new(build);
      stim = new(build);
      driver = new(vif, build);
      apb = new(vif);
      scoreboard = new(build);
      acq = new();
      cover_points = lvt_cover::get(build);
      verbose = $test$plusargs("VERBOSE");
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MessageLimit) $display("ERROR clock %0d: %s", clock, text);
    endfunction

    // CLOCK STEP
    // Inputs are driven at the falling edge and outputs are read 1 ns later,
    // so every value belongs to the clock that ends at the next rising edge.
    virtual task tick();
      lvt_apb_req finished;
      @(negedge vif.clk_i);
      clock++;
      if (clock > max_clocks) begin
        $display("ERROR watchdog: no end after %0d clocks", max_clocks);
        errors++;
        finish("watchdog");
      end
      if (driver.needs_word()) begin
        feed();
        driver.load(stim.next_word());
      end
      driver.drive();
      apb.drive();
      #1;
      check_reset_outputs();
      if (!in_reset) begin
        if (vif.sample_ready && !ready_seen) begin
          ready_seen  = 1;
          ready_clock = clock;
        end
        if (vif.sample_valid && driver.accepted()) scoreboard.word_accepted(clock, driver.word);
        finished = apb.sample(clock);
        if (finished != null) complete(finished);
        observe();
        if (vif.trigger) begin
          acq.capture(clock, vif.record);
          held_record = vif.record;
          record_seen = 1;
        end else if (record_seen && vif.record != held_record) begin
          error("record_o changed without trigger_o");
          held_record = vif.record;
        end
        if (verbose && vif.trigger) begin
          $display("clock %0d: record ts %0d state %0d source %0d field %0d", clock,
                   vif.record.timestamp, vif.record.state, vif.record.source, vif.record.field);
        end
        scoreboard.check_clock(clock, vif.trigger, vif.record);
      end
      cover_points.clock(in_reset, scoreboard.words, vif.trigger, vif.record, scoreboard.model);
      if (reset_request) begin
        #2;
        vif.rst_ni = 1'b0;
        reset_request = 0;
        enter_reset();
      end
    endtask

    // Once it has risen after reset, sample_ready_o stays high outside a
    // self-test session
    virtual function void observe();
      if (ready_seen && !vif.sample_ready) error("sample_ready_o low outside a self-test session");
    endfunction

    virtual function void enter_reset();
      in_reset = 1;
      record_seen = 0;
      ready_seen = 0;
      rearm_snapshot = '0;
      apb.abort();
      scoreboard.restart();
      image.reset();
      acq.since_reset = 0;
    endfunction

    function void check_reset_outputs();
      if (in_reset) begin
        if (vif.pready) begin
          if (vif.rst_ni) begin
            in_reset = 0;
          end else begin
            error("pready_o high during reset");
          end
        end
        if (vif.trigger) error("trigger_o high during reset");
        if (vif.irq) error("irq_o high during reset");
        if (vif.sample_ready && !vif.rst_ni) error("sample_ready_o high during reset");
        if (vif.sample_ready && vif.rst_ni && !vif.pready)
          error("sample_ready_o high before pready_o");
      end
      if (!in_reset && !vif.pready) error("pready_o low out of reset");
    endfunction

    // APB COMPLETION
    virtual function void complete(lvt_apb_req req);
      bit expect_error;
      string kind;
      bit [11:0] err_addr;
      bit accepted;
      kind = req.write ? "write" : "read";
      expect_error = !image.mapped(req.addr);
      if (req.slverr != expect_error) begin
        error($sformatf(
              "pslverr_o %0d for %s 0x%03h, expected %0d", req.slverr, kind, req.addr, expect_error
              ));
      end
      if (!req.write && {req.addr[11:2], 2'b00} == AddrStatus) check_status(req);
      if (!req.write && !req.slverr) check_rearm(req);
      if (!req.write) return;
      if (!req.slverr) image.write({req.addr[11:2], 2'b00}, req.data, req.strb);
      if ({req.addr[11:2], 2'b00} != AddrCtrl || !req.strb[0] || req.slverr) return;
      if (verbose) $display("clock %0d: CTRL write 0x%0h", clock, req.data);
      cover_points.ctrl(req.data[1:0], scoreboard.model.arm_state(), image, clock);
      if (req.data[1]) begin
        scoreboard.disarm(clock);
        disarms++;
      end else if (req.data[0]) begin
        accepted = scoreboard.commit(clock, image, err_addr);
        if (accepted) commits++;
        if (!accepted) begin
          error($sformatf("model refused the commit at 0x%03h", err_addr));
        end
      end
    endfunction

    function void check_status(lvt_apb_req req);
      bit [31:0] expected;
      expected = scoreboard.expected_status(req.clock);
      scoreboard.status_reads++;
      if (expected[1:0] != scoreboard.model.arm_state() ||
          expected[6:4] != scoreboard.model.seq_state())
        scoreboard.status_lagging++;
      if (req.rdata != expected) begin
        error($sformatf(
              "STATUS 0x%08h in clock %0d, expected 0x%08h (arm state, state, slots in RUN)%s",
              req.rdata,
              req.clock,
              expected,
              scoreboard.epoch_story()
              ));
      end
    endfunction

    // REARM_TS_LO returns the live low word and takes the snapshot that
    // REARM_TS_HI returns
    function void check_rearm(lvt_apb_req req);
      bit [31:0] expected;
      bit [TsW-1:0] ts;
      bit valid;
      case ({req.addr[11:2], 2'b00})
        AddrRearmTsLo: begin
          scoreboard.rearm_live(req.clock, valid, ts);
          expected = ts[31:0];
          rearm_snapshot = {valid, 15'b0, ts[47:32]};
        end
        AddrRearmTsHi: expected = rearm_snapshot;
        default: return;
      endcase
      if (req.rdata != expected) begin
        error($sformatf("0x%03h reads 0x%08h in clock %0d, expected 0x%08h (%s)", req.addr,
                        req.rdata, req.clock, expected, scoreboard.rearm_story()));
      end
    endfunction

    // STIMULUS FEED
    function void feed();
      foreach (gens[i]) begin
        while (gens[i].frames_left > 0 && gens[i].horizon < stim.now + 2 * build.spc) begin
          if (gens[i].deadline != 0 && gens[i].horizon >= gens[i].deadline) begin
            gens[i].frames_left = 0;
            break;
          end
          gens[i].emit_frame();
          gens[i].frames_left--;
          count_frame(gens[i]);
        end
      end
    endfunction

    function void count_frame(lvt_bus_gen gen);
      if (gen.setup.proto == PROTO_UART) frames_uart++;
      if (gen.setup.proto == PROTO_SPI) frames_spi++;
    endfunction

    // HIGH-LEVEL STEPS
    task run_clocks(int unsigned count);
      repeat (count) tick();
    endtask

    task run_words(int unsigned count);
      longint unsigned target;
      target = scoreboard.words + count;
      while (scoreboard.words < target) tick();
    endtask

    task wait_apb();
      while (!apb.idle()) tick();
    endtask

    function lvt_apb_req post(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      lvt_apb_req req;
      req = new();
      req.write = write;
      req.addr = addr;
      req.data = data;
      req.strb = strb;
      apb.queue.push_back(req);
      return req;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      lvt_apb_req req;
      req = post(1, addr, data, strb);
      while (!req.done) tick();
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      lvt_apb_req req;
      req = post(0, addr, 0, 0);
      while (!req.done) tick();
      data = req.rdata;
    endtask

    task read_check(bit [11:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      read(addr, data);
      if (data != expected)
        error($sformatf("%s: read 0x%08h at 0x%03h, expected 0x%08h", what, data, addr, expected));
    endtask

    // Every ARM write is followed by a checked STATUS read
    task arm();
      bit [31:0] data;
      write(AddrCtrl, CtrlArm);
      read(AddrStatus, data);
    endtask

    task disarm();
      write(AddrCtrl, CtrlDisarm);
    endtask

    // Writes every register that differs from the shadow image, some of them
    // as two writes with split strobes
    task write_map(bit [31:0] target[int unsigned], bit all);
      bit [3:0] strb;
      foreach (target[addr]) begin
        if (!all && image.regs.exists(addr) && image.regs[addr] == target[addr]) continue;
        if (chance(15)) begin
          strb = 4'($urandom);
          void'(post(1, 12'(addr), target[addr], strb));
          void'(post(1, 12'(addr), target[addr], ~strb));
        end else begin
          void'(post(1, 12'(addr), target[addr], 4'hF));
        end
      end
      wait_apb();
    endtask

    task write_config(lvt_config configuration, bit tree_only);
      bit [31:0] target[int unsigned];
      if (verbose) $display("clock %0d: configuration %s", clock, configuration.describe());
      if (tree_only) configuration.put_tree(target);
      else configuration.put_all(target);
      write_map(target, chance(10));
    endtask

    task read_back();
      bit [31:0] data;
      foreach (image.regs[addr]) begin
        read(12'(addr), data);
        if (data != image.regs[addr]) begin
          error($sformatf(
                "shadow read 0x%08h at 0x%03h, expected 0x%08h", data, addr, image.regs[addr]));
        end
      end
    endtask

    // RESET
    task reset_dut(int unsigned clocks);
      @(negedge vif.clk_i);
      vif.rst_ni = 1'b0;
      enter_reset();
      run_clocks(clocks);
      vif.rst_ni = 1'b1;
      wait_out_of_reset();
      check_sample_ready();
    endtask

    task wait_out_of_reset();
      int unsigned count;
      count = 0;
      while (in_reset) begin
        tick();
        count++;
        if (count > 8) begin
          error("pready_o did not rise within 8 clocks of reset release");
          in_reset = 0;
        end
      end
    endtask

    task check_sample_ready();
      if (!vif.sample_ready) begin
        tick();
        if (!vif.sample_ready) error("sample_ready_o not high in the clock after pready_o rose");
      end
    endtask

    // TRAFFIC
    function void stop_traffic();
      foreach (gens[i]) begin
        gens[i].frames_left = 0;
      end
    endfunction

    task drain();
      stop_traffic();
      while (stim.busy()) tick();
      gens.delete();
      run_words(3);
      run_clocks(RecordDelay + 8);
    endtask

    // Lines settle to the idle levels of the next configuration well before
    // the commit, so no edge or filter look-ahead straddles it.
    task settle(lvt_config configuration);
      longint unsigned at_sample;
      bit level;
      int unsigned glitch_n[NumLines];
      lvt_bus_gen gen;
      drain();
      at_sample = stim.settled() + 1;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (!configuration.slot_active(s)) continue;
        for (int l = 0; l < NumLines; l++) begin
          glitch_n[l] = configuration.glitch[configuration.slots[s].channel[l]];
        end
        gen = new_bus_gen(stim, configuration.slots[s], glitch_n);
        for (int l = 0; l < NumLines; l++) begin
          if (!configuration.line_used[s][l]) continue;
          level = gen.idle_level(l) ^ gen.invert(l);
          void'(stim.put(configuration.slots[s].channel[l], at_sample, level));
        end
      end
      while (stim.busy()) tick();
      run_words(3);
    endtask

    function void start_traffic(lvt_config configuration, int unsigned frames, bit noise);
      int unsigned   glitch_n[NumLines];
      lvt_slot_setup quiet;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (!configuration.slot_active(s) || !configuration.slots[s].traffic()) continue;
        for (int l = 0; l < NumLines; l++) begin
          glitch_n[l] = configuration.glitch[configuration.slots[s].channel[l]];
        end
        gens.push_back(new_bus_gen(stim, configuration.slots[s], glitch_n));
        gens[$].frames_left = frames;
        if (configuration.slots[s].asynchronous()) note_period(configuration.slots[s].period_int);
      end
      if (!noise) return;
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        if (configuration.channel_used[ch] || chance(50)) continue;
        quiet = new();
        quiet.proto = PROTO_OFF;
        quiet.channel[LineData] = ch;
        begin
          lvt_noise_gen toggles;
          toggles = new(stim, quiet, glitch_n);
          toggles.frames_left = 1 << 30;
          gens.push_back(toggles);
        end
      end
    endfunction

    function void start_qualifiers(lvt_config configuration);
      int unsigned   glitch_n[NumLines];
      lvt_slot_setup lines;
      lvt_qual_gen   gen;
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        if (!configuration.qual_driven[q]) continue;
        lines = new();
        lines.proto = PROTO_OFF;
        lines.channel[LineClock] = configuration.qual[q].clock_channel;
        lines.channel[LineData] = configuration.qual_data_channel[q];
        gen = new(stim, lines, glitch_n);
        gen.setup_hold = configuration.qual[q].kind == QUAL_SETUP_HOLD;
        gen.reach = (configuration.qual[q].setup > configuration.qual[q].hold) ?
            configuration.qual[q].setup : configuration.qual[q].hold;
        gen.pulse_min = configuration.qual[q].pulse_min;
        gen.pulse_max = configuration.qual[q].pulse_max;
        gen.frames_left = 1 << 30;
        gens.push_back(gen);
      end
    endfunction

    function bit traffic_done();
      foreach (gens[i]) begin
        if (gens[i].setup.proto != PROTO_OFF && gens[i].frames_left > 0) return 0;
      end
      return 1;
    endfunction

    task run_traffic();
      while (!traffic_done()) tick();
      foreach (gens[i]) begin
        glitches += gens[i].glitches_sent;
        frame_errors += gens[i].errors_sent;
        if (gens[i].put_failures > 0)
          error($sformatf("generator scheduled %0d changes out of order", gens[i].put_failures));
      end
    endtask

    function void note_period(int unsigned period);
      longest_periods.push_back(period);
      longest_periods.rsort();
      while (longest_periods.size() > 4) void'(longest_periods.pop_back());
    endfunction

    function void apply_knobs(lvt_config configuration);
      driver.bubble_percent = configuration.bubble_percent;
      driver.bubble_burst   = configuration.bubble_burst;
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        scoreboard.slot_class[s] = rate_class(configuration.slots[s]);
      end
    endfunction

    function string rate_class(lvt_slot_setup setup);
      if (setup.proto == PROTO_SPI)
        return (setup.half_max <= 10) ? "spi half up to 10" : "spi half up to 60";
      if (setup.period_int <= 16) return "uart 8-16";
      if (setup.period_int <= 100) return "uart 17-100";
      if (setup.period_int <= 1000) return "uart 101-1000";
      return "uart long";
    endfunction

    // One configuration from a quiet bus: settle, write, arm, run, drain
    task run_config(lvt_config configuration, int unsigned frames, bit check_shadows);
      settle(configuration);
      write_config(configuration, 0);
      if (check_shadows) read_back();
      arm();
      run_words(2);
      apply_knobs(configuration);
      start_traffic(configuration, frames, 1);
      run_traffic();
    endtask

    // One sequencer configuration. In single-shot mode the engine is armed
    // again some time after each trigger, so DONE does not end the run. With
    // a budget, no slot starts a frame after that many words of traffic.
    task run_sequence_config(lvt_config configuration, int unsigned frames,
                             longint unsigned budget_words = 0);
      longint unsigned seen;
      settle(configuration);
      write_config(configuration, 0);
      arm();
      run_words(2);
      apply_knobs(configuration);
      start_traffic(configuration, frames, 1);
      if (budget_words != 0) begin
        foreach (gens[i]) gens[i].deadline = stim.now + budget_words * build.spc;
      end
      start_qualifiers(configuration);
      seen = acq.captured;
      while (!traffic_done()) begin
        tick();
        if (configuration.single_shot && acq.captured != seen) begin
          seen = acq.captured;
          run_clocks(pick(0, 300));
          arm();
        end
      end
      run_traffic();
    endtask

    // FINAL CHECKS
    task final_checks();
      bit [31:0] data;
      drain();
      driver.bubble_percent = 0;
      run_clocks(4);
      read(AddrTrigCount, data);
      if (data != 32'(acq.since_reset))
        error($sformatf("TRIG_COUNT %0d, %0d records seen", data, acq.since_reset));
      read(AddrError, data);
      if (data[1] != scoreboard.model.overrun_seen())
        error($sformatf("ERROR.OVERRUN %0d, model %0d", data[1], scoreboard.model.overrun_seen()));
      read(AddrStatus, data);  // compared on completion
    endtask

    function void report();
      string text;
      text = "";
      foreach (longest_periods[i]) begin
        text = {text, $sformatf(" %0d", longest_periods[i])};
      end
      $display(
          "stimulus: %0d UART frames, %0d SPI frames, %0d with errors, %0d glitches, %0d bubbles (%0d after late edges)",
          frames_uart, frames_spi, frame_errors, glitches, driver.bubbles, driver.late_bubbles);
      $display("longest UART periods (samples per bit):%s", text);
      $display(
          "control: %0d commits, %0d disarms, %0d records captured, %0d STATUS reads (%0d behind the model), %0d clocks",
          commits, disarms, acq.captured, scoreboard.status_reads, scoreboard.status_lagging,
          clock);
      scoreboard.report();
    endfunction

    function void finish(string name);
      int unsigned total;
      report();
      $display("%s build=%s", scoreboard.metric_line(name), (build.spc == 16) ? "large" : "small");
      test_ended = 1;
      total = errors + scoreboard.errors;
      if (total == 0) begin
        $display("PASS %s", name);
        $finish;
      end else begin
        $display("FAIL %s (%0d errors)", name, total);
        $fatal(1, "test failed");
      end
    endfunction
  endclass

  `include "lvt_tb_bist.svh"
endpackage
