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

  // MODES, LINE STAGES AND OUTPUT REGISTER
  logic async_enable, uart_mode, can_mode;
  logic [3:0] frame_bits;
  logic [SPC-1:0] hunt_ok, sync_edge, hunt_edge;
  logic break_valid;
  logic [PosW-1:0] break_pos;
  logic nco_restart;
  logic word_valid, word_restart;
  logic nco_enable, spi_enable, i2c_enable;
  logic [SPC-1:0] data_level, data_edge, clock_level, clock_edge;
  logic data_last, clock_last;
  logic [SPC-1:0] take, select_assert, select_release;
  decision_t [DECISION_LANES-1:0] nco_decision, spi_decision, i2c_decision;
  marker_t [NumMarkers-1:0] spi_marker, i2c_marker;

  lvt_bitrec_ctrl #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .restart_i(restart_i),
      .tag_i(tag_i),
      .level_i(level_i),
      .edge_i(edge_i),
      .proto_i(cfg_i.proto),
      .uart_data_bits_i(cfg_i.uart_data_bits),
      .uart_parity_i(cfg_i.uart_parity),
      .uart_stop2_i(cfg_i.uart_stop2),
      .spi_cpol_i(cfg_i.spi_cpol),
      .spi_cpha_i(cfg_i.spi_cpha),
      .spi_cs_high_i(cfg_i.spi_cs_high),
      .async_enable_o(async_enable),
      .uart_o(uart_mode),
      .can_o(can_mode),
      .frame_bits_o(frame_bits),
      .hunt_ok_i(hunt_ok),
      .break_valid_i(break_valid),
      .break_pos_i(break_pos),
      .sync_edge_o(sync_edge),
      .hunt_edge_o(hunt_edge),
      .nco_restart_o(nco_restart),
      .valid_o(word_valid),
      .restart_o(word_restart),
      .nco_enable_o(nco_enable),
      .spi_enable_o(spi_enable),
      .i2c_enable_o(i2c_enable),
      .data_level_o(data_level),
      .data_edge_o(data_edge),
      .clock_level_o(clock_level),
      .clock_edge_o(clock_edge),
      .data_last_o(data_last),
      .clock_last_o(clock_last),
      .take_o(take),
      .assert_o(select_assert),
      .release_o(select_release),
      .nco_decision_i(nco_decision),
      .spi_decision_i(spi_decision),
      .spi_marker_i(spi_marker),
      .i2c_decision_i(i2c_decision),
      .i2c_marker_i(i2c_marker),
      .tag_o(tag_o),
      .decision_o(decision_o),
      .marker_o(marker_o)
  );

  // LINE EVENTS
  lvt_bitrec_line #(
      .SPC(SPC)
  ) u_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word),
`endif
      .enable_i(async_enable),
      .valid_i(tag_i.valid),
      .restart_i(restart_i),
      .idle_wait_i(uart_mode),
      .level_i(level_i[LineData]),
      .edge_i(edge_i[LineData]),
      .period_i(cfg_i.period),
      .frame_bits_i(frame_bits),
      .hunt_ok_o(hunt_ok),
      .break_valid_o(break_valid),
      .break_pos_o(break_pos)
  );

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
      .frame_bits_i(frame_bits),
      .timing_o(timing),
      .span_o(span),
      .idle_need_o(idle_need)
  );

  lvt_bitrec_cand #(
      .SPC(SPC)
  ) u_cand (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word),
`endif
      .enable_i(async_enable),
      .valid_i(tag_i.valid),
      .restart_i(restart_i),
      .can_i(can_mode),
      .level_i(level_i[LineData]),
      .edge_i(edge_i[LineData]),
      .sync_edge_i(sync_edge),
      .hunt_edge_i(hunt_edge),
      .point_i(timing.point),
      .idle_need_i(idle_need),
      .search_o(search_table),
      .hunt_word_o(hunt_word_table),
      .hunt_o(hunt_table)
  );

  // DECISIONS AND MARKERS OF EACH MODE
  lvt_bitrec_nco #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_nco (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
`ifndef SYNTHESIS
      .stale_i(stale_word_q),
`endif
      .enable_i(nco_enable),
      .valid_i(word_valid),
      .restart_i(nco_restart),
      .can_i(can_mode),
      .level_i(data_level),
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
      .enable_i(nco_enable),
      .valid_i(word_valid),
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
      .enable_i(spi_enable),
      .valid_i(word_valid),
      .restart_i(word_restart),
      .take_i(take),
      .data_i(data_level),
      .assert_i(select_assert),
      .release_i(select_release),
      .decision_o(spi_decision),
      .marker_o(spi_marker)
  );

  lvt_bitrec_i2c #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_i2c (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(i2c_enable),
      .valid_i(word_valid),
      .restart_i(word_restart),
      .scl_level_i(clock_level),
      .scl_edge_i(clock_edge),
      .sda_level_i(data_level),
      .sda_edge_i(data_edge),
      .scl_last_i(clock_last),
      .sda_last_i(data_last),
      .decision_o(i2c_decision),
      .marker_o(i2c_marker)
  );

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
      restart_out_q <= word_restart;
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
