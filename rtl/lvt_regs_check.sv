// Registered commit range check over every shadow register.
module lvt_regs_check
  import lvt_pkg::*;
  import lvt_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 16,
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic         [ NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_i,
    input  qual_cfg_t    [NumQualifiers-1:0]                     qual_cfg_i,
    input  slot_cfg_t    [    NUM_SLOTS-1:0]                     slot_cfg_i,
    input  cmp_cfg_t     [    NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_i,
    input  branch_cfg_t  [   NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_i,
    input  counter_cfg_t [ NUM_COUNTERS-1:0]                     counter_cfg_i,
    input  timer_cfg_t   [   NUM_TIMERS-1:0]                     timer_cfg_i,
    input  holdoff_cfg_t                                         holdoff_cfg_i,
    output logic                                                 legal_o,
    output logic         [        AddrW-1:0]                     fail_addr_o
);

  `include "lvt_assert.svh"

  // CHECK LAYOUT
  // Every register that a rule can refuse owns one entry, and entries are in address
  // order, so the lowest failing address is the first failing entry. A rule over several
  // registers is charged to the lowest-addressed register holding one of its fields.
  localparam int unsigned SjwMargin = 5;  // smallest period minus SJW
  localparam int unsigned SlotChecks = 6;
  localparam int unsigned SlotChkProto = 0;
  localparam int unsigned SlotChkLines = 1;
  localparam int unsigned SlotChkPeriod = 2;
  localparam int unsigned SlotChkSample = 3;
  localparam int unsigned SlotChkUart = 4;
  localparam int unsigned SlotChkSpi = 5;

  localparam int unsigned GlitchOffset = 0;
  localparam int unsigned QualOffset = GlitchOffset + NUM_CHANNELS;
  localparam int unsigned SlotOffset = QualOffset + NumQualifiers;
  localparam int unsigned CmpOffset = SlotOffset + SlotChecks * NUM_SLOTS;
  localparam int unsigned BranchOffset = CmpOffset + NumComparators * NUM_SLOTS;
  localparam int unsigned CounterOffset = BranchOffset + NumBranches * NUM_STATES;
  localparam int unsigned TimerOffset = CounterOffset + 2 * NUM_COUNTERS;
  localparam int unsigned HoldoffOffset = TimerOffset + 2 * NUM_TIMERS;
  localparam int unsigned NumChecks = HoldoffOffset + 3;
  localparam int unsigned TreeLevels = $clog2(NumChecks);
  localparam int unsigned TreeLeaves = 1 << TreeLevels;

  // LIMITS
  localparam logic [PeriodW-1:0] PeriodMin = {PeriodIntMin, FracW'(0)};
  localparam logic [PeriodW-1:0] PeriodMax = {PeriodIntMax, FracW'(0)};
  localparam logic [PeriodW-1:0] SampleMin = {PeriodIntW'(1), FracW'(0)};
  localparam logic [TimeW-1:0] LengthMin = TimeW'(SPC);

  function automatic logic channel_bad(input logic [ChanW-1:0] channel);
    return {1'b0, channel} >= (ChanW + 1)'(NUM_CHANNELS);
  endfunction

  function automatic logic index_bad(input logic [2:0] index, input logic [3:0] count);
    return {1'b0, index} >= count;
  endfunction

  function automatic logic limit_bad(input logic [LimitW-1:0] limit);
    return limit == '0 || limit > LimitMax;
  endfunction

  function automatic logic field_defined(input logic [FieldW-1:0] field);
    case (field)
      FIELD_NONE, UART_DATA, UART_PARITY, UART_PARITY_ERR, UART_FRAME_ERR, UART_BREAK,
      SPI_WORD, SPI_CS_ABORT,
      I2C_START, I2C_RESTART, I2C_STOP, I2C_ADDR, I2C_RW, I2C_ACK, I2C_DATA,
      LIN_BREAK, LIN_SYNC, LIN_PID, LIN_DATA, LIN_CHECKSUM, LIN_SYNC_ERR, LIN_PARITY_ERR,
      LIN_CHECKSUM_ERR, LIN_FRAME_ERR,
      CAN_SOF, CAN_ID, CAN_RTR, CAN_IDE, CAN_DLC, CAN_DATA, CAN_CRC, CAN_ACK, CAN_EOF,
      CAN_STUFF_ERR, CAN_CRC_ERR, CAN_FORM_ERR, CAN_ACK_ERR, CAN_SRR,
      BITRATE_ERR, QUAL0, QUAL1, TIMER0, TIMER1:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Disabled branches are checked too, so the enable bit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic branch_bad(input branch_cfg_t branch);
    logic bad;
    bad = branch.kind == 2'd3 || branch.window == 2'd3 || branch.action == 2'd3;
    bad = bad || index_bad(branch.target, 4'(NUM_STATES));
    case (branch.kind)
      BR_COND:    bad = bad || index_bad(branch.index, 4'(NUM_CONDITIONS));
      BR_COUNTER: bad = bad || index_bad(branch.index, 4'(NUM_COUNTERS));
      BR_TIMEOUT: bad = bad || index_bad(branch.index, 4'(NUM_TIMERS));
      default:    bad = 1'b1;
    endcase
    if (branch.window != WIN_NONE) begin
      bad = bad || index_bad({2'b00, branch.window_timer}, 4'(NUM_TIMERS));
    end
    return bad;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RULES
  logic [NumChecks-1:0] fail;
  logic [NumChecks-1:0][AddrW-1:0] address;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      fail[GlitchOffset+ch]    = 32'(glitch_i[ch]) > SPC;
      address[GlitchOffset+ch] = AddrW'(GlitchBase + GlitchStride * ch);
    end

    for (int q = 0; q < NumQualifiers; q++) begin
      fail[QualOffset+q] = qual_cfg_i[q].kind > QUAL_PULSE ||
          channel_bad(qual_cfg_i[q].clock_channel) || channel_bad(qual_cfg_i[q].pulse_channel);
      address[QualOffset+q] = AddrW'(QualBase + QualStride * q + 4 * QualCtrl);
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      fail[SlotOffset+SlotChecks*s+SlotChkProto] = slot_cfg_i[s].proto > PROTO_I2C;
      fail[SlotOffset+SlotChecks*s+SlotChkLines] = channel_bad(slot_cfg_i[s].line_channel[LineClock]
          ) || channel_bad(slot_cfg_i[s].line_channel[LineData]) ||
          channel_bad(slot_cfg_i[s].line_channel[LineSelect]);
      fail[SlotOffset+SlotChecks*s+SlotChkPeriod] =
          slot_cfg_i[s].period < PeriodMin || slot_cfg_i[s].period > PeriodMax ||
          slot_cfg_i[s].sample_point >= slot_cfg_i[s].period ||
          {PeriodIntW'(slot_cfg_i[s].sjw) + PeriodIntW'(SjwMargin), FracW'(0)} >
          slot_cfg_i[s].period;
      fail[SlotOffset+SlotChecks*s+SlotChkSample] = slot_cfg_i[s].sample_point < SampleMin;
      fail[SlotOffset+SlotChecks*s+SlotChkUart] =
          slot_cfg_i[s].uart_data_bits < 4'd5 || slot_cfg_i[s].uart_data_bits > 4'd9 ||
          slot_cfg_i[s].uart_parity > PARITY_SPACE;
      fail[SlotOffset+SlotChecks*s+SlotChkSpi] =
          slot_cfg_i[s].spi_word_bits < 6'd4 || slot_cfg_i[s].spi_word_bits > 6'd32;

      address[SlotOffset+SlotChecks*s+SlotChkProto] =
          AddrW'(SlotBase + SlotStride * s + 4 * SlotProto);
      address[SlotOffset+SlotChecks*s+SlotChkLines] =
          AddrW'(SlotBase + SlotStride * s + 4 * SlotLines);
      address[SlotOffset+SlotChecks*s+SlotChkPeriod] =
          AddrW'(SlotBase + SlotStride * s + 4 * SlotPeriod);
      address[SlotOffset+SlotChecks*s+SlotChkSample] =
          AddrW'(SlotBase + SlotStride * s + 4 * SlotSample);
      address[SlotOffset+SlotChecks*s+SlotChkUart] =
          AddrW'(SlotBase + SlotStride * s + 4 * SlotUart);
      address[SlotOffset+SlotChecks*s+SlotChkSpi] = AddrW'(SlotBase + SlotStride * s + 4 * SlotSpi);

      for (int c = 0; c < NumComparators; c++) begin
        fail[CmpOffset+NumComparators*s+c] = !field_defined(cmp_cfg_i[s][c].field);
        address[CmpOffset+NumComparators*s+c] =
            AddrW'(CmpBase + CmpSlotStride * s + CmpStride * c + 4 * CmpCtrl);
      end
    end

    for (int st = 0; st < NUM_STATES; st++) begin
      for (int b = 0; b < NumBranches; b++) begin
        fail[BranchOffset+NumBranches*st+b] = branch_bad(branch_cfg_i[st][b]);
        address[BranchOffset+NumBranches*st+b] =
            AddrW'(BranchBase + BranchStateStride * st + BranchStride * b);
      end
    end

    for (int k = 0; k < NUM_COUNTERS; k++) begin
      fail[CounterOffset+2*k] = index_bad(counter_cfg_i[k].state, 4'(NUM_STATES)) ||
          index_bad(counter_cfg_i[k].cond, 4'(NUM_CONDITIONS));
      fail[CounterOffset+2*k+1] = limit_bad(counter_cfg_i[k].limit);
      address[CounterOffset+2*k] = AddrW'(CounterBase + CounterStride * k + 4 * CounterCtrl);
      address[CounterOffset+2*k+1] = AddrW'(CounterBase + CounterStride * k + 4 * CounterLimit);
    end

    for (int k = 0; k < NUM_TIMERS; k++) begin
      fail[TimerOffset+2*k]      = index_bad(timer_cfg_i[k].state, 4'(NUM_STATES));
      fail[TimerOffset+2*k+1]    = timer_cfg_i[k].length < LengthMin;
      address[TimerOffset+2*k]   = AddrW'(TimerBase + TimerStride * k + 4 * TimerState);
      address[TimerOffset+2*k+1] = AddrW'(TimerBase + TimerStride * k + 4 * TimerLenLo);
    end

    fail[HoldoffOffset]      = index_bad(holdoff_cfg_i.cond, 4'(NUM_CONDITIONS));
    fail[HoldoffOffset+1]    = holdoff_cfg_i.length < LengthMin;
    fail[HoldoffOffset+2]    = limit_bad(holdoff_cfg_i.events);
    address[HoldoffOffset]   = AddrW'(HoldoffBase + 4 * HoldoffCtrl);
    address[HoldoffOffset+1] = AddrW'(HoldoffBase + 4 * HoldoffLenLo);
    address[HoldoffOffset+2] = AddrW'(HoldoffBase + 4 * HoldoffEvents);
  end

  // Length and event count are both checked whatever the holdoff kind.
  logic unused_kind;
  assign unused_kind = holdoff_cfg_i.by_events;

  // FIRST FAILING ENTRY
  // Pairwise reduction keeps the lower entry when it fails, so depth is log2 of the count.
  logic             any_fail;
  logic [AddrW-1:0] first_addr;

  always_comb begin
    logic [TreeLeaves-1:0] tree_fail;
    logic [TreeLeaves-1:0][AddrW-1:0] tree_addr;

    for (int i = 0; i < TreeLeaves; i++) begin
      tree_fail[i] = (i < NumChecks) ? fail[i] : 1'b0;
      tree_addr[i] = (i < NumChecks) ? address[i] : '0;
    end
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < TreeLeaves; i += 2 << level) begin
        if (!tree_fail[i]) begin
          tree_fail[i] = tree_fail[i+(1<<level)];
          tree_addr[i] = tree_addr[i+(1<<level)];
        end
      end
    end
    any_fail   = tree_fail[0];
    first_addr = tree_addr[0];
  end

  // RESULT REGISTER
  logic             legal_q;
  logic [AddrW-1:0] fail_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_q     <= 1'b1;
      fail_addr_q <= '0;
    end else begin
      legal_q     <= !any_fail;
      fail_addr_q <= any_fail ? first_addr : '0;
    end
  end

  assign legal_o     = legal_q;
  assign fail_addr_o = fail_addr_q;

  `LVT_ASSERT(a_fail_addr_when_illegal, legal_q |-> fail_addr_q == '0)
  `LVT_ASSERT(a_fail_addr_mapped, !legal_q |-> fail_addr_q >= AddrW'(GlitchBase))

endmodule
