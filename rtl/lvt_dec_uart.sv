// UART field decoder of one slot, stepped once per bit decision.
module lvt_dec_uart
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
    // Each decoder reads only the settings of its own protocol.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  decision_t  [DECISION_LANES-1:0] decision_i,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned IndexW = 4;  // start to last stop bit, at most 12 decisions

  typedef struct packed {
    logic              open;
    logic [IndexW-1:0] index;     // bits decided after the start bit
    logic              parity;    // XOR of the data bits
    logic              all_zero;  // data and parity bits all 0 so far
    logic              reported;  // a low stop bit has reported
  } uart_state_t;

  uart_state_t              state_d;
  uart_state_t              state_q;

  // FRAME LAYOUT
  logic        [IndexW-1:0] data_bits;
  logic                     parity_on;
  logic        [IndexW-1:0] last_index;
  logic                     parity_expect_odd;

  assign data_bits = cfg_i.uart_data_bits;
  assign parity_on = cfg_i.uart_parity != PARITY_NONE;
  assign last_index = data_bits + IndexW'(parity_on) + IndexW'(cfg_i.uart_stop2);
  assign parity_expect_odd = cfg_i.uart_parity == PARITY_ODD;

  // DECISION STEPS
  logic [DECISION_LANES-1:0] frame_start;
  logic [DECISION_LANES-1:0] consumed;  // lanes stepped through this clock

  always_comb begin
    uart_state_t state;
    logic        expected;

    state = restart_i ? '0 : state_q;
    lane_o = '0;
    frame_start = '0;
    expected = 1'b0;
    consumed = '0;

    for (int i = 0; i < DECISION_LANES; i++) begin
      if (enable_i && decision_i[i].valid) begin
        lane_o[i].pos = decision_i[i].pos;
        consumed[i] = 1'b1;

        if (decision_i[i].sof) begin
          frame_start[i] = 1'b1;
          state = '0;
          state.open = 1'b1;
          state.all_zero = 1'b1;
        end else if (state.open) begin
          if (state.index < data_bits) begin
            lane_o[i].valid = 1'b1;
            lane_o[i].field = UART_DATA;
            lane_o[i].value = decision_i[i].value;
            lane_o[i].weight = WeightW'(state.index);
            lane_o[i].width_m1 = WeightW'(data_bits - 1'b1);
            lane_o[i].first = state.index == '0;
            lane_o[i].last = state.index == data_bits - 1'b1;
            state.parity = state.parity ^ decision_i[i].value;
            state.all_zero = state.all_zero & ~decision_i[i].value;
          end else if (parity_on && state.index == data_bits) begin
            unique case (cfg_i.uart_parity)
              PARITY_EVEN, PARITY_ODD: expected = state.parity ^ parity_expect_odd;
              PARITY_MARK: expected = 1'b1;
              default: expected = 1'b0;
            endcase
            lane_o[i].valid = 1'b1;
            lane_o[i].field = UART_PARITY;
            lane_o[i].value = decision_i[i].value;
            lane_o[i].first = 1'b1;
            lane_o[i].last = 1'b1;
            lane_o[i].err_valid = decision_i[i].value != expected;
            lane_o[i].err_field = UART_PARITY_ERR;
            state.all_zero = state.all_zero & ~decision_i[i].value;
          end else begin
            // Stop bit. Only the first low one reports, and the frame ends at the last.
            if (!decision_i[i].value && !state.reported) begin
              lane_o[i].err_valid = 1'b1;
              lane_o[i].err_field = state.all_zero ? UART_BREAK : UART_FRAME_ERR;
              state.reported = 1'b1;
            end
            if (state.index >= last_index) begin
              state.open = 1'b0;
            end
          end
          state.index = state.index + 1'b1;
        end
      end
    end

    state_d = state;
  end

  // FRAME START MARKERS
  always_comb begin
    marker_o = '0;
    for (int i = DECISION_LANES - 1; i >= 0; i--) begin
      if (frame_start[i]) begin
        marker_o[1] = marker_o[0];
        marker_o[0].valid = 1'b1;
        marker_o[0].frame_start = 1'b1;
        marker_o[0].field = FIELD_NONE;
        marker_o[0].pos = decision_i[i].pos;
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (enable_i || restart_i) begin
      state_q <= state_d;
    end
  end

  // ASSERTIONS
  logic open_at_entry;
  assign open_at_entry = state_q.open && !restart_i;

  `LVT_ASSERT(BitNeedsFrame0_A, lane_o[0].valid |-> open_at_entry)
  for (genvar i = 1; i < DECISION_LANES; i++) begin : g_lane_check
    `LVT_ASSERT(BitNeedsFrame_A, lane_o[i].valid |-> open_at_entry || |frame_start[i-1:0])
  end

  `LVT_ASSERT(OneFrameStart_A, $countones(frame_start) <= 1)
  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_consumed
    `LVT_ASSERT(LaneConsumed_A, enable_i && decision_i[i].valid |-> consumed[i])
  end
  `LVT_ASSERT(IndexInFrame_A, state_q.open |-> state_q.index <= IndexW'(11))

endmodule
