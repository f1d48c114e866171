// One bit-serial field comparator with its per-position event and level maps.
module lvt_cmp
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input logic clk_i,
    // The assertion macros sample rst_ni in disable iff, which lint reads as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic enable_i,
    input logic restart_i,
    input logic valid_i,
    input cmp_cfg_t cfg_i,
    input fe_lane_t [DECISION_LANES-1:0] lane_i,
    input fe_marker_t [NumMarkers-1:0] marker_i,
    output logic [SPC-1:0] event_o,
    output logic [SPC-1:0] level_o,
    output cmp_obs_t state_o  // for the self-test
);

  `include "lvt_assert.svh"

  localparam int unsigned ValueW = 32;
  localparam int unsigned NumLanes = DECISION_LANES;
  localparam int unsigned PrefixLevels = (SPC > 1) ? $clog2(SPC) : 1;
  localparam int unsigned CanShift = 18;  // weight of ID18, the lowest base bit
  localparam int unsigned KeptW = ValueW - CanShift;
  localparam logic [WeightW-1:0] CanBaseLow = WeightW'(CanShift);
  localparam logic [WeightW-1:0] I2cShortTopM1 = WeightW'(6);  // 7-bit address width - 1
  localparam logic [WeightW-1:0] I2cFifthWeight = WeightW'(2);  // fifth address bit
  localparam logic [WeightW-1:0] I2cLongTopM1 = WeightW'(9);  // 10-bit address width - 1

  // Order of the known value prefix against a bound
  typedef enum logic [1:0] {
    ORD_EQ = 2'd0,
    ORD_LT = 2'd1,
    ORD_GT = 2'd2
  } order_e;

  typedef struct packed {
    logic   live;      // selected instance open, no event or drop yet
    logic   gate;      // format known and agreeing
    logic   held;      // deciding bit reached, result kept while the gate is shut
    logic   result;    // match of the held decision
    logic   ones;      // I2C address bits so far all ones
    logic   mismatch;  // a masked bit is known to differ
    order_e ord_low;   // value against A
    order_e ord_high;  // value against B
  } inst_t;

  // Terms of A and B at one bit weight
  typedef struct packed {
    logic low_bit;     // A at the weight
    logic high_bit;    // B at the weight
    logic low_zero;    // A below the weight is 0
    logic high_ones;   // B below the weight is all ones
    logic mask_zero;   // B below the weight is 0
  } weight_term_t;

  // Terms of A and B above a width
  typedef struct packed {
    logic low_out;     // A has a bit above
    logic high_out;    // B has a bit above
    logic both_out;    // A and B share a bit above
  } width_term_t;

  // Configuration-only terms kept in flops
  typedef struct packed {
    logic      usable;
    logic      occ_zero_ok;
    cmp_kind_e kind;
    logic      range_kind;
    logic      range_empty;
    logic      event_match;
    logic      can_id;
    logic      i2c_addr;
    logic      format;
  } cfg_term_t;

  inst_t inst_q, inst_d;
  logic [SPC-1:0] event_q, event_d;
  logic [SPC-1:0] level_q, level_d;

  // CONFIGURATION TERMS
  // These flops lag the active configuration by one clock. That is safe because the
  // configuration changes only at a commit, and the first word of the new epoch reaches
  // the comparators several clocks after it, while older words are dropped downstream.
  cfg_term_t cfg_d, cfg_q;
  logic event_mismatch;
  logic event_in_range;

  // Error and marker events are one-bit instances of value 1.
  assign event_mismatch = (~cfg_i.a[0] & cfg_i.b[0]) || ((cfg_i.a[ValueW-1:1] & cfg_i.b[ValueW-1:1]) != '0);
  assign event_in_range = (cfg_i.a[ValueW-1:1] == '0) && (cfg_i.b != '0);

  always_comb begin
    cfg_d.usable = cfg_i.enable && (cfg_i.field != FIELD_NONE);
    cfg_d.occ_zero_ok = cfg_i.occ_any || (cfg_i.occurrence == '0);
    cfg_d.kind = cfg_i.kind;
    cfg_d.range_kind = (cfg_i.kind == CMP_IN_RANGE) || (cfg_i.kind == CMP_OUT_RANGE);
    cfg_d.range_empty = cfg_i.a > cfg_i.b;
    unique case (cfg_i.kind)
      CMP_MASK_EQ: cfg_d.event_match = !event_mismatch;
      CMP_MASK_NE: cfg_d.event_match = event_mismatch;
      CMP_IN_RANGE: cfg_d.event_match = event_in_range;
      default: cfg_d.event_match = !event_in_range;
    endcase
    cfg_d.can_id = cfg_i.field == CAN_ID;
    cfg_d.i2c_addr = cfg_i.field == I2C_ADDR;
    cfg_d.format = cfg_i.format;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  // CAN BASE OPERANDS
  // A standard CAN identifier reads base weights 28 to 18 as 10 to 0. A and B are
  // moved up by 18 instead of the lane weights down, so every lane keeps the masks
  // it shares with the other comparators of its slot. Bits moved out at the top
  // still count as above the width.
  logic can_base;
  logic [ValueW-1:0] low_op;
  logic [ValueW-1:0] mask_op;
  logic [ValueW-1:0] high_op;
  logic low_lost;
  logic high_lost;
  logic both_lost;

  assign can_base = cfg_q.can_id && !cfg_q.format;
  assign low_op = can_base ? {cfg_i.a[KeptW-1:0], CanShift'(0)} : cfg_i.a;
  assign mask_op = can_base ? {cfg_i.b[KeptW-1:0], CanShift'(0)} : cfg_i.b;
  assign high_op = can_base ? {cfg_i.b[KeptW-1:0], {CanShift{1'b1}}} : cfg_i.b;
  assign low_lost = can_base && (cfg_i.a[ValueW-1:KeptW] != '0);
  assign high_lost = can_base && (cfg_i.b[ValueW-1:KeptW] != '0);
  assign both_lost = can_base && ((cfg_i.a[ValueW-1:KeptW] & cfg_i.b[ValueW-1:KeptW]) != '0);

  // ITEM SELECTION
  logic live_word;
  logic [NumLanes-1:0] field_seen;
  logic [NumLanes-1:0] error_seen;
  logic [NumLanes-1:0] lane_used;
  logic [NumLanes-1:0] field_sel;
  logic [NumLanes-1:0] error_sel;
  logic [NumLanes-1:0] ide_sel;
  logic [NumMarkers-1:0] marker_seen;
  logic [NumMarkers-1:0] marker_ends;
  logic [NumMarkers-1:0] marker_sel;
  logic [NumMarkers-1:0] marker_kill;

  assign live_word = valid_i && enable_i;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_sel
    assign field_seen[k] = live_word && lane_i[k].valid;
    assign error_seen[k] = live_word && lane_i[k].err_valid;
    assign lane_used[k] = field_seen[k] || error_seen[k];
    assign field_sel[k] = field_seen[k] && cfg_q.usable && (lane_i[k].field == cfg_i.field)
        && (cfg_i.occ_any || (lane_i[k].occurrence == cfg_i.occurrence));
    assign error_sel[k] = error_seen[k] && cfg_q.usable && (lane_i[k].err_field == cfg_i.field)
        && cfg_q.occ_zero_ok;
    assign ide_sel[k] = field_seen[k] && cfg_q.can_id && (lane_i[k].field == CAN_IDE);
  end

  for (genvar m = 0; m < NumMarkers; m++) begin : g_marker_sel
    assign marker_seen[m] = live_word && marker_i[m].valid;
    assign marker_ends[m] = marker_seen[m] && (marker_i[m].frame_start || marker_i[m].abort);
    assign marker_sel[m] = marker_seen[m] && cfg_q.usable && (marker_i[m].field == cfg_i.field)
        && cfg_q.occ_zero_ok;
    assign marker_kill[m] = marker_ends[m] || marker_sel[m];
  end

  // MARKER PLACEMENT AMONG LANES
  // A marker acts just ahead of the first used lane at or after its position.
  logic [NumMarkers-1:0][NumLanes-1:0] marker_before;
  logic [NumLanes-1:0] kill_before;
  logic kill_end;

  always_comb begin
    kill_before = '0;
    kill_end = 1'b0;
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      for (int unsigned k = 0; k < NumLanes; k++) begin
        marker_before[m][k] = lane_used[k] && (marker_i[m].pos <= lane_i[k].pos);
      end
    end
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      logic placed;
      placed = 1'b0;
      for (int unsigned k = 0; k < NumLanes; k++) begin
        if (marker_before[m][k] && !placed) kill_before[k] = kill_before[k] || marker_kill[m];
        placed = placed || marker_before[m][k];
      end
      if (!placed) kill_end = kill_end || marker_kill[m];
    end
  end

  // LANE TERMS
  // The extension bits are no part of a standard CAN identifier, and the five
  // prefix bits (width 7) no part of a 10-bit I2C address.
  logic [NumLanes-1:0] value_lane;
  logic [NumLanes-1:0] value_start;
  logic [NumLanes-1:0] value_last;
  logic [NumLanes-1:0] i2c_short;
  logic [NumLanes-1:0] i2c_fifth;
  logic [NumLanes-1:0] above_zero;  // B above the weight, inside the width, is 0
  weight_term_t [NumLanes-1:0] weight_term;
  width_term_t [NumLanes-1:0] width_term;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_terms
    logic [ValueW-1:0] below;
    logic [ValueW-1:0] in_width;
    logic [ValueW-1:0] above;

    assign i2c_short[k] = lane_i[k].width_m1 == I2cShortTopM1;
    assign i2c_fifth[k] = i2c_short[k] && (lane_i[k].weight == I2cFifthWeight);
    assign value_lane[k] = !(can_base && lane_i[k].weight < CanBaseLow) &&
        !(cfg_q.i2c_addr && cfg_q.format && i2c_short[k]);
    assign value_start[k] = (cfg_q.i2c_addr && cfg_q.format) ?
        (lane_i[k].width_m1 == I2cLongTopM1) && (lane_i[k].weight == I2cLongTopM1) : lane_i[k].first;
    assign value_last[k] = can_base ? lane_i[k].weight == CanBaseLow : lane_i[k].last;

    assign below = (ValueW'(1) << lane_i[k].weight) - ValueW'(1);
    assign in_width = {ValueW{1'b1}} >> (ValueW - 1 - 32'(lane_i[k].width_m1));
    assign above = in_width & ~((ValueW'(2) << lane_i[k].weight) - ValueW'(1));

    assign weight_term[k].low_bit = low_op[lane_i[k].weight];
    assign weight_term[k].high_bit = mask_op[lane_i[k].weight];
    assign weight_term[k].low_zero = (low_op & below) == '0;
    assign weight_term[k].high_ones = (high_op | ~below) == '1;
    assign weight_term[k].mask_zero = (mask_op & below) == '0;
    assign width_term[k].low_out = ((low_op & ~in_width) != '0) || low_lost;
    assign width_term[k].high_out = ((mask_op & ~in_width) != '0) || high_lost;
    assign width_term[k].both_out = ((low_op & mask_op & ~in_width) != '0) || both_lost;
    assign above_zero[k] = (cfg_i.b & above) == '0;
  end

  // LANE CHAIN
  // The order state holds only the comparison of the known prefix with A and B,
  // so bits must arrive in weight order (MSB first from the top of the width
  // down, LSB first from bit 0 up), as every decoder sends them. The value part
  // of the state does not look at the instance flags, so that only the short
  // flag logic runs from lane to lane after each decision.
  logic [NumLanes-1:0] lane_start;
  logic [NumLanes-1:0] lane_match;

  always_comb begin
    inst_t state;
    state = restart_i ? '0 : inst_q;
    lane_start = '0;
    lane_match = '0;

    for (int unsigned k = 0; k < NumLanes; k++) begin
      weight_term_t wt;
      width_term_t  ot;
      logic         value;
      logic         msb;
      logic         take;
      logic         all_known;
      logic         range_done;
      logic         inside_range;
      logic         value_done;
      logic         result;
      logic         low_ok;
      logic         high_ok;
      logic         reveal;
      logic         agree;
      order_e       cmp_low;
      order_e       cmp_high;

      wt = weight_term[k];
      ot = width_term[k];
      value = lane_i[k].value;
      msb = lane_i[k].msb_first;
      take = field_sel[k] && value_lane[k];
      cmp_low = ORD_EQ;
      cmp_high = ORD_EQ;
      low_ok = 1'b0;
      high_ok = 1'b0;

      // value: first bit
      if (field_sel[k] && value_start[k]) begin
        state.mismatch = ot.both_out;
        state.ord_low  = (msb && ot.low_out) ? ORD_LT : ORD_EQ;
        state.ord_high = (msb && ot.high_out) ? ORD_LT : ORD_EQ;
      end

      // value: fold in the bit
      if (take) begin
        state.mismatch = state.mismatch || ((value ^ wt.low_bit) && wt.high_bit);
        if ((!msb || state.ord_low == ORD_EQ) && (value != wt.low_bit)) begin
          state.ord_low = value ? ORD_GT : ORD_LT;
        end
        if ((!msb || state.ord_high == ORD_EQ) && (value != wt.high_bit)) begin
          state.ord_high = value ? ORD_GT : ORD_LT;
        end
      end

      // value: decision
      all_known = msb ? wt.mask_zero : above_zero[k];
      if (msb) begin
        low_ok = (state.ord_low == ORD_GT) || ((state.ord_low == ORD_EQ) && wt.low_zero);
        high_ok = (state.ord_high == ORD_LT) || ((state.ord_high == ORD_EQ) && wt.high_ones);
        inside_range = low_ok && high_ok;
        range_done = inside_range || cfg_q.range_empty || (state.ord_low == ORD_LT) ||
            (state.ord_high == ORD_GT);
      end else begin
        cmp_low = ot.low_out ? ORD_LT : state.ord_low;
        cmp_high = ot.high_out ? ORD_LT : state.ord_high;
        inside_range = (cmp_low != ORD_LT) && (cmp_high != ORD_GT);
        range_done = 1'b0;
      end
      value_done = take &&
          (value_last[k] || (cfg_q.range_kind ? range_done : (state.mismatch || all_known)));
      unique case (cfg_q.kind)
        CMP_MASK_EQ: result = !state.mismatch;
        CMP_MASK_NE: result = state.mismatch;
        CMP_IN_RANGE: result = inside_range;
        default: result = !inside_range;
      endcase

      // I2C prefix, which shows the address format at its fifth bit
      if (field_sel[k] && lane_i[k].first) state.ones = 1'b1;
      reveal = ide_sel[k] || (field_sel[k] && cfg_q.i2c_addr && i2c_fifth[k]);
      agree = (ide_sel[k] ? value : state.ones && !value) == cfg_q.format;
      if (field_sel[k] && i2c_short[k]) state.ones = state.ones && value;

      // instance flags
      if (kill_before[k]) state.live = 1'b0;
      if (field_sel[k] && lane_i[k].first) begin
        lane_start[k] = 1'b1;
        state.live    = 1'b1;
        state.gate    = !(cfg_q.can_id || cfg_q.i2c_addr);
        state.held    = 1'b0;
      end
      if (state.live && !state.held && value_done) begin
        state.held   = 1'b1;
        state.result = result;
      end
      if (state.live && !state.gate && reveal) begin
        state.gate = agree;
        state.live = agree;
      end
      if (state.live && state.gate && state.held) begin
        lane_match[k] = state.result;
        state.live = 1'b0;
      end
      if (error_sel[k]) state.live = 1'b0;
    end

    if (kill_end) state.live = 1'b0;
    inst_d = state;
  end

  // POSITION MAPS
  logic [SPC-1:0] set_at;
  logic [SPC-1:0] clear_at;

  always_comb begin
    set_at   = '0;
    clear_at = '0;
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      logic [SPC-1:0] at;
      at = SPC'(1) << marker_i[m].pos;
      if (marker_kill[m]) clear_at = clear_at | at;
      if (marker_sel[m] && cfg_q.event_match) set_at = set_at | at;
    end
    for (int unsigned k = 0; k < NumLanes; k++) begin
      logic [SPC-1:0] at;
      at = SPC'(1) << lane_i[k].pos;
      if (lane_start[k] || error_sel[k]) clear_at = clear_at | at;
      if (lane_match[k] || (error_sel[k] && cfg_q.event_match)) set_at = set_at | at;
    end
  end

  assign event_d = set_at;

  // LEVEL PREFIX
  // Kogge-Stone scan of (set, keep) pairs, so the level after every position
  // is log2(SPC) operator levels deep rather than a chain of SPC.
  logic level_in;
  logic [SPC-1:0] scan_set;
  logic [SPC-1:0] scan_keep;

  assign level_in = restart_i ? 1'b0 : level_q[SPC-1];

  always_comb begin
    scan_set  = set_at;
    scan_keep = ~clear_at & ~set_at;
    for (int unsigned step = 0; step < PrefixLevels; step++) begin
      for (int p = SPC - 1; p >= 0; p--) begin
        if (p >= (1 << step)) begin
          scan_set[p]  = scan_set[p] || (scan_keep[p] && scan_set[p-(1<<step)]);
          scan_keep[p] = scan_keep[p] && scan_keep[p-(1<<step)];
        end
      end
    end
    level_d = scan_set | (scan_keep & {SPC{level_in}});
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_q  <= '0;
      event_q <= '0;
      level_q <= '0;
    end else begin
      if (enable_i || restart_i) inst_q <= inst_d;
      event_q <= event_d;
      level_q <= level_d;
    end
  end

  assign event_o = event_q;
  assign level_o = level_q;

  // SELF-TEST VIEW
  // Taken straight from the state flops, so the comparator path gains only their fan-out.
  assign state_o.live = inst_q.live;
  assign state_o.decided = inst_q.held;
  assign state_o.result = inst_q.result;
  assign state_o.mismatch = inst_q.mismatch;
  assign state_o.ord_low = inst_q.ord_low;
  assign state_o.ord_high = inst_q.ord_high;

  // ASSERTIONS
  // Every field instance is decided once, so a word holds at most one lane
  // event per instance that is open on entry or starts in it.
  `LVT_ASSERT(OneEventPerInstance, $countones(lane_match) <= $countones(lane_start)
              + 32'(inst_q.live && !restart_i))
  `LVT_ASSERT(EventSetsLevel, (event_q & ~level_q) == '0)
  `LVT_ASSERT(IdleSlotQuiet, !enable_i |=> event_q == '0)
  `LVT_ASSERT(RestartDropsInstance, restart_i && !enable_i |=> !inst_q.live)
  `LVT_ASSERT(HeldWaitsForGate, inst_q.live && inst_q.held |-> !inst_q.gate)

endmodule
