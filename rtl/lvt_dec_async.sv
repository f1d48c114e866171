// Asynchronous protocol decoders of one slot and their output select.
module lvt_dec_async
  import lvt_pkg::*;
#(
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                            clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            enable_i,
    input  logic                            restart_i,
    input  slot_cfg_t                       cfg_i,
    // Only the valid bit is used, because the slot controller gives the restart.
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_tag_t                       tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  decision_t  [DECISION_LANES-1:0] decision_i,
    input  marker_t    [    NumMarkers-1:0] marker_i,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  // RESTART
  logic restart;

  assign restart = restart_i;

  // INPUT GATING
  decision_t [DECISION_LANES-1:0] decision;

  always_comb begin
    decision = decision_i;
    for (int i = 0; i < DECISION_LANES; i++) begin
      decision[i].valid = decision_i[i].valid && tag_i.valid;
    end
  end

  marker_t [NumMarkers-1:0] marker;

  always_comb begin
    marker = marker_i;
    for (int m = 0; m < NumMarkers; m++) begin
      marker[m].valid = marker_i[m].valid && tag_i.valid;
    end
  end

  // UART
  logic                            uart_enable;
  fe_lane_t   [DECISION_LANES-1:0] uart_lane;
  fe_marker_t [    NumMarkers-1:0] uart_marker;

  assign uart_enable = enable_i && cfg_i.proto == PROTO_UART;

  lvt_dec_uart #(
      .DECISION_LANES(DECISION_LANES)
  ) u_uart (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (uart_enable),
      .restart_i (restart),
      .cfg_i     (cfg_i),
      .decision_i(decision),
      .lane_o    (uart_lane),
      .marker_o  (uart_marker)
  );

  // LIN
  logic                            lin_enable;
  fe_lane_t   [DECISION_LANES-1:0] lin_lane;
  fe_marker_t [    NumMarkers-1:0] lin_marker;

  assign lin_enable = enable_i && cfg_i.proto == PROTO_LIN;

  lvt_dec_lin #(
      .DECISION_LANES(DECISION_LANES)
  ) u_lin (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (lin_enable),
      .restart_i (restart),
      .enhanced_i(cfg_i.lin_enhanced),
      .decision_i(decision),
      .marker_i  (marker),
      .lane_o    (lin_lane),
      .marker_o  (lin_marker)
  );

  // CAN
  logic                            can_enable;
  fe_lane_t   [DECISION_LANES-1:0] can_lane;
  fe_marker_t [    NumMarkers-1:0] can_marker;

  assign can_enable = enable_i && cfg_i.proto == PROTO_CAN;

  lvt_dec_can #(
      .DECISION_LANES(DECISION_LANES)
  ) u_can (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (can_enable),
      .restart_i (restart),
      .decision_i(decision),
      .lane_o    (can_lane),
      .marker_o  (can_marker)
  );

  // OUTPUT SELECT
  always_comb begin
    lane_o   = '0;
    marker_o = '0;
    unique case (cfg_i.proto)
      PROTO_UART: begin
        lane_o   = uart_lane;
        marker_o = uart_marker;
      end
      PROTO_LIN: begin
        lane_o   = lin_lane;
        marker_o = lin_marker;
      end
      PROTO_CAN: begin
        lane_o   = can_lane;
        marker_o = can_marker;
      end
      default: ;
    endcase
  end

  // ASSERTIONS
  `LVT_ASSERT(BubbleQuiet_A, !tag_i.valid |-> lane_o == '0 && marker_o == '0)
  `LVT_ASSERT(MarkerOrder_A,
              marker_o[1].valid |-> marker_o[0].valid && marker_o[0].pos <= marker_o[1].pos)

endmodule
