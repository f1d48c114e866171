// Mode decode, stage 5 line registers and output stage of bit recovery.
`include "lvt_assert.svh"

module lvt_bitrec_ctrl
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                                    clk_i,
    // The assertions sample rst_ni in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    enable_i,
    input  logic                                    restart_i,
    input  word_tag_t                               tag_i,
    input  logic      [      NumLines-1:0][SPC-1:0] level_i,
    input  logic      [      NumLines-1:0][SPC-1:0] edge_i,
    // Configuration fields
    input  proto_e                                  proto_i,
    input  logic      [               3:0]          uart_data_bits_i,
    input  parity_e                                 uart_parity_i,
    input  logic                                    uart_stop2_i,
    input  logic                                    spi_cpol_i,
    input  logic                                    spi_cpha_i,
    input  logic                                    spi_cs_high_i,
    // Asynchronous path at stage 4
    output logic                                    async_enable_o,
    output logic                                    uart_o,
    output logic                                    can_o,
    output logic      [               3:0]          frame_bits_o,
    input  logic      [           SPC-1:0]          hunt_ok_i,
    input  logic                                    break_valid_i,
    input  logic      [          PosW-1:0]          break_pos_i,
    output logic      [           SPC-1:0]          sync_edge_o,
    output logic      [           SPC-1:0]          hunt_edge_o,
    output logic                                    nco_restart_o,
    // Stage 5
    output logic                                    valid_o,
    output logic                                    restart_o,
    output logic                                    nco_enable_o,
    output logic                                    spi_enable_o,
    output logic                                    i2c_enable_o,
    output logic      [           SPC-1:0]          data_level_o,
    output logic      [           SPC-1:0]          data_edge_o,
    output logic      [           SPC-1:0]          clock_level_o,
    output logic      [           SPC-1:0]          clock_edge_o,
    output logic                                    data_last_o,
    output logic                                    clock_last_o,
    output logic      [           SPC-1:0]          take_o,            // clock edge, select active
    output logic      [           SPC-1:0]          assert_o,          // select asserted
    output logic      [           SPC-1:0]          release_o,         // select released
    // Decisions and markers of each mode
    input  decision_t [DECISION_LANES-1:0]          nco_decision_i,    // registered
    input  decision_t [DECISION_LANES-1:0]          spi_decision_i,
    input  marker_t   [    NumMarkers-1:0]          spi_marker_i,
    input  decision_t [DECISION_LANES-1:0]          i2c_decision_i,
    input  marker_t   [    NumMarkers-1:0]          i2c_marker_i,
    // Stage 6
    output word_tag_t                               tag_o,
    output decision_t [DECISION_LANES-1:0]          decision_o,
    output marker_t   [    NumMarkers-1:0]          marker_o
);

  // MODES
  // The mode decode is registered to keep the configuration out of the
  // bit-timing loop. The configuration only changes at a commit, and the first
  // word of the new epoch reaches bit recovery clocks later, so no word of
  // that epoch sees the old decode.
  logic async_mode_q, uart_mode_q, lin_mode_q, can_mode_q, spi_mode_q, i2c_mode_q;
  logic [3:0] frame_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uart_mode_q  <= 1'b0;
      lin_mode_q   <= 1'b0;
      can_mode_q   <= 1'b0;
      spi_mode_q   <= 1'b0;
      i2c_mode_q   <= 1'b0;
      async_mode_q <= 1'b0;
      frame_bits_q <= '0;
    end else begin
      uart_mode_q  <= (proto_i == PROTO_UART);
      lin_mode_q   <= (proto_i == PROTO_LIN);
      can_mode_q   <= (proto_i == PROTO_CAN);
      spi_mode_q   <= (proto_i == PROTO_SPI);
      i2c_mode_q   <= (proto_i == PROTO_I2C);
      async_mode_q <= (proto_i inside {PROTO_UART, PROTO_LIN, PROTO_CAN});
      // LIN frames are 8N1 whatever the UART fields say
      if (proto_i == PROTO_LIN) frame_bits_q <= 4'd10;
      else
        frame_bits_q <= 4'd2 + 4'(uart_data_bits_i) + 4'(uart_parity_i != PARITY_NONE)
            + 4'(uart_stop2_i);
    end
  end

  assign uart_o = uart_mode_q;
  assign can_o = can_mode_q;
  assign frame_bits_o = frame_bits_q;

  // STAGE 4: ASYNCHRONOUS PATH
  // CAN resynchronizes on falling edges only
  logic [SPC-1:0] data_fall;

  assign data_fall = edge_i[LineData] & ~level_i[LineData];
  assign async_enable_o = enable_i && async_mode_q;
  assign nco_restart_o = restart_i && enable_i && async_mode_q;
  assign sync_edge_o = can_mode_q ? data_fall : edge_i[LineData];
  assign hunt_edge_o = data_fall & hunt_ok_i;

  // STAGE 5: WORD, RESTART AND LINES
  word_tag_t tag_q;
  logic enable_q, restart_q;
  logic [SPC-1:0] data_level_q, data_edge_q;
  logic [SPC-1:0] clock_level_q, clock_edge_q;
  logic [SPC-1:0] take_q, assert_q, release_q;
  logic [SPC-1:0] select_active, clock_active;
  logic rising_clock;
  marker_t break_marker_q;

  always_comb begin
    rising_clock = (spi_cpol_i == spi_cpha_i);
    for (int pos = 0; pos < SPC; pos++) begin
      select_active[pos] = (level_i[LineSelect][pos] == spi_cs_high_i);
      clock_active[pos]  = edge_i[LineClock][pos] & (level_i[LineClock][pos] == rising_clock);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      enable_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      tag_q <= tag_i;
      enable_q <= enable_i;
      restart_q <= restart_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_level_q <= '0;
      data_edge_q <= '0;
      clock_level_q <= '0;
      clock_edge_q <= '0;
      take_q <= '0;
      assert_q <= '0;
      release_q <= '0;
      break_marker_q <= '0;
    end else if (enable_i) begin
      data_level_q <= level_i[LineData];
      data_edge_q <= edge_i[LineData];
      clock_level_q <= level_i[LineClock];
      clock_edge_q <= edge_i[LineClock];
      take_q <= clock_active & select_active;
      assert_q <= edge_i[LineSelect] & select_active;
      release_q <= edge_i[LineSelect] & ~select_active;
      break_marker_q <= '{
          valid: lin_mode_q && tag_i.valid && break_valid_i,
          kind: MARK_BREAK_END,
          pos: break_pos_i
      };
    end
  end

  assign valid_o = tag_q.valid;
  assign restart_o = restart_q;
  assign nco_enable_o = enable_q && async_mode_q;
  assign spi_enable_o = enable_q && spi_mode_q;
  assign i2c_enable_o = enable_q && i2c_mode_q;
  assign data_level_o = data_level_q;
  assign data_edge_o = data_edge_q;
  assign clock_level_o = clock_level_q;
  assign clock_edge_o = clock_edge_q;
  assign take_o = take_q;
  assign assert_o = assert_q;
  assign release_o = release_q;

  // I2C LINE HISTORY
  // The sample before position 0 is recovered from the front's edge there. It
  // then follows the channel history across idle words and line changes, which
  // a register of our own would miss while the slot is held.
  assign clock_last_o = clock_level_q[0] ^ clock_edge_q[0];
  assign data_last_o = data_level_q[0] ^ data_edge_q[0];

  // STAGE 6: OUTPUT REGISTER
  marker_t [NumMarkers-1:0] async_marker;

  always_comb begin
    async_marker = '0;
    async_marker[0] = tag_q.valid ? break_marker_q : '0;
  end

  // The loop registers its own decisions, zero in a word of another mode, so
  // that its path ends at its own flops. They join the others after the
  // register.
  decision_t [DECISION_LANES-1:0] sync_decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_o <= '0;
      sync_decision_q <= '0;
      marker_o <= '0;
    end else begin
      tag_o <= tag_q;
      sync_decision_q <= '0;
      marker_o <= '0;
      if (enable_q && async_mode_q) begin
        marker_o <= async_marker;
      end else if (enable_q && spi_mode_q) begin
        sync_decision_q <= spi_decision_i;
        marker_o <= spi_marker_i;
      end else if (enable_q && i2c_mode_q) begin
        sync_decision_q <= i2c_decision_i;
        marker_o <= i2c_marker_i;
      end
    end
  end

  assign decision_o = sync_decision_q | nco_decision_i;

  // ASSERTIONS
  `LVT_ASSERT(OneMode, $onehot0({uart_mode_q, lin_mode_q, can_mode_q, spi_mode_q, i2c_mode_q}))
  `LVT_ASSERT(AsyncModes, async_mode_q == (uart_mode_q || lin_mode_q || can_mode_q))

endmodule
