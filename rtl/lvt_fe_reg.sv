// Field-event register between a slot's decoders and the comparators.
module lvt_fe_reg
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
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
    input  fe_mode_e                        mode_i,        // self-test mode, static in a session
    input  logic                            step_i,        // session word on the inputs
    input  fe_lane_t   [DECISION_LANES-1:0] gen_lane_i,    // generator word
    input  fe_marker_t [    NumMarkers-1:0] gen_marker_i,
    output logic                            serial_o,      // signature bit, most significant first
    output word_tag_t                       tag_o,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned LaneW = $bits(fe_lane_t);
  localparam int unsigned MarkerW = $bits(fe_marker_t);
  localparam int unsigned FeWordW = LaneW * DECISION_LANES + MarkerW * NumMarkers;

  typedef struct packed {
    fe_marker_t [NumMarkers-1:0]   marker;
    fe_lane_t [DECISION_LANES-1:0] lane;
  } fe_word_t;

  word_tag_t                       tag_q;
  fe_lane_t   [DECISION_LANES-1:0] lane_q;
  fe_marker_t [    NumMarkers-1:0] marker_q;

  // MISR INPUT
  // Parts that a lane or marker does not carry are cleared, so only what the
  // decoders report reaches the signature.
  fe_word_t                        misr_in;
  logic       [       FeWordW-1:0] misr_state;
  logic       [       FeWordW-1:0] misr_next;

  always_comb begin
    misr_in.lane   = lane_i;
    misr_in.marker = marker_i;
    for (int unsigned i = 0; i < DECISION_LANES; i++) begin
      if (!lane_i[i].valid) begin
        misr_in.lane[i].field      = FIELD_NONE;
        misr_in.lane[i].occurrence = '0;
        misr_in.lane[i].value      = 1'b0;
        misr_in.lane[i].weight     = '0;
        misr_in.lane[i].width_m1   = '0;
        misr_in.lane[i].first      = 1'b0;
        misr_in.lane[i].last       = 1'b0;
        misr_in.lane[i].msb_first  = 1'b0;
      end
      if (!lane_i[i].err_valid) begin
        misr_in.lane[i].err_field = FIELD_NONE;
      end
      if (!lane_i[i].valid && !lane_i[i].err_valid) begin
        misr_in.lane[i].pos = '0;
      end
    end
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      if (!marker_i[m].valid) begin
        misr_in.marker[m] = '0;
      end
    end
  end

  assign misr_state = {marker_q, lane_q};
  assign misr_next  = {misr_state[FeWordW-2:0], 1'b0}
                    ^ (misr_state[FeWordW-1] ? FeWordW'(MisrTaps) : '0) ^ FeWordW'(misr_in);

  // REGISTER
  // The tag passes in every mode, so the pipeline keeps its timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      lane_q   <= '0;
      marker_q <= '0;
    end else begin
      tag_q <= tag_i;
      unique case (mode_i)
        FE_GEN: begin
          lane_q   <= gen_lane_i;
          marker_q <= gen_marker_i;
        end
        FE_MISR: begin
          if (step_i) begin
            {marker_q, lane_q} <= misr_next;
          end
        end
        FE_SHIFT: begin
          {marker_q, lane_q} <= {misr_state[FeWordW-2:0], 1'b0};
        end
        default: begin
          lane_q   <= lane_i;
          marker_q <= marker_i;
        end
      endcase
    end
  end

  assign serial_o = misr_state[FeWordW-1];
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
  `LVT_ASSERT(StepOnWord_A, step_i && mode_i inside {FE_GEN, FE_MISR} |-> tag_i.valid)
  `LVT_ASSERT(GenQuietOff_A, !step_i |-> gen_lane_i == '0 && gen_marker_i == '0)

endmodule
