// Field-event register between a slot's decoders and the comparators.
module lvt_fe_reg
  import lvt_pkg::*;
#(
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                            clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  word_tag_t                       tag_i,
    input  fe_lane_t   [DECISION_LANES-1:0] lane_i,
    input  fe_marker_t [    NumMarkers-1:0] marker_i,
    output word_tag_t                       tag_o,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  word_tag_t                       tag_q;
  fe_lane_t   [DECISION_LANES-1:0] lane_q;
  fe_marker_t [    NumMarkers-1:0] marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      lane_q   <= '0;
      marker_q <= '0;
    end else begin
      tag_q    <= tag_i;
      lane_q   <= lane_i;
      marker_q <= marker_i;
    end
  end

  assign tag_o    = tag_q;
  assign lane_o   = lane_q;
  assign marker_o = marker_q;

  // ASSERTIONS
  logic [DECISION_LANES-1:0] lane_used;
  logic                      two_starts;

  assign two_starts = marker_i[0].valid && marker_i[0].frame_start
                   && marker_i[1].valid && marker_i[1].frame_start;

  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_used
    assign lane_used[i] = lane_i[i].valid || lane_i[i].err_valid;
  end

  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_order
    for (genvar j = i + 1; j < DECISION_LANES; j++) begin : g_later
      `LVT_ASSERT(LaneOrder_A, lane_used[i] && lane_used[j] |-> lane_i[i].pos < lane_i[j].pos)
    end
  end

  `LVT_ASSERT(MarkerPacked_A, marker_i[1].valid |-> marker_i[0].valid)
  `LVT_ASSERT(MarkerOrder_A,
              marker_i[0].valid && marker_i[1].valid |-> marker_i[0].pos <= marker_i[1].pos)

  // Two frame starts can share a word (I2C START and repeated START), never a position.
  `LVT_ASSERT(StartsApart_A, two_starts |-> marker_i[0].pos < marker_i[1].pos)
  `LVT_ASSERT(BubbleEmpty_A, !tag_i.valid |-> lane_used == '0 && !marker_i[0].valid)

endmodule
