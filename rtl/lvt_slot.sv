// One decoder slot: bit recovery, both decoders and the field-event register.
module lvt_slot
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                                     clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     enable_i,   // for the word on level_i
    input  logic                                     restart_i,  // for the word on level_i
    input  slot_cfg_t                                cfg_i,
    input  word_tag_t                                tag_i,
    input  logic       [      NumLines-1:0][SPC-1:0] level_i,
    input  logic       [      NumLines-1:0][SPC-1:0] edge_i,
    // Self-test
    input  logic                                     line_override_i,  // static in a session
    input  logic       [      NumLines-1:0][SPC-1:0] test_level_i,
    input  logic       [      NumLines-1:0][SPC-1:0] test_edge_i,
    input  fe_mode_e                                 fe_mode_i,
    input  logic                                     fe_step_i,
    input  fe_lane_t   [DECISION_LANES-1:0]          fe_gen_lane_i,
    input  fe_marker_t [    NumMarkers-1:0]          fe_gen_marker_i,
    output logic                                     fe_serial_o,
    output word_tag_t                                fe_tag_o,
    output fe_lane_t   [DECISION_LANES-1:0]          fe_lane_o,
    output fe_marker_t [    NumMarkers-1:0]          fe_marker_o
);

  `include "lvt_assert.svh"

  // LINE OVERRIDE
  logic [NumLines-1:0][SPC-1:0] level;
  logic [NumLines-1:0][SPC-1:0] line_edge;

  assign level     = line_override_i ? test_level_i : level_i;
  assign line_edge = line_override_i ? test_edge_i : edge_i;

  // BIT RECOVERY
  word_tag_t                      bit_tag;
  decision_t [DECISION_LANES-1:0] decision;
  marker_t   [    NumMarkers-1:0] marker;

  lvt_bitrec #(
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_bitrec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (enable_i),
      .restart_i (restart_i),
      .cfg_i     (cfg_i),
      .tag_i     (tag_i),
      .level_i   (level),
      .edge_i    (line_edge),
      .tag_o     (bit_tag),
      .decision_o(decision),
      .marker_o  (marker)
  );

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

  // DECODERS
  logic                            sync_proto;
  logic                            async_proto;
  logic                            sync_enable;
  logic                            async_enable;
  fe_lane_t   [DECISION_LANES-1:0] sync_lane;
  fe_marker_t [    NumMarkers-1:0] sync_marker;
  fe_lane_t   [DECISION_LANES-1:0] async_lane;
  fe_marker_t [    NumMarkers-1:0] async_marker;

  assign sync_proto   = cfg_i.proto inside {PROTO_SPI, PROTO_I2C};
  assign async_proto  = cfg_i.proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN};
  assign sync_enable  = decoder_enable && sync_proto;
  assign async_enable = decoder_enable && async_proto;

  lvt_dec_async #(
      .DECISION_LANES(DECISION_LANES)
  ) u_dec_async (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (async_enable),
      .restart_i (decoder_restart && async_proto),
      .cfg_i     (cfg_i),
      .tag_i     (bit_tag),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (async_lane),
      .marker_o  (async_marker)
  );

  lvt_dec_sync #(
      .DECISION_LANES(DECISION_LANES)
  ) u_dec_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (sync_enable),
      .restart_i (decoder_restart && sync_proto),
      .cfg_i     (cfg_i),
      .tag_i     (bit_tag),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (sync_lane),
      .marker_o  (sync_marker)
  );

  // DECODER SELECT
  fe_lane_t   [DECISION_LANES-1:0] lane;
  fe_marker_t [    NumMarkers-1:0] fe_marker;

  always_comb begin
    lane      = '0;
    fe_marker = '0;
    if (sync_enable) begin
      lane      = sync_lane;
      fe_marker = sync_marker;
    end else if (async_enable) begin
      lane      = async_lane;
      fe_marker = async_marker;
    end
  end

  // FIELD-EVENT REGISTER
  lvt_fe_reg #(
      .DECISION_LANES(DECISION_LANES)
  ) u_fe_reg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tag_i       (bit_tag),
      .lane_i      (lane),
      .marker_i    (fe_marker),
      .mode_i      (fe_mode_i),
      .step_i      (fe_step_i),
      .gen_lane_i  (fe_gen_lane_i),
      .gen_marker_i(fe_gen_marker_i),
      .serial_o    (fe_serial_o),
      .tag_o       (fe_tag_o),
      .lane_o      (fe_lane_o),
      .marker_o    (fe_marker_o)
  );

  // ASSERTIONS
  `LVT_ASSERT(OneDecoder_A, !(sync_enable && async_enable))
  `LVT_ASSERT(IdleQuiet_A, !decoder_enable |-> lane == '0 && fe_marker == '0)

endmodule
