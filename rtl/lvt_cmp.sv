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
    // The format bit is not used by this comparator.
    // verilator lint_off UNUSEDSIGNAL
    input cmp_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input fe_lane_t [DECISION_LANES-1:0] lane_i,
    input fe_marker_t [NumMarkers-1:0] marker_i,
    output logic [SPC-1:0] event_o,
    output logic [SPC-1:0] level_o
);

  `include "lvt_assert.svh"

  localparam int unsigned ValueW = 32;
  localparam int unsigned NumLanes = DECISION_LANES;
  localparam int unsigned PrefixLevels = (SPC > 1) ? $clog2(SPC) : 1;

  // Order of the known value prefix against a bound
  typedef enum logic [1:0] {
    ORD_EQ = 2'd0,
    ORD_LT = 2'd1,
    ORD_GT = 2'd2
  } order_e;

  typedef struct packed {
    logic   live;      // selected instance open and undecided
    logic   mismatch;  // a masked bit is known to differ
    order_e ord_low;   // value against A
    order_e ord_high;  // value against B
  } inst_t;

  inst_t inst_q, inst_d;
  logic [SPC-1:0] event_q, event_d;
  logic [SPC-1:0] level_q, level_d;

  // CONFIGURATION TERMS
  logic cfg_usable;
  logic occ_zero_ok;
  logic range_kind;
  logic range_empty;
  logic event_mismatch;
  logic event_in_range;
  logic event_match;

  assign cfg_usable = cfg_i.enable && (cfg_i.field != FIELD_NONE);
  assign occ_zero_ok = cfg_i.occ_any || (cfg_i.occurrence == '0);
  assign range_kind = (cfg_i.kind == CMP_IN_RANGE) || (cfg_i.kind == CMP_OUT_RANGE);
  assign range_empty = cfg_i.a > cfg_i.b;

  // Error and marker events are one-bit instances of value 1.
  assign event_mismatch = (~cfg_i.a[0] & cfg_i.b[0]) || ((cfg_i.a[ValueW-1:1] & cfg_i.b[ValueW-1:1]) != '0);
  assign event_in_range = (cfg_i.a[ValueW-1:1] == '0) && (cfg_i.b != '0);

  always_comb begin
    unique case (cfg_i.kind)
      CMP_MASK_EQ: event_match = !event_mismatch;
      CMP_MASK_NE: event_match = event_mismatch;
      CMP_IN_RANGE: event_match = event_in_range;
      default: event_match = !event_in_range;
    endcase
  end

  // ITEM SELECTION
  logic live_word;
  logic [NumLanes-1:0] field_seen;
  logic [NumLanes-1:0] error_seen;
  logic [NumLanes-1:0] lane_used;
  logic [NumLanes-1:0] field_sel;
  logic [NumLanes-1:0] error_sel;
  logic [NumMarkers-1:0] marker_seen;
  logic [NumMarkers-1:0] marker_ends;
  logic [NumMarkers-1:0] marker_sel;
  logic [NumMarkers-1:0] marker_kill;

  assign live_word = valid_i && enable_i;

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_sel
    assign field_seen[k] = live_word && lane_i[k].valid;
    assign error_seen[k] = live_word && lane_i[k].err_valid;
    assign lane_used[k] = field_seen[k] || error_seen[k];
    assign field_sel[k] = field_seen[k] && cfg_usable && (lane_i[k].field == cfg_i.field)
        && (cfg_i.occ_any || (lane_i[k].occurrence == cfg_i.occurrence));
    assign error_sel[k] = error_seen[k] && cfg_usable && (lane_i[k].err_field == cfg_i.field)
        && occ_zero_ok;
  end

  for (genvar m = 0; m < NumMarkers; m++) begin : g_marker_sel
    assign marker_seen[m] = live_word && marker_i[m].valid;
    assign marker_ends[m] = marker_seen[m] && (marker_i[m].frame_start || marker_i[m].abort);
    assign marker_sel[m] = marker_seen[m] && cfg_usable && (marker_i[m].field == cfg_i.field)
        && occ_zero_ok;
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

  // PER-LANE BOUND TERMS
  logic [NumLanes-1:0] bit_low;  // A at the lane weight
  logic [NumLanes-1:0] bit_high;  // B at the lane weight
  logic [NumLanes-1:0] low_below_zero;  // A below the weight is 0
  logic [NumLanes-1:0] high_below_ones;  // B below the weight is all ones
  logic [NumLanes-1:0] mask_below_zero;  // B below the weight is 0
  logic [NumLanes-1:0] mask_above_zero;  // B above the weight, inside the width, is 0
  logic [NumLanes-1:0] low_outside;  // A has a bit above the width
  logic [NumLanes-1:0] high_outside;  // B has a bit above the width
  logic [NumLanes-1:0] both_outside;  // A and B share a bit above the width

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_terms
    logic [ValueW-1:0] below;
    logic [ValueW-1:0] in_width;
    logic [ValueW-1:0] above;

    assign below = (ValueW'(1) << lane_i[k].weight) - ValueW'(1);
    assign in_width = {ValueW{1'b1}} >> (ValueW - 1 - 32'(lane_i[k].width_m1));
    assign above = in_width & ~((ValueW'(2) << lane_i[k].weight) - ValueW'(1));

    assign bit_low[k] = cfg_i.a[lane_i[k].weight];
    assign bit_high[k] = cfg_i.b[lane_i[k].weight];
    assign low_below_zero[k] = (cfg_i.a & below) == '0;
    assign high_below_ones[k] = (cfg_i.b | ~below) == '1;
    assign mask_below_zero[k] = (cfg_i.b & below) == '0;
    assign mask_above_zero[k] = (cfg_i.b & above) == '0;
    assign low_outside[k] = (cfg_i.a & ~in_width) != '0;
    assign high_outside[k] = (cfg_i.b & ~in_width) != '0;
    assign both_outside[k] = (cfg_i.a & cfg_i.b & ~in_width) != '0;
  end

  // LANE CHAIN
  // The order state holds only the comparison of the known prefix with A and B,
  // so bits must arrive in weight order (MSB first from the top of the width
  // down, LSB first from bit 0 up), as every decoder sends them.
  logic [NumLanes-1:0] lane_start;
  logic [NumLanes-1:0] lane_match;

  always_comb begin
    inst_t state;
    state = restart_i ? '0 : inst_q;
    lane_start = '0;
    lane_match = '0;

    for (int unsigned k = 0; k < NumLanes; k++) begin
      logic   value;
      logic   msb;
      logic   open;
      logic   all_known;
      logic   range_done;
      logic   inside_range;
      logic   decided;
      logic   result;
      logic   low_ok;
      logic   high_ok;
      order_e cmp_low;
      order_e cmp_high;

      cmp_low  = ORD_EQ;
      cmp_high = ORD_EQ;
      if (kill_before[k]) state.live = 1'b0;

      value = lane_i[k].value;
      msb   = lane_i[k].msb_first;
      open  = field_sel[k] && (lane_i[k].first || state.live);

      // fresh instance
      if (field_sel[k] && lane_i[k].first) begin
        lane_start[k]  = 1'b1;
        state.mismatch = both_outside[k];
        state.ord_low  = (msb && low_outside[k]) ? ORD_LT : ORD_EQ;
        state.ord_high = (msb && high_outside[k]) ? ORD_LT : ORD_EQ;
      end

      // fold in the bit
      if (field_sel[k]) begin
        state.mismatch = state.mismatch || ((value ^ bit_low[k]) && bit_high[k]);
        if ((!msb || state.ord_low == ORD_EQ) && (value != bit_low[k])) begin
          state.ord_low = value ? ORD_GT : ORD_LT;
        end
        if ((!msb || state.ord_high == ORD_EQ) && (value != bit_high[k])) begin
          state.ord_high = value ? ORD_GT : ORD_LT;
        end
      end

      // decision
      all_known = msb ? mask_below_zero[k] : mask_above_zero[k];
      if (msb) begin
        low_ok = (state.ord_low == ORD_GT) || ((state.ord_low == ORD_EQ) && low_below_zero[k]);
        high_ok = (state.ord_high == ORD_LT) || ((state.ord_high == ORD_EQ) && high_below_ones[k]);
        inside_range = low_ok && high_ok;
        range_done = inside_range || range_empty || (state.ord_low == ORD_LT) ||
            (state.ord_high == ORD_GT);
      end else begin
        low_ok = 1'b0;
        high_ok = 1'b0;
        cmp_low = low_outside[k] ? ORD_LT : state.ord_low;
        cmp_high = high_outside[k] ? ORD_LT : state.ord_high;
        inside_range = (cmp_low != ORD_LT) && (cmp_high != ORD_GT);
        range_done = 1'b0;
      end

      decided = open && (lane_i[k].last || (range_kind ? range_done : (state.mismatch || all_known)));
      unique case (cfg_i.kind)
        CMP_MASK_EQ: result = !state.mismatch;
        CMP_MASK_NE: result = state.mismatch;
        CMP_IN_RANGE: result = inside_range;
        default: result = !inside_range;
      endcase
      lane_match[k] = decided && result;

      if (field_sel[k]) state.live = open && !decided;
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
      if (marker_sel[m] && event_match) set_at = set_at | at;
    end
    for (int unsigned k = 0; k < NumLanes; k++) begin
      logic [SPC-1:0] at;
      at = SPC'(1) << lane_i[k].pos;
      if (lane_start[k] || error_sel[k]) clear_at = clear_at | at;
      if (lane_match[k] || (error_sel[k] && event_match)) set_at = set_at | at;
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

  // ASSERTIONS
  // Every field instance is decided once, so a word holds at most one lane
  // event per instance that is open on entry or starts in it.
  `LVT_ASSERT(OneEventPerInstance, $countones(lane_match) <= $countones(lane_start)
              + 32'(inst_q.live && !restart_i))
  `LVT_ASSERT(EventSetsLevel, (event_q & ~level_q) == '0)
  `LVT_ASSERT(IdleSlotQuiet, !enable_i |=> event_q == '0)
  `LVT_ASSERT(RestartDropsInstance, restart_i && !enable_i |=> !inst_q.live)

endmodule
