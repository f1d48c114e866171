// Test configuration loader: generator words decoded to tree and sequencer settings.
module lvt_bist_load
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
  import lvt_bist_det_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,  // back to the first item
    input logic load_i,  // word_i goes to the next item
    input logic [GenW-1:0] word_i,
    input logic det_i,  // deterministic period
    input logic [DetSetW-1:0] det_set_i,
    output logic last_o,  // load_i takes the last word
    output cmp_cfg_t [NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    output logic [NUM_SLOTS-1:0][NumComparators-1:0][ConfigIndexW-1:0] cmp_index_o,
    output cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_o,
    output branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_o,
    output counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_o,
    output timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_o,
    output holdoff_cfg_t holdoff_cfg_o
);

  `include "lvt_assert.svh"

  // WORD ORDER
  localparam int unsigned NumCmp = NUM_SLOTS * NumComparators;
  localparam int unsigned CondBase = 3 * NumCmp;
  localparam int unsigned BranchBase = CondBase + NUM_CONDITIONS;
  localparam int unsigned CounterBase = BranchBase + NUM_STATES * NumBranches;
  localparam int unsigned TimerBase = CounterBase + NUM_COUNTERS;
  localparam int unsigned HoldoffBase = TimerBase + NUM_TIMERS;
  localparam int unsigned NumWords = HoldoffBase + 1;
  localparam int unsigned IndexW = $clog2(NumWords);

  localparam logic [StateW-1:0] StateMask = StateW'(NUM_STATES - 1);
  localparam logic [CondW-1:0] CondMask = CondW'(NUM_CONDITIONS - 1);
  localparam logic [CondW-1:0] CounterMask = CondW'(NUM_COUNTERS - 1);
  localparam logic [CondW-1:0] TimerMask = CondW'(NUM_TIMERS - 1);
  localparam logic [MaxSlots-1:0] SlotMask = MaxSlots'((1 << NUM_SLOTS) - 1);

  localparam int unsigned CounterHigh = 24;  // H(n) of limits and event counts
  localparam int unsigned TimerHigh = 39;  // H(n) of lengths

  logic [IndexW-1:0] index_q;
  logic [      31:0] x;

  // Comparator being loaded, from its X0 and X1
  logic [       1:0] mask_size_q;
  logic [       1:0] rotations_q;
  logic              range_q;
  logic              swap_q;
  logic [      31:0] low_q;  // A after its mask

  logic [      31:0] value_mask;
  logic [      31:0] sparse_mask;
  logic [      31:0] high_masked;
  logic              swap;

  // DETERMINISTIC MASKS
  localparam int unsigned ItemW = $clog2(DetItems);
  localparam logic [ItemW-1:0] ItemCondition = ItemW'(3);
  localparam logic [ItemW-1:0] ItemBranch = ItemW'(4);
  localparam logic [ItemW-1:0] ItemCounter = ItemW'(5);
  localparam logic [ItemW-1:0] ItemTimer = ItemW'(6);
  localparam logic [ItemW-1:0] ItemHoldoff = ItemW'(7);

  logic [ItemW-1:0] item;

  always_comb begin
    item = ItemHoldoff;
    for (int unsigned w = 0; w < CondBase; w++) begin
      if (32'(index_q) == w) item = ItemW'(w % 3);
    end
    if (32'(index_q) >= CondBase && 32'(index_q) < BranchBase) item = ItemCondition;
    if (32'(index_q) >= BranchBase && 32'(index_q) < CounterBase) item = ItemBranch;
    if (32'(index_q) >= CounterBase && 32'(index_q) < TimerBase) item = ItemCounter;
    if (32'(index_q) >= TimerBase && 32'(index_q) < HoldoffBase) item = ItemTimer;
  end

  assign x = det_i ? (word_i & DetAnd[det_set_i][item]) | DetOr[det_set_i][item] : word_i;
  assign last_o = load_i && index_q == IndexW'(NumWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (clear_i || last_o) begin
      index_q <= '0;
    end else if (load_i) begin
      index_q <= index_q + 1'b1;
    end
  end

  // COMPARATOR VALUES
  always_comb begin
    unique case (mask_size_q)
      2'd0: value_mask = 32'h0000_000F;
      2'd1: value_mask = 32'h0000_00FF;
      2'd2: value_mask = 32'h0000_FFFF;
      default: value_mask = 32'hFFFF_FFFF;
    endcase
  end

  // Mask kinds thin B out with rotated copies of X2, so that sparse masks occur.
  always_comb begin
    sparse_mask = '1;
    if (!range_q) begin
      if (rotations_q >= 2'd1) sparse_mask = sparse_mask & {x[7:0], x[31:8]};
      if (rotations_q >= 2'd2) sparse_mask = sparse_mask & {x[15:0], x[31:16]};
      if (rotations_q >= 2'd3) sparse_mask = sparse_mask & {x[23:0], x[31:24]};
    end
  end

  assign high_masked = x & value_mask & sparse_mask;
  assign swap = range_q && swap_q && low_q > high_masked;

  // HIGH BIT TERMS
  function automatic logic [TimeW-1:0] high_term(logic on, logic [5:0] exponent,
                                                 int unsigned limit);
    return (on && 32'(exponent) < limit) ? TimeW'(1) << exponent : '0;
  endfunction

  logic [LimitW-1:0] count_high;
  logic [ TimeW-1:0] time_high;

  assign count_high = LimitW'(high_term(x[22] && x[23], x[29:24], CounterHigh));
  assign time_high  = high_term(x[22] && x[23], x[29:24], TimerHigh);

  // DECODED ITEMS
  cond_cfg_t    cond_item;
  branch_cfg_t  branch_item;
  counter_cfg_t counter_item;
  timer_cfg_t   timer_item;
  holdoff_cfg_t holdoff_item;

  always_comb begin
    cond_item           = '0;
    cond_item.enable    = x[0] || x[1];
    cond_item.top_and   = x[2] && x[3];
    cond_item.slot_mask = x[7:4] & SlotMask;
    cond_item.qual_mask = x[9:8];
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      cond_item.slot_and[s] = x[10+s] && x[14+s%2];
      cond_item.cmp_mask[s] = x[16+4*s+:4];
    end
  end

  always_comb begin
    branch_item = '0;
    branch_item.enable = x[0] || x[1];
    branch_item.kind = (x[3:2] == 2'd3) ? BR_COND : branch_kind_e'(x[3:2]);
    unique case (branch_item.kind)
      BR_COUNTER: branch_item.index = x[6:4] & CounterMask;
      BR_TIMEOUT: branch_item.index = x[6:4] & TimerMask;
      default:    branch_item.index = x[6:4] & CondMask;
    endcase
    branch_item.window = (x[9:8] == 2'd3) ? WIN_NONE : window_e'(x[9:8]);
    branch_item.window_timer = x[10] && NUM_TIMERS > 1;
    branch_item.action = (x[13:12] == 2'd3) ? ACT_ADVANCE : action_e'(x[13:12]);
    branch_item.target = x[18:16] & StateMask;
  end

  always_comb begin
    counter_item       = '0;
    counter_item.state = x[2:0] & StateMask;
    counter_item.cond  = x[6:4] & CondMask;
    counter_item.limit = LimitW'(x[11:8]) + 1'b1 + count_high;
  end

  always_comb begin
    timer_item        = '0;
    timer_item.state  = x[2:0] & StateMask;
    timer_item.length = TimeW'(SPC) + TimeW'(x[15:8]) + time_high;
  end

  always_comb begin
    holdoff_item           = '0;
    holdoff_item.by_events = x[0];
    holdoff_item.cond      = x[6:4] & CondMask;
    holdoff_item.length    = TimeW'(SPC) + TimeW'(x[15:8]) + (x[21] ? time_high : '0);
    holdoff_item.events    = LimitW'(x[19:16]) + 1'b1 + (x[21] ? count_high : '0);
  end

  // ITEM REGISTERS
  // Each item register takes the word whose index it owns. Its value is
  // static while the period runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_size_q   <= '0;
      rotations_q   <= '0;
      range_q       <= 1'b0;
      swap_q        <= 1'b0;
      low_q         <= '0;
      cmp_cfg_o     <= '0;
      cmp_index_o   <= '0;
      cond_cfg_o    <= '0;
      branch_cfg_o  <= '0;
      counter_cfg_o <= '0;
      timer_cfg_o   <= '0;
      holdoff_cfg_o <= '0;
    end else if (load_i) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          if (32'(index_q) == 3 * (s * NumComparators + c)) begin
            mask_size_q <= x[13:12];
            rotations_q <= x[15:14];
            range_q <= x[3];
            swap_q <= x[16];
            cmp_cfg_o[s][c].enable <= x[0] || x[1];
            cmp_cfg_o[s][c].kind <= cmp_kind_e'(x[3:2]);
            cmp_cfg_o[s][c].field <= config_field(x[7:4]);
            cmp_cfg_o[s][c].occ_any <= x[8] || x[18];
            cmp_cfg_o[s][c].occurrence <= OccW'({x[10] && x[17], x[9]});
            cmp_cfg_o[s][c].format <= x[11];
            cmp_index_o[s][c] <= x[7:4];
          end
          if (32'(index_q) == 3 * (s * NumComparators + c) + 1) begin
            low_q <= x & value_mask;
            cmp_cfg_o[s][c].a <= x & value_mask;
          end
          if (32'(index_q) == 3 * (s * NumComparators + c) + 2) begin
            cmp_cfg_o[s][c].a <= swap ? high_masked : low_q;
            cmp_cfg_o[s][c].b <= swap ? low_q : high_masked;
          end
        end
      end
      for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
        if (32'(index_q) == CondBase + k) cond_cfg_o[k] <= cond_item;
      end
      for (int unsigned st = 0; st < NUM_STATES; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          if (32'(index_q) == BranchBase + st * NumBranches + b) branch_cfg_o[st][b] <= branch_item;
        end
      end
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        if (32'(index_q) == CounterBase + k) counter_cfg_o[k] <= counter_item;
      end
      for (int unsigned k = 0; k < NUM_TIMERS; k++) begin
        if (32'(index_q) == TimerBase + k) timer_cfg_o[k] <= timer_item;
      end
      if (32'(index_q) == HoldoffBase) holdoff_cfg_o <= holdoff_item;
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(IndexInRange, 32'(index_q) < NumWords)
  `LVT_ASSERT(ClearNotWhileLoading, !(clear_i && load_i))
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_check_counter
    `LVT_ASSERT(CounterLimitInRange, counter_cfg_o[k].limit <= LimitMax)
  end
  `LVT_ASSERT(HoldoffEventsInRange, holdoff_cfg_o.events <= LimitMax)

endmodule
