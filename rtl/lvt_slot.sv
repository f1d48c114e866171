// One decoder slot: bit recovery, both decoders and the field-event register.
module lvt_slot
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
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

  // SLOT CONTROL
  logic       [      NumLines-1:0][SPC-1:0] level;
  logic       [      NumLines-1:0][SPC-1:0] line_edge;
  logic                                     sync_enable;
  logic                                     sync_restart;
  logic                                     async_enable;
  logic                                     async_restart;
  fe_lane_t   [DECISION_LANES-1:0]          sync_lane;
  fe_marker_t [    NumMarkers-1:0]          sync_marker;
  fe_lane_t   [DECISION_LANES-1:0]          async_lane;
  fe_marker_t [    NumMarkers-1:0]          async_marker;
  fe_lane_t   [DECISION_LANES-1:0]          lane;
  fe_marker_t [    NumMarkers-1:0]          fe_marker;

  lvt_slot_ctrl #(
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .restart_i      (restart_i),
      .proto_i        (cfg_i.proto),
      .level_i        (level_i),
      .edge_i         (edge_i),
      .line_override_i(line_override_i),
      .test_level_i   (test_level_i),
      .test_edge_i    (test_edge_i),
      .level_o        (level),
      .edge_o         (line_edge),
      .sync_enable_o  (sync_enable),
      .sync_restart_o (sync_restart),
      .async_enable_o (async_enable),
      .async_restart_o(async_restart),
      .sync_lane_i    (sync_lane),
      .sync_marker_i  (sync_marker),
      .async_lane_i   (async_lane),
      .async_marker_i (async_marker),
      .lane_o         (lane),
      .marker_o       (fe_marker)
  );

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

  // DECODERS
  lvt_dec_async #(
      .DECISION_LANES(DECISION_LANES)
  ) u_dec_async (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (async_enable),
      .restart_i (async_restart),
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
      .restart_i (sync_restart),
      .cfg_i     (cfg_i),
      .tag_i     (bit_tag),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (sync_lane),
      .marker_o  (sync_marker)
  );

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

endmodule
