// Per-slot bit recovery turning line samples into bit decisions and line markers.
`include "lvt_assert.svh"

// The assertion macros use rst_ni in disable iff, which Verilator reports as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module lvt_bitrec
  import lvt_pkg::*;
  import lvt_bitrec_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  logic                                    restart_i,
    /* verilator lint_off UNUSEDSIGNAL */  // line channels and protocol options of later stages
    input  slot_cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_tag_t                               tag_i,
    input  logic      [      NumLines-1:0][SPC-1:0] level_i,
    input  logic      [      NumLines-1:0][SPC-1:0] edge_i,
    output word_tag_t                               tag_o,
    output decision_t [DECISION_LANES-1:0]          decision_o,
    output marker_t   [    NumMarkers-1:0]          marker_o
);

  // MODES
  // The mode decode is registered to keep cfg_i out of the bit-timing loop.
  // The configuration only changes at a commit, and the first word of the new
  // epoch reaches this unit clocks later, so no word of that epoch sees the
  // old decode.
  logic async_mode_q, uart_mode_q, lin_mode_q, can_mode_q, spi_mode_q, i2c_mode_q;
  logic [3:0] frame_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uart_mode_q <= 1'b0;
      lin_mode_q <= 1'b0;
      can_mode_q <= 1'b0;
      spi_mode_q <= 1'b0;
      i2c_mode_q <= 1'b0;
      async_mode_q <= 1'b0;
      frame_bits_q <= '0;
    end else begin
      uart_mode_q <= (cfg_i.proto == PROTO_UART);
      lin_mode_q <= (cfg_i.proto == PROTO_LIN);
      can_mode_q <= (cfg_i.proto == PROTO_CAN);
      spi_mode_q <= (cfg_i.proto == PROTO_SPI);
      i2c_mode_q <= (cfg_i.proto == PROTO_I2C);
      async_mode_q <= (cfg_i.proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN});
      // LIN frames are 8N1 whatever the UART fields say
      if (cfg_i.proto == PROTO_LIN) frame_bits_q <= 4'd10;
      else
        frame_bits_q <= 4'd2 + 4'(cfg_i.uart_data_bits) + 4'(cfg_i.uart_parity != PARITY_NONE)
            + 4'(cfg_i.uart_stop2);
    end
  end

  // OLD-EPOCH WORDS
  // Words from a change of the configuration up to the restart word belong to
  // the old epoch but are decoded in the new mode from state left by earlier
  // words. The sequencer drops them, so every check of bit recovery skips
  // them. This logic drives nothing but the assertions.
`ifndef SYNTHESIS
  slot_cfg_t cfg_last_q;
  logic stale_word, stale_word_q, stale_out_q;

  always_comb stale_word = (cfg_i != cfg_last_q) || (stale_word_q && !restart_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_last_q   <= '0;
      stale_word_q <= 1'b0;
      stale_out_q  <= 1'b0;
    end else begin
      cfg_last_q   <= cfg_i;
      stale_word_q <= stale_word;
      stale_out_q  <= stale_word_q;
    end
  end
`endif

  // STAGE 5: WORD, RESTART AND EDGE CANDIDATES
  word_tag_t tag_q;
  logic enable_q, restart_q, restart;
  logic [SPC-1:0] data_level_q, data_edge_q;
  logic [SPC-1:0] clock_level_q, clock_edge_q;
  logic clock_last, data_last;
  logic [SPC-1:0] take_q, assert_q, release_q;
  logic [SPC-1:0] select_active, clock_active, data_fall, hunt_ok;
  logic rising_clock, break_valid;
  logic [PosW-1:0] break_pos;
  marker_t break_marker_q;

  assign restart = restart_i;

  always_comb begin
    rising_clock = (cfg_i.spi_cpol == cfg_i.spi_cpha);
    for (int pos = 0; pos < SPC; pos++) begin
      select_active[pos] = (level_i[LineSelect][pos] == cfg_i.spi_cs_high);
      clock_active[pos]  = edge_i[LineClock][pos] & (level_i[LineClock][pos] == rising_clock);
    end
    data_fall = edge_i[LineData] & ~level_i[LineData];
  end

  lvt_bitrec_line #(
      .SPC(SPC)
  ) u_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word),
`endif
      .enable_i(enable_i && async_mode_q),
      .valid_i(tag_i.valid),
      .restart_i(restart),
      .idle_wait_i(uart_mode_q),
      .level_i(level_i[LineData]),
      .edge_i(edge_i[LineData]),
      .period_i(cfg_i.period),
      .frame_bits_i(frame_bits_q),
      .hunt_ok_o(hunt_ok),
      .break_valid_o(break_valid),
      .break_pos_o(break_pos)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      enable_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      tag_q <= tag_i;
      enable_q <= enable_i;
      restart_q <= restart;
    end
  end

  // ASYNCHRONOUS TIMING
  // The candidate stage tabulates the steps of the word from its samples, and
  // the loop of the next clock chains them.
  timing_t timing;
  span_t span;
  far_t far;
  origin_t origin;
  logic [IdleW-1:0] idle_need;
  search_entry_t [2*SPC:0] search_table;
  hunt_entry_t [2*SPC:0] hunt_word_table;
  hunt_entry_t [2*SPC-1:0] hunt_table;

  lvt_bitrec_time #(
      .SPC(SPC)
  ) u_time (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .period_i(cfg_i.period),
      .sample_point_i(cfg_i.sample_point),
      .sjw_i(cfg_i.sjw),
      .frame_bits_i(frame_bits_q),
      .timing_o(timing),
      .span_o(span),
      .idle_need_o(idle_need)
  );

  // CAN resynchronizes on falling edges only
  lvt_bitrec_cand #(
      .SPC(SPC)
  ) u_cand (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word),
`endif
      .enable_i(enable_i && async_mode_q),
      .valid_i(tag_i.valid),
      .restart_i(restart),
      .can_i(can_mode_q),
      .level_i(level_i[LineData]),
      .edge_i(edge_i[LineData]),
      .sync_edge_i(can_mode_q ? data_fall : edge_i[LineData]),
      .hunt_edge_i(data_fall & hunt_ok),
      .point_i(timing.point),
      .idle_need_i(idle_need),
      .search_o(search_table),
      .hunt_word_o(hunt_word_table),
      .hunt_o(hunt_table)
  );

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
      break_marker_q <= '{valid: lin_mode_q && tag_i.valid && break_valid, kind: MARK_BREAK_END,
                          pos: break_pos};
    end
  end

  // I2C LINE HISTORY
  // The sample before position 0 is recovered from the front's edge there. It
  // then follows the channel history across idle words and line changes, which
  // a register of our own would miss while the slot is held.
  assign clock_last = clock_level_q[0] ^ clock_edge_q[0];
  assign data_last  = data_level_q[0] ^ data_edge_q[0];

  // DECISIONS AND MARKERS OF EACH MODE
  decision_t [DECISION_LANES-1:0] nco_decision, spi_decision, i2c_decision;
  marker_t [NumMarkers-1:0] spi_marker, i2c_marker, async_marker;

  lvt_bitrec_nco #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_nco (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word_q),
`endif
      .enable_i(enable_q && async_mode_q),
      .valid_i(tag_q.valid),
      .restart_i(restart && enable_i && async_mode_q),
      .can_i(can_mode_q),
      .level_i(data_level_q),
      .search_i(search_table),
      .hunt_word_i(hunt_word_table),
      .hunt_i(hunt_table),
      .timing_i(timing),
      .far_i(far),
      .origin_o(origin),
      .decision_o(nco_decision)
  );

  lvt_bitrec_wide u_wide (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word_q),
`endif
      .enable_i(enable_q && async_mode_q),
      .valid_i(tag_q.valid),
      .origin_i(origin),
      .span_i(span),
      .far_o(far)
  );

  lvt_bitrec_spi #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_spi (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_q && spi_mode_q),
      .valid_i(tag_q.valid),
      .restart_i(restart_q),
      .take_i(take_q),
      .data_i(data_level_q),
      .assert_i(assert_q),
      .release_i(release_q),
      .decision_o(spi_decision),
      .marker_o(spi_marker)
  );

  lvt_bitrec_i2c #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_i2c (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_q && i2c_mode_q),
      .valid_i(tag_q.valid),
      .restart_i(restart_q),
      .scl_level_i(clock_level_q),
      .scl_edge_i(clock_edge_q),
      .sda_level_i(data_level_q),
      .sda_edge_i(data_edge_q),
      .scl_last_i(clock_last),
      .sda_last_i(data_last),
      .decision_o(i2c_decision),
      .marker_o(i2c_marker)
  );

  always_comb begin
    async_marker = '0;
    async_marker[0] = tag_q.valid ? break_marker_q : '0;
  end

  // STAGE 6: OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_o <= '0;
      decision_o <= '0;
      marker_o <= '0;
    end else begin
      tag_o <= tag_q;
      decision_o <= '0;
      marker_o <= '0;
      if (enable_q && async_mode_q) begin
        decision_o <= nco_decision;
        marker_o   <= async_marker;
      end else if (enable_q && spi_mode_q) begin
        decision_o <= spi_decision;
        marker_o   <= spi_marker;
      end else if (enable_q && i2c_mode_q) begin
        decision_o <= i2c_decision;
        marker_o   <= i2c_marker;
      end
    end
  end

  // ASSERTIONS
  // The spacing check counts samples since the last decision across the words
  // of the current epoch and starts afresh at the restart word, because a
  // restart also clears the floor.
`ifndef SYNTHESIS
  logic [7:0] since_last_q, since_last_d, since_base;
  logic restart_out_q;

  always_comb begin
    since_base   = restart_out_q ? 8'hff : since_last_q;
    since_last_d = since_base;
    if (tag_o.valid) begin
      if (since_base < 8'd200) since_last_d = since_base + 8'(SPC);
      for (int lane = 0; lane < DECISION_LANES; lane++) begin
        if (decision_o[lane].valid) since_last_d = 8'(SPC) - 8'(decision_o[lane].pos);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q  <= 8'hff;
      restart_out_q <= 1'b0;
    end else begin
      restart_out_q <= restart_q;
      since_last_q  <= since_last_d;
    end
  end
`endif

  for (genvar lane = 0; lane + 1 < DECISION_LANES; lane++) begin : g_lane_order
    `LVT_ASSERT(LanesSpaced,
                !stale_out_q && decision_o[lane+1].valid |-> decision_o[lane].valid
                    && decision_o[lane+1].pos >= decision_o[lane].pos + PosW'(DecisionFloor))
  end
  for (genvar index = 0; index + 1 < NumMarkers; index++) begin : g_marker_order
    `LVT_ASSERT(MarkersOrdered,
                marker_o[index+1].valid |-> marker_o[index].valid
                    && marker_o[index+1].pos >= marker_o[index].pos)
  end
  `LVT_ASSERT(
      SpacedAcrossWords,
      tag_o.valid && !stale_out_q && decision_o[0].valid |-> since_base >= 8'(DecisionFloor) || since_base + 8'(decision_o[0].pos) >= 8'(DecisionFloor))
  `LVT_ASSERT(BubbleQuiet, !tag_o.valid |-> !decision_o[0].valid && !marker_o[0].valid)

endmodule
