// Synchronous protocol decoders of one slot (SPI and I2C) and their output select.
module lvt_dec_sync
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

  localparam int unsigned GroupW = $clog2(DECISION_LANES + 1);

  typedef struct packed {
    logic               synced;     // a CS assert seen since the restart
    logic               open;       // bits are taken
    logic [OccW-1:0]    word;       // word index, saturating
    logic [WeightW-1:0] bit_count;  // bits of the current word
  } spi_state_t;

  spi_state_t              state_d;
  spi_state_t              state_q;

  // RESTART
  logic                    restart;
  logic                    active;
  logic                    spi_on;

  assign restart = restart_i;
  assign spi_on  = cfg_i.proto == PROTO_SPI;
  assign active  = enable_i && spi_on && tag_i.valid;

  // WORD LAYOUT
  logic [WeightW-1:0] width_m1;

  assign width_m1 = WeightW'(cfg_i.spi_word_bits - 1'b1);

  // MARKER GROUPS
  // A marker is applied before the first decision at or after its position,
  // so its group is the count of decisions strictly before it.
  logic [NumMarkers-1:0][GroupW-1:0] group;

  always_comb begin
    for (int m = 0; m < NumMarkers; m++) begin
      group[m] = '0;
      for (int i = 0; i < DECISION_LANES; i++) begin
        if (decision_i[i].valid && decision_i[i].pos < marker_i[m].pos) begin
          group[m] = group[m] + 1'b1;
        end
      end
    end
  end

  // SPI STEPS IN POSITION ORDER
  fe_lane_t   [DECISION_LANES-1:0] spi_lane;
  fe_marker_t [    NumMarkers-1:0] spi_marker;
  fe_marker_t [    NumMarkers-1:0] event_marker;

  always_comb begin
    spi_state_t state;

    state = restart ? '0 : state_q;
    spi_lane = '0;
    event_marker = '0;

    for (int k = 0; k <= DECISION_LANES; k++) begin
      // Markers of group k
      for (int m = 0; m < NumMarkers; m++) begin
        if (active && marker_i[m].valid && group[m] == GroupW'(k)) begin
          event_marker[m].pos   = marker_i[m].pos;
          event_marker[m].field = FIELD_NONE;
          unique case (marker_i[m].kind)
            MARK_CS_ASSERT: begin
              event_marker[m].valid = 1'b1;
              event_marker[m].frame_start = 1'b1;
              state = '0;
              state.synced = 1'b1;
              state.open = 1'b1;
            end
            MARK_CS_RELEASE: begin
              if (state.open && state.bit_count != '0) begin
                event_marker[m].valid = 1'b1;
                event_marker[m].abort = 1'b1;
                event_marker[m].field = SPI_CS_ABORT;
              end
              state.open = 1'b0;
              state.bit_count = '0;
            end
            MARK_RATE_ERR: begin
              if (state.synced) begin
                event_marker[m].valid = 1'b1;
                event_marker[m].abort = 1'b1;
                event_marker[m].field = BITRATE_ERR;
              end
              state.open = 1'b0;
              state.bit_count = '0;
            end
            default: ;
          endcase
        end
      end

      // Decision k
      if (k < DECISION_LANES) begin
        if (active && decision_i[k].valid) begin
          spi_lane[k].pos = decision_i[k].pos;
          if (state.open) begin
            spi_lane[k].valid = 1'b1;
            spi_lane[k].field = SPI_WORD;
            spi_lane[k].occurrence = state.word;
            spi_lane[k].value = decision_i[k].value;
            spi_lane[k].weight = cfg_i.spi_msb_first ? width_m1 - state.bit_count : state.bit_count;
            spi_lane[k].width_m1 = width_m1;
            spi_lane[k].first = state.bit_count == '0;
            spi_lane[k].last = state.bit_count == width_m1;
            spi_lane[k].msb_first = cfg_i.spi_msb_first;
            if (state.bit_count == width_m1) begin
              state.bit_count = '0;
              state.word = state.word + OccW'(state.word != '1);
            end else begin
              state.bit_count = state.bit_count + 1'b1;
            end
          end
        end
      end
    end

    state_d = state;
  end

  // MARKER PACKING
  always_comb begin
    spi_marker = event_marker;
    if (!event_marker[0].valid) begin
      spi_marker[0] = event_marker[1];
      spi_marker[1] = '0;
    end
  end

  // I2C
  logic                            i2c_enable;
  decision_t  [DECISION_LANES-1:0] i2c_decision;
  marker_t    [    NumMarkers-1:0] i2c_marker_in;
  fe_lane_t   [DECISION_LANES-1:0] i2c_lane;
  fe_marker_t [    NumMarkers-1:0] i2c_marker;

  assign i2c_enable = enable_i && cfg_i.proto == PROTO_I2C;

  always_comb begin
    i2c_decision  = decision_i;
    i2c_marker_in = marker_i;
    for (int i = 0; i < DECISION_LANES; i++) begin
      i2c_decision[i].valid = decision_i[i].valid && tag_i.valid;
    end
    for (int m = 0; m < NumMarkers; m++) begin
      i2c_marker_in[m].valid = marker_i[m].valid && tag_i.valid;
    end
  end

  lvt_dec_i2c #(
      .DECISION_LANES(DECISION_LANES)
  ) u_i2c (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (i2c_enable),
      .restart_i (restart),
      .decision_i(i2c_decision),
      .marker_i  (i2c_marker_in),
      .lane_o    (i2c_lane),
      .marker_o  (i2c_marker)
  );

  // OUTPUT SELECT
  always_comb begin
    lane_o   = '0;
    marker_o = '0;
    unique case (cfg_i.proto)
      PROTO_SPI: begin
        lane_o   = spi_lane;
        marker_o = spi_marker;
      end
      PROTO_I2C: begin
        lane_o   = i2c_lane;
        marker_o = i2c_marker;
      end
      default: ;
    endcase
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      if (active || restart) begin
        state_q <= state_d;
      end
    end
  end

  // ASSERTIONS
  logic open_at_entry;
  logic [NumMarkers-1:0] start_at;

  assign open_at_entry = state_q.open && !restart;
  for (genvar m = 0; m < NumMarkers; m++) begin : g_start
    assign start_at[m] = event_marker[m].valid && event_marker[m].frame_start;
  end

  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_lane_check
    `LVT_ASSERT(BitNeedsFrame_A,
                spi_lane[i].valid |-> open_at_entry
                                 || (start_at[0] && event_marker[0].pos <= spi_lane[i].pos)
                                 || (start_at[1] && event_marker[1].pos <= spi_lane[i].pos))
  end

  `LVT_ASSERT(OneFrameStart_A, !(start_at[0] && start_at[1]))
  `LVT_ASSERT(OpenNeedsSync_A, state_q.open |-> state_q.synced)
  `LVT_ASSERT(BubbleQuiet_A, !tag_i.valid |-> lane_o == '0 && marker_o == '0)
  `LVT_ASSERT(MarkerOrder_A,
              spi_marker[1].valid |-> spi_marker[0].valid && spi_marker[0].pos <= spi_marker[1].pos)

endmodule
