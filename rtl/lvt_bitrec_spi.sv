// Clock-edge sampler of the SPI mode with chip-select markers and the decision floor.
`include "lvt_assert.svh"

module lvt_bitrec_spi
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
    input  logic      [           SPC-1:0] take_i,      // active clock edge with select active
    input  logic      [           SPC-1:0] data_i,
    input  logic      [           SPC-1:0] assert_i,    // select became active
    input  logic      [           SPC-1:0] release_i,   // select became inactive
    output decision_t [DECISION_LANES-1:0] decision_o,
    output marker_t   [    NumMarkers-1:0] marker_o
);

  localparam int unsigned PosBits = $clog2(SPC);
  localparam int unsigned FloorW = 3;
  localparam int unsigned PickW = 2 * SPC;

  // FLOOR STATE
  logic [FloorW-1:0] floor_q, floor_d;  // first allowed position in the next word

  // KEPT DECISIONS
  // Kept edges are at least 6 apart, so one priority pick per lane finds them.
  logic [SPC-1:0] kept, dropped;
  logic [PosW:0] next_free;
  logic overflow;
  logic [$clog2(DECISION_LANES+1)-1:0] lanes_used;
  decision_t [DECISION_LANES-1:0] decision;

  always_comb begin
    kept = '0;
    decision = '0;
    lanes_used = '0;
    next_free = restart_i ? '0 : (PosW + 1)'(floor_q);
    for (int lane = 0; lane < DECISION_LANES; lane++) begin
      for (int pos = SPC - 1; pos >= 0; pos--) begin
        if (take_i[pos] && (PosW + 1)'(pos) >= next_free) begin
          decision[lane].valid = 1'b1;
          decision[lane].value = data_i[pos];
          decision[lane].pos   = PosW'(pos);
        end
      end
      if (decision[lane].valid) begin
        kept[decision[lane].pos[PosBits-1:0]] = 1'b1;
        next_free = (PosW + 1)'(decision[lane].pos) + (PosW + 1)'(DecisionFloor);
        lanes_used = lanes_used + 1'b1;
      end
    end
    dropped  = take_i & ~kept;
    overflow = 1'b0;
    for (int pos = 0; pos < SPC; pos++) begin
      if (take_i[pos] && (PosW + 1)'(pos) >= next_free) overflow = 1'b1;
    end
  end

  always_comb begin
    floor_d = (next_free > (PosW + 1)'(SPC)) ? FloorW'(next_free - (PosW + 1)'(SPC)) : '0;
    if (!valid_i) floor_d = restart_i ? '0 : floor_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) floor_q <= '0;
    else if (enable_i) floor_q <= floor_d;
  end

  // MARKERS
  // Each position offers a select marker ahead of a rate error, and the
  // earliest two of the word are kept.
  logic [PickW-1:0] slot_used;
  logic [PickW-1:0] pending;
  logic picked;
  marker_t [NumMarkers-1:0] marker;

  always_comb begin
    for (int pos = 0; pos < SPC; pos++) begin
      slot_used[2*pos]   = assert_i[pos] | release_i[pos];
      slot_used[2*pos+1] = dropped[pos];
    end
    pending = slot_used;
    marker  = '0;
    for (int index = 0; index < NumMarkers; index++) begin
      picked = 1'b0;
      for (int slot = 0; slot < PickW; slot++) begin
        if (pending[slot] && !picked) begin
          picked = 1'b1;
          pending[slot] = 1'b0;
          marker[index].valid = 1'b1;
          marker[index].pos = PosW'(slot / 2);
          if (slot % 2 == 1) marker[index].kind = MARK_RATE_ERR;
          else if (assert_i[slot/2]) marker[index].kind = MARK_CS_ASSERT;
          else marker[index].kind = MARK_CS_RELEASE;
        end
      end
    end
  end

  assign decision_o = valid_i ? decision : '0;
  assign marker_o   = valid_i ? marker : '0;

  // ASSERTIONS
  `LVT_ASSERT(SpiLanesFit, enable_i && valid_i |-> !overflow)
  `LVT_ASSERT(SpiSelectEdgeOneKind, enable_i && valid_i |-> (assert_i & release_i) == '0)

endmodule
