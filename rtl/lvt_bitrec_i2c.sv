// Clock-edge sampler of the I2C mode with START, repeated START and STOP markers.
`include "lvt_assert.svh"

module lvt_bitrec_i2c
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           valid_i,
    input  logic                           restart_i,
    input  logic      [           SPC-1:0] scl_level_i,
    input  logic      [           SPC-1:0] scl_edge_i,
    input  logic      [           SPC-1:0] sda_level_i,
    input  logic      [           SPC-1:0] sda_edge_i,
    input  logic                           scl_last_i,   // last sample of the previous valid word
    input  logic                           sda_last_i,
    output decision_t [DECISION_LANES-1:0] decision_o,
    output marker_t   [    NumMarkers-1:0] marker_o
);

  localparam int unsigned PosBits = $clog2(SPC);
  localparam int unsigned FloorW = 3;

  // LINE STATE
  typedef struct packed {
    logic              open;      // START seen, no STOP since
    logic              captured;  // SDA taken at an SCL rise, waiting for the fall
    logic              value;     // captured SDA level
    logic [FloorW-1:0] floor;     // first allowed decision position in the next word
  } line_state_t;

  line_state_t state_q, state_d, entry;

  assign entry = restart_i ? '0 : state_q;

  // BUS CONDITIONS
  // An SDA edge counts as START or STOP only while SCL is high at the edge and
  // at the sample before it. An SDA edge in the same sample as an SCL edge is
  // therefore a data change, which keeps conditions and clock edges apart.
  logic [SPC-1:0] scl_before, condition, start, stop, rise, fall;

  always_comb begin
    for (int pos = 0; pos < SPC; pos++) begin
      scl_before[pos] = (pos == 0) ? scl_last_i : scl_level_i[(pos+SPC-1)%SPC];
      condition[pos]  = sda_edge_i[pos] & scl_level_i[pos] & scl_before[pos];
      start[pos]      = condition[pos] & ~sda_level_i[pos];
      stop[pos]       = condition[pos] & sda_level_i[pos];
      rise[pos]       = scl_edge_i[pos] & scl_level_i[pos];
      fall[pos]       = scl_edge_i[pos] & ~scl_level_i[pos];
    end
  end

  // SAMPLE CHAIN
  logic [SPC-1:0] take, take_value, restart_at;
  logic open, captured, value;

  always_comb begin
    open = entry.open;
    captured = entry.captured;
    value = entry.value;
    take = '0;
    take_value = '0;
    restart_at = '0;
    for (int pos = 0; pos < SPC; pos++) begin
      restart_at[pos] = start[pos] & open;
      take[pos] = fall[pos] & captured;
      take_value[pos] = value;
      if (condition[pos] || fall[pos]) captured = 1'b0;
      if (rise[pos]) begin
        captured = 1'b1;
        value = sda_level_i[pos];
      end
      if (start[pos]) open = 1'b1;
      if (stop[pos]) open = 1'b0;
    end
  end

  // KEPT DECISIONS
  // Kept falls are at least 6 apart, so one priority pick per lane finds them.
  logic [SPC-1:0] kept, dropped;
  logic [PosW:0] next_free;
  logic overflow;
  decision_t [DECISION_LANES-1:0] decision;

  always_comb begin
    kept = '0;
    decision = '0;
    next_free = (PosW + 1)'(entry.floor);
    for (int lane = 0; lane < DECISION_LANES; lane++) begin
      for (int pos = SPC - 1; pos >= 0; pos--) begin
        if (take[pos] && (PosW + 1)'(pos) >= next_free) begin
          decision[lane].valid = 1'b1;
          decision[lane].value = take_value[pos];
          decision[lane].pos   = PosW'(pos);
        end
      end
      if (decision[lane].valid) begin
        kept[decision[lane].pos[PosBits-1:0]] = 1'b1;
        next_free = (PosW + 1)'(decision[lane].pos) + (PosW + 1)'(DecisionFloor);
      end
    end
    dropped  = take & ~kept;
    overflow = 1'b0;
    for (int pos = 0; pos < SPC; pos++) begin
      if (take[pos] && (PosW + 1)'(pos) >= next_free) overflow = 1'b1;
    end
  end

  // NEXT STATE
  always_comb begin
    state_d.open = open;
    state_d.captured = captured;
    state_d.value = value;
    state_d.floor = (next_free > (PosW + 1)'(SPC)) ? FloorW'(next_free - (PosW + 1)'(SPC)) : '0;
    if (!valid_i) state_d = entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (enable_i) state_q <= state_d;
  end

  // MARKERS
  // A position holds at most one marker, because a condition never shares its
  // sample with an SCL edge and a rate error sits on an SCL fall.
  logic [SPC-1:0] pending;
  logic picked;
  marker_t [NumMarkers-1:0] marker;

  always_comb begin
    pending = condition | dropped;
    marker  = '0;
    for (int index = 0; index < NumMarkers; index++) begin
      picked = 1'b0;
      for (int pos = 0; pos < SPC; pos++) begin
        if (pending[pos] && !picked) begin
          picked = 1'b1;
          pending[pos] = 1'b0;
          marker[index].valid = 1'b1;
          marker[index].pos = PosW'(pos);
          if (dropped[pos]) marker[index].kind = MARK_RATE_ERR;
          else if (stop[pos]) marker[index].kind = MARK_STOP;
          else if (restart_at[pos]) marker[index].kind = MARK_RESTART;
          else marker[index].kind = MARK_START;
        end
      end
    end
  end

  assign decision_o = valid_i ? decision : '0;
  assign marker_o   = valid_i ? marker : '0;

  // ASSERTIONS
  logic [SPC-1:0] scl_change, sda_change;

  always_comb begin
    for (int pos = 0; pos < SPC; pos++) begin
      scl_change[pos] = scl_level_i[pos] ^ scl_before[pos];
      sda_change[pos] = sda_level_i[pos] ^ ((pos == 0) ? sda_last_i : sda_level_i[(pos+SPC-1)%SPC]);
    end
  end

  `LVT_ASSERT(I2cLanesFit, enable_i && valid_i |-> !overflow)
  `LVT_ASSERT(I2cOneMarkerPerSample, enable_i && valid_i |-> (condition & take) == '0)
  `LVT_ASSERT(I2cEdgesMatchLevels,
              enable_i && valid_i |-> scl_edge_i == scl_change && sda_edge_i == sda_change)
  `LVT_ASSERT(I2cFloorInRange, state_q.floor < FloorW'(DecisionFloor))

endmodule
