// Register offsets, strides and field images of the APB register map.
package lvt_regs_pkg;

  import lvt_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned AddrW = 12;
  localparam int unsigned WordAddrW = AddrW - 2;

  // GLOBAL REGISTERS
  localparam logic [AddrW-1:0] AddrId = 12'h000;
  localparam logic [AddrW-1:0] AddrBuild0 = 12'h004;
  localparam logic [AddrW-1:0] AddrBuild1 = 12'h008;
  localparam logic [AddrW-1:0] AddrCtrl = 12'h00C;
  localparam logic [AddrW-1:0] AddrMode = 12'h010;
  localparam logic [AddrW-1:0] AddrStatus = 12'h014;
  localparam logic [AddrW-1:0] AddrError = 12'h018;
  localparam logic [AddrW-1:0] AddrErrorAddr = 12'h01C;
  localparam logic [AddrW-1:0] AddrIrqStatus = 12'h020;
  localparam logic [AddrW-1:0] AddrIrqEnable = 12'h024;
  localparam logic [AddrW-1:0] AddrTrigCount = 12'h028;
  localparam logic [AddrW-1:0] AddrLastTsLo = 12'h030;
  localparam logic [AddrW-1:0] AddrLastTsHi = 12'h034;
  localparam logic [AddrW-1:0] AddrLastInfo = 12'h038;
  localparam logic [AddrW-1:0] AddrRearmTsLo = 12'h040;
  localparam logic [AddrW-1:0] AddrRearmTsHi = 12'h044;

  // SELF-TEST REGISTERS
  localparam logic [AddrW-1:0] AddrBistCtrl = 12'h060;
  localparam logic [AddrW-1:0] AddrBistCfg = 12'h064;
  localparam logic [AddrW-1:0] AddrBistLen = 12'h068;
  localparam logic [AddrW-1:0] AddrBistSeed = 12'h06C;
  localparam logic [AddrW-1:0] AddrBistStatus = 12'h070;
  localparam int unsigned BistSigFeBase = 'h080;
  localparam int unsigned BistSigFeStride = 'h4;
  localparam logic [AddrW-1:0] AddrBistSigRec = 12'h090;

  localparam int unsigned BistLenW = 17;
  localparam logic [BistLenW-1:0] BistLenMax = 17'd65536;
  localparam logic [BistLenW-1:0] BistLenReset = BistLenMax;
  localparam logic [31:0] BistSeedReset = 32'd1;

  localparam logic [31:0] IdValue = 32'h4C56_5401;

  // CONFIGURATION BLOCKS
  localparam int unsigned GlitchBase = 'h100;
  localparam int unsigned GlitchStride = 'h4;

  localparam int unsigned QualBase = 'h180;
  localparam int unsigned QualStride = 'h20;
  localparam int unsigned QualRegs = 5;
  localparam int unsigned QualCtrl = 0;
  localparam int unsigned QualMask = 1;
  localparam int unsigned QualMargin = 2;
  localparam int unsigned QualMin = 3;
  localparam int unsigned QualMax = 4;

  localparam int unsigned SlotBase = 'h200;
  localparam int unsigned SlotStride = 'h40;
  localparam int unsigned SlotRegs = 9;
  localparam int unsigned SlotProto = 0;
  localparam int unsigned SlotLines = 1;
  localparam int unsigned SlotPeriod = 2;
  localparam int unsigned SlotSample = 3;
  localparam int unsigned SlotFrac = 4;
  localparam int unsigned SlotSjw = 5;
  localparam int unsigned SlotUart = 6;
  localparam int unsigned SlotSpi = 7;
  localparam int unsigned SlotExt = 8;

  localparam int unsigned CmpBase = 'h400;
  localparam int unsigned CmpSlotStride = 'h40;
  localparam int unsigned CmpStride = 'h10;
  localparam int unsigned CmpRegs = 3;
  localparam int unsigned CmpCtrl = 0;
  localparam int unsigned CmpA = 1;
  localparam int unsigned CmpB = 2;

  localparam int unsigned CondBase = 'h500;
  localparam int unsigned CondStride = 'h10;
  localparam int unsigned CondRegs = 2;
  localparam int unsigned CondCtrl = 0;
  localparam int unsigned CondSlots = 1;

  localparam int unsigned BranchBase = 'h600;
  localparam int unsigned BranchStateStride = 'h10;
  localparam int unsigned BranchStride = 'h4;

  localparam int unsigned CounterBase = 'h700;
  localparam int unsigned CounterStride = 'h10;
  localparam int unsigned CounterRegs = 2;
  localparam int unsigned CounterCtrl = 0;
  localparam int unsigned CounterLimit = 1;

  localparam int unsigned TimerBase = 'h740;
  localparam int unsigned TimerStride = 'h10;
  localparam int unsigned TimerRegs = 3;
  localparam int unsigned TimerState = 0;
  localparam int unsigned TimerLenLo = 1;
  localparam int unsigned TimerLenHi = 2;

  localparam int unsigned HoldoffBase = 'h780;
  localparam int unsigned HoldoffRegs = 4;
  localparam int unsigned HoldoffCtrl = 0;
  localparam int unsigned HoldoffLenLo = 1;
  localparam int unsigned HoldoffLenHi = 2;
  localparam int unsigned HoldoffEvents = 3;

  // WORD ADDRESS
  function automatic logic [WordAddrW-1:0] word_of(input int unsigned byte_addr);
    return WordAddrW'(byte_addr >> 2);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

  // REGISTER IMAGES
  // Write functions take the whole bus word and drop its reserved bits, and the image of
  // a slot leaves out the CAN bit, which no register holds.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] byte_mask;
    byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~byte_mask) | (data & byte_mask);
  endfunction

  function automatic logic [31:0] qual_image(input qual_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      QualCtrl: begin
        word[1:0]   = cfg.kind;
        word[7:4]   = cfg.clock_channel;
        word[8]     = cfg.clock_falling;
        word[15:12] = cfg.pulse_channel;
        word[16]    = cfg.pulse_low;
        word[21:20] = cfg.pulse_mode;
      end
      QualMask: word[15:0] = cfg.data_mask;
      QualMargin: begin
        word[7:0]  = cfg.setup;
        word[15:8] = cfg.hold;
      end
      QualMin:  word = cfg.pulse_min;
      QualMax:  word = cfg.pulse_max;
      default:  word = '0;
    endcase
    return word;
  endfunction

  function automatic qual_cfg_t qual_write(input qual_cfg_t cfg, input int unsigned r,
                                           input logic [31:0] word,
                                           input logic [MaxChannels-1:0] channel_mask);
    qual_cfg_t next;
    next = cfg;
    case (r)
      QualCtrl: begin
        next.kind          = qual_kind_e'(word[1:0]);
        next.clock_channel = word[7:4];
        next.clock_falling = word[8];
        next.pulse_channel = word[15:12];
        next.pulse_low     = word[16];
        next.pulse_mode    = pulse_mode_e'(word[21:20]);
      end
      QualMask: next.data_mask = word[15:0] & channel_mask;
      QualMargin: begin
        next.setup = word[7:0];
        next.hold  = word[15:8];
      end
      QualMin:  next.pulse_min = word;
      QualMax:  next.pulse_max = word;
      default:  next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] slot_image(input slot_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      SlotProto:  word[2:0] = cfg.proto;
      SlotLines: begin
        word[3:0]   = cfg.line_channel[LineClock];
        word[4]     = cfg.line_invert[LineClock];
        word[11:8]  = cfg.line_channel[LineData];
        word[12]    = cfg.line_invert[LineData];
        word[19:16] = cfg.line_channel[LineSelect];
        word[20]    = cfg.line_invert[LineSelect];
      end
      SlotPeriod: word[PeriodIntW-1:0] = cfg.period[PeriodW-1:FracW];
      SlotSample: word[PeriodIntW-1:0] = cfg.sample_point[PeriodW-1:FracW];
      SlotFrac: begin
        word[7:0]  = cfg.period[FracW-1:0];
        word[15:8] = cfg.sample_point[FracW-1:0];
      end
      SlotSjw:    word[SjwW-1:0] = cfg.sjw;
      SlotUart: begin
        word[3:0] = cfg.uart_data_bits;
        word[6:4] = cfg.uart_parity;
        word[8]   = cfg.uart_stop2;
      end
      SlotSpi: begin
        word[5:0] = cfg.spi_word_bits;
        word[8]   = cfg.spi_msb_first;
        word[9]   = cfg.spi_cpol;
        word[10]  = cfg.spi_cpha;
        word[11]  = cfg.spi_cs_high;
      end
      SlotExt:    word[0] = cfg.lin_enhanced;
      default:    word = '0;
    endcase
    return word;
  endfunction

  function automatic slot_cfg_t slot_write(input slot_cfg_t cfg, input int unsigned r,
                                           input logic [31:0] word);
    slot_cfg_t next;
    next = cfg;
    case (r)
      SlotProto:  next.proto = proto_e'(word[2:0]);
      SlotLines: begin
        next.line_channel[LineClock]  = word[3:0];
        next.line_invert[LineClock]   = word[4];
        next.line_channel[LineData]   = word[11:8];
        next.line_invert[LineData]    = word[12];
        next.line_channel[LineSelect] = word[19:16];
        next.line_invert[LineSelect]  = word[20];
      end
      SlotPeriod: next.period[PeriodW-1:FracW] = word[PeriodIntW-1:0];
      SlotSample: next.sample_point[PeriodW-1:FracW] = word[PeriodIntW-1:0];
      SlotFrac: begin
        next.period[FracW-1:0]       = word[7:0];
        next.sample_point[FracW-1:0] = word[15:8];
      end
      SlotSjw:    next.sjw = word[SjwW-1:0];
      SlotUart: begin
        next.uart_data_bits = word[3:0];
        next.uart_parity    = parity_e'(word[6:4]);
        next.uart_stop2     = word[8];
      end
      SlotSpi: begin
        next.spi_word_bits = word[5:0];
        next.spi_msb_first = word[8];
        next.spi_cpol      = word[9];
        next.spi_cpha      = word[10];
        next.spi_cs_high   = word[11];
      end
      SlotExt:    next.lin_enhanced = word[0];
      default:    next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] cmp_image(input cmp_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      CmpCtrl: begin
        word[0]     = cfg.enable;
        word[2:1]   = cfg.kind;
        word[13:8]  = cfg.field;
        word[16]    = cfg.occ_any;
        word[23:20] = cfg.occurrence;
        word[24]    = cfg.format;
      end
      CmpA: word = cfg.a;
      CmpB: word = cfg.b;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic cmp_cfg_t cmp_write(input cmp_cfg_t cfg, input int unsigned r,
                                         input logic [31:0] word);
    cmp_cfg_t next;
    next = cfg;
    case (r)
      CmpCtrl: begin
        next.enable     = word[0];
        next.kind       = cmp_kind_e'(word[2:1]);
        next.field      = field_id_e'(word[13:8]);
        next.occ_any    = word[16];
        next.occurrence = word[23:20];
        next.format     = word[24];
      end
      CmpA: next.a = word;
      CmpB: next.b = word;
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] cond_image(input cond_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      CondCtrl: begin
        word[0]   = cfg.enable;
        word[1]   = cfg.top_and;
        word[7:4] = cfg.slot_mask;
        word[9:8] = cfg.qual_mask;
      end
      CondSlots: begin
        for (int s = 0; s < MaxSlots; s++) begin
          word[8*s+:NumComparators] = cfg.cmp_mask[s];
          word[8*s+NumComparators]  = cfg.slot_and[s];
        end
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Bits of slots that the build does not have are reserved.
  function automatic cond_cfg_t cond_write(input cond_cfg_t cfg, input int unsigned r,
                                           input logic [31:0] word,
                                           input logic [MaxSlots-1:0] slot_mask);
    cond_cfg_t next;
    next = cfg;
    case (r)
      CondCtrl: begin
        next.enable    = word[0];
        next.top_and   = word[1];
        next.slot_mask = word[7:4] & slot_mask;
        next.qual_mask = word[9:8];
      end
      CondSlots: begin
        for (int s = 0; s < MaxSlots; s++) begin
          if (slot_mask[s]) begin
            next.cmp_mask[s] = word[8*s+:NumComparators];
            next.slot_and[s] = word[8*s+NumComparators];
          end
        end
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] branch_image(input branch_cfg_t cfg);
    logic [31:0] word;
    word        = '0;
    word[0]     = cfg.enable;
    word[2:1]   = cfg.kind;
    word[6:4]   = cfg.index;
    word[9:8]   = cfg.window;
    word[12]    = cfg.window_timer;
    word[17:16] = cfg.action;
    word[22:20] = cfg.target;
    return word;
  endfunction

  function automatic branch_cfg_t branch_write(input logic [31:0] word);
    branch_cfg_t next;
    next.enable       = word[0];
    next.kind         = branch_kind_e'(word[2:1]);
    next.index        = word[6:4];
    next.window       = window_e'(word[9:8]);
    next.window_timer = word[12];
    next.action       = action_e'(word[17:16]);
    next.target       = word[22:20];
    return next;
  endfunction

  function automatic logic [31:0] counter_image(input counter_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      CounterCtrl: begin
        word[2:0] = cfg.state;
        word[6:4] = cfg.cond;
      end
      CounterLimit: word[LimitW-1:0] = cfg.limit;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic counter_cfg_t counter_write(input counter_cfg_t cfg, input int unsigned r,
                                                 input logic [31:0] word);
    counter_cfg_t next;
    next = cfg;
    case (r)
      CounterCtrl: begin
        next.state = word[2:0];
        next.cond  = word[6:4];
      end
      CounterLimit: next.limit = word[LimitW-1:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] timer_image(input timer_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      TimerState: word[2:0] = cfg.state;
      TimerLenLo: word = cfg.length[31:0];
      TimerLenHi: word[TimeW-33:0] = cfg.length[TimeW-1:32];
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic timer_cfg_t timer_write(input timer_cfg_t cfg, input int unsigned r,
                                             input logic [31:0] word);
    timer_cfg_t next;
    next = cfg;
    case (r)
      TimerState: next.state = word[2:0];
      TimerLenLo: next.length[31:0] = word;
      TimerLenHi: next.length[TimeW-1:32] = word[TimeW-33:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] holdoff_image(input holdoff_cfg_t cfg, input int unsigned r);
    logic [31:0] word;
    word = '0;
    case (r)
      HoldoffCtrl: begin
        word[0]   = cfg.by_events;
        word[6:4] = cfg.cond;
      end
      HoldoffLenLo: word = cfg.length[31:0];
      HoldoffLenHi: word[TimeW-33:0] = cfg.length[TimeW-1:32];
      HoldoffEvents: word[LimitW-1:0] = cfg.events;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic holdoff_cfg_t holdoff_write(input holdoff_cfg_t cfg, input int unsigned r,
                                                 input logic [31:0] word);
    holdoff_cfg_t next;
    next = cfg;
    case (r)
      HoldoffCtrl: begin
        next.by_events = word[0];
        next.cond      = word[6:4];
      end
      HoldoffLenLo: next.length[31:0] = word;
      HoldoffLenHi: next.length[TimeW-1:32] = word[TimeW-33:0];
      HoldoffEvents: next.events = word[LimitW-1:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
