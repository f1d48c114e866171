// Line override, decoder control and decoder select of one slot.
module lvt_slot_ctrl
  import lvt_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                                     clk_i,
    // The assertions sample rst_ni in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     enable_i,         // for the word on level_i
    input  logic                                     restart_i,        // for the word on level_i
    input  proto_e                                   proto_i,
    // Lines
    input  logic       [      NumLines-1:0][SPC-1:0] level_i,
    input  logic       [      NumLines-1:0][SPC-1:0] edge_i,
    input  logic                                     line_override_i,  // static in a session
    input  logic       [      NumLines-1:0][SPC-1:0] test_level_i,
    input  logic       [      NumLines-1:0][SPC-1:0] test_edge_i,
    output logic       [      NumLines-1:0][SPC-1:0] level_o,
    output logic       [      NumLines-1:0][SPC-1:0] edge_o,
    // Decoders
    output logic                                     sync_enable_o,
    output logic                                     sync_restart_o,
    output logic                                     async_enable_o,
    output logic                                     async_restart_o,
    input  fe_lane_t   [DECISION_LANES-1:0]          sync_lane_i,
    input  fe_marker_t [    NumMarkers-1:0]          sync_marker_i,
    input  fe_lane_t   [DECISION_LANES-1:0]          async_lane_i,
    input  fe_marker_t [    NumMarkers-1:0]          async_marker_i,
    output fe_lane_t   [DECISION_LANES-1:0]          lane_o,
    output fe_marker_t [    NumMarkers-1:0]          marker_o
);

  `include "lvt_assert.svh"

  // LINE OVERRIDE
  assign level_o = line_override_i ? test_level_i : level_i;
  assign edge_o  = line_override_i ? test_edge_i : edge_i;

  // CONTROL AT THE DECODER STAGE
  // Bit recovery holds a word for two clocks, so the decoders take the slot
  // controller's enable and restart two clocks late.
  logic [1:0] enable_pipe_q;
  logic [1:0] restart_pipe_q;
  logic       decoder_enable;
  logic       decoder_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_pipe_q  <= '0;
      restart_pipe_q <= '0;
    end else begin
      enable_pipe_q  <= {enable_pipe_q[0], enable_i};
      restart_pipe_q <= {restart_pipe_q[0], restart_i};
    end
  end

  assign decoder_enable  = enable_pipe_q[1];
  assign decoder_restart = restart_pipe_q[1];

  // DECODER ENABLES
  logic sync_proto;
  logic async_proto;
  logic sync_enable;
  logic async_enable;

  assign sync_proto      = proto_i inside {PROTO_SPI, PROTO_I2C};
  assign async_proto     = proto_i inside {PROTO_UART, PROTO_LIN, PROTO_CAN};
  assign sync_enable     = decoder_enable && sync_proto;
  assign async_enable    = decoder_enable && async_proto;
  assign sync_enable_o   = sync_enable;
  assign async_enable_o  = async_enable;
  assign sync_restart_o  = decoder_restart && sync_proto;
  assign async_restart_o = decoder_restart && async_proto;

  // DECODER SELECT
  always_comb begin
    lane_o   = '0;
    marker_o = '0;
    if (sync_enable) begin
      lane_o   = sync_lane_i;
      marker_o = sync_marker_i;
    end else if (async_enable) begin
      lane_o   = async_lane_i;
      marker_o = async_marker_i;
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(OneDecoder_A, !(sync_enable && async_enable))
  `LVT_ASSERT(IdleQuiet_A, !decoder_enable |-> lane_o == '0 && marker_o == '0)

endmodule
