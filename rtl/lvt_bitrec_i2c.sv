// Clock-edge sampler of the I2C mode with START, repeated START and STOP markers.
`include "lvt_assert.svh"

module lvt_bitrec_i2c
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                           clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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

  // LINE STATE BEFORE EACH SAMPLE
  // Each state bit is the last set or clear before the sample, written as a sum
  // of products rather than a chain of 16 steps to keep the logic shallow.
  function automatic logic [SPC:0] state_before(logic [SPC-1:0] set, logic [SPC-1:0] clear,
                                                logic entry_value);
    logic [  SPC:0] result;
    logic [SPC-1:0] later;
    for (int pos = 0; pos <= SPC; pos++) begin
      later = '0;
      for (int index = 0; index < pos; index++) later[index] = 1'b1;
      result[pos] = entry_value & ~|(clear & later);
      for (int index = 0; index < pos; index++) begin
        later[index] = 1'b0;
        result[pos]  = result[pos] | (set[index] & ~|(clear & later));
      end
    end
    return result;
  endfunction

  logic [SPC:0] open_at, captured_at, value_at;
  logic [SPC-1:0] take, take_value, restart_at;

  assign open_at     = state_before(start, stop, entry.open);
  assign captured_at = state_before(rise, fall | condition, entry.captured);
  assign value_at    = state_before(rise & sda_level_i, rise & ~sda_level_i, entry.value);
  assign take        = fall & captured_at[SPC-1:0];
  assign take_value  = value_at[SPC-1:0];
  assign restart_at  = start & open_at[SPC-1:0];

  // KEPT DECISIONS
  // Lanes are one-hot over positions. Each lane takes the first fall at or
  // after the floor left by the lane before it.
  function automatic logic [SPC-1:0] first_one(logic [SPC-1:0] bits);
    logic [SPC-1:0] result;
    logic seen;
    seen = 1'b0;
    for (int pos = 0; pos < SPC; pos++) begin
      result[pos] = bits[pos] & ~seen;
      seen = seen | bits[pos];
    end
    return result;
  endfunction

  function automatic logic [SPC-1:0] from_floor(logic [SPC-1:0] lane);
    logic [SPC-1:0] result;
    logic seen;
    seen = 1'b0;
    for (int pos = 0; pos < SPC; pos++) begin
      if (pos >= DecisionFloor) seen = seen | lane[(pos+SPC-DecisionFloor)%SPC];
      result[pos] = seen;
    end
    return result;
  endfunction

  function automatic logic [PosW-1:0] encode(logic [SPC-1:0] onehot);
    logic [PosW-1:0] result;
    result = '0;
    for (int pos = 0; pos < SPC; pos++) if (onehot[pos]) result = result | PosW'(pos);
    return result;
  endfunction

  logic [DECISION_LANES-1:0][SPC-1:0] lane_at;
  logic [SPC-1:0] allowed, entry_allowed, kept, dropped;
  logic [FloorW-1:0] floor_next;
  logic overflow;
  decision_t [DECISION_LANES-1:0] decision;

  always_comb begin
    for (int pos = 0; pos < SPC; pos++) begin
      entry_allowed[pos] = (pos >= DecisionFloor) || (FloorW'(pos) >= entry.floor);
    end
    allowed = entry_allowed;
    kept = '0;
    decision = '0;
    for (int lane = 0; lane < DECISION_LANES; lane++) begin
      lane_at[lane] = first_one(take & allowed);
      allowed = from_floor(lane_at[lane]);
      kept = kept | lane_at[lane];
      decision[lane].valid = |lane_at[lane];
      decision[lane].value = |(lane_at[lane] & take_value);
      decision[lane].pos = encode(lane_at[lane]);
    end
    overflow = |(take & allowed);
    dropped = take & ~kept;

    // Only a decision in the last five samples reaches into the next word.
    floor_next = '0;
    for (int pos = SPC - DecisionFloor + 1; pos < SPC; pos++) begin
      if (kept[pos]) floor_next = floor_next | FloorW'(pos + DecisionFloor - SPC);
    end
  end

  // NEXT STATE
  always_comb begin
    state_d.open = open_at[SPC];
    state_d.captured = captured_at[SPC];
    state_d.value = value_at[SPC];
    state_d.floor = floor_next;
    if (!valid_i) state_d = entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= '0;
    else if (enable_i) state_q <= state_d;
  end

  // MARKERS
  // A position holds at most one marker, because a condition never shares its
  // sample with an SCL edge and a rate error sits on an SCL fall.
  logic [SPC-1:0] pending, remaining;
  logic [NumMarkers-1:0][SPC-1:0] marker_at;
  marker_t [NumMarkers-1:0] marker;

  always_comb begin
    pending = condition | dropped;
    remaining = pending;
    marker = '0;
    for (int index = 0; index < NumMarkers; index++) begin
      marker_at[index] = first_one(remaining);
      remaining = remaining & ~marker_at[index];
      marker[index].valid = |marker_at[index];
      marker[index].pos = encode(marker_at[index]);
      if (|(marker_at[index] & dropped)) marker[index].kind = MARK_RATE_ERR;
      else if (|(marker_at[index] & stop)) marker[index].kind = MARK_STOP;
      else if (|(marker_at[index] & restart_at)) marker[index].kind = MARK_RESTART;
      else if (|(marker_at[index] & start)) marker[index].kind = MARK_START;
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
  `LVT_ASSERT(
      I2cEdgesMatchLevels,
      enable_i && valid_i && !restart_i |-> scl_edge_i == scl_change && sda_edge_i == sda_change)
  `LVT_ASSERT(I2cFloorInRange, state_q.floor < FloorW'(DecisionFloor))

endmodule
