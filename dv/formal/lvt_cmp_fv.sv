// Formal harness of lvt_cmp.
module lvt_cmp_fv
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 4,
    parameter int unsigned DECISION_LANES = 2,
    parameter int unsigned MAX_WIDTH_M1 = 3
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            restart_i,
    input logic                            valid_i,
    input cmp_cfg_t                        cfg_i,
    input fe_lane_t   [DECISION_LANES-1:0] lane_i,
    input fe_marker_t [    NumMarkers-1:0] marker_i
);

  logic     [SPC-1:0] event_w;
  logic     [SPC-1:0] level_w;

  // INPUT RULES
  // Reset in the first clock and one configuration for the whole run. The slot is idle after
  // reset and enabled from its first restart on, as the slot controller runs it. A restart
  // reaches the comparators some clocks after the configuration that it starts, so none comes
  // in the first two clocks after reset. Every word follows the rules that the property
  // module checks (lanes_ok): a bubble carries nothing, lanes and markers are in position
  // order, lanes of the configured field form whole instances of at most MAX_WIDTH_M1 + 1
  // bits with no other field between their bits, and error and marker ids never name the
  // configured field.
  logic               started_q = 1'b0;
  cmp_cfg_t           cfg_q;
  logic               enabled_q;
  logic               enable;
  logic     [    1:0] age_q;
  logic               lanes_ok;

  assign enable = enabled_q || restart_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q <= cfg_i;
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      age_q <= '0;
    end else begin
      enabled_q <= enable;
      if (age_q != 2'd3) age_q <= age_q + 2'd1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (cfg_i == cfg_q);
    assume (cfg_i.enable);
    assume (cfg_i.field != CAN_ID && cfg_i.field != I2C_ADDR && cfg_i.field != FIELD_NONE);
    assume (lanes_ok);
    if (age_q < 2'd2) assume (!restart_i);
  end

  lvt_cmp #(
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_cmp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable),
      .restart_i(restart_i),
      .valid_i  (valid_i),
      .cfg_i    (cfg_i),
      .lane_i   (lane_i),
      .marker_i (marker_i),
      .event_o  (event_w),
      .level_o  (level_w)
  );

  lvt_cmp_props #(
      .SPC           (SPC),
      .DECISION_LANES(DECISION_LANES),
      .MAX_WIDTH_M1  (MAX_WIDTH_M1)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (enable),
      .restart_i (restart_i),
      .valid_i   (valid_i),
      .cfg_i     (cfg_i),
      .lane_i    (lane_i),
      .marker_i  (marker_i),
      .event_o   (event_w),
      .level_o   (level_w),
      .lanes_ok_o(lanes_ok)
  );

endmodule
