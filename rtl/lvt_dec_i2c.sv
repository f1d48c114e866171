// I2C field decoder of one slot: 7- and 10-bit addresses, data bytes and acknowledges.
module lvt_dec_i2c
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
    // The start-of-frame flag has no meaning in I2C.
    /* verilator lint_off UNUSEDSIGNAL */
    input  decision_t  [DECISION_LANES-1:0] decision_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  marker_t    [    NumMarkers-1:0] marker_i,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned GroupW = $clog2(DECISION_LANES + 1);
  localparam logic [4:0] TenBitPrefix = 5'b11110;
  localparam logic [3:0] AckBit = 4'd8;

  typedef enum logic [1:0] {
    I2cClosed,
    I2cAddress,   // first address byte
    I2cAddress2,  // second byte of a 10-bit write address
    I2cData
  } i2c_phase_e;

  typedef struct packed {
    logic            synced;     // a START seen since the restart
    i2c_phase_e      phase;
    logic [3:0]      bit_index;  // 0 to 7 byte bits, 8 acknowledge
    logic [4:0]      prefix;     // first five address bits
    logic            ten_bit;
    logic            read;
    logic [OccW-1:0] data_byte;  // data byte index, saturating
    logic [OccW-1:0] ack_count;  // acknowledges so far, saturating
  } i2c_state_t;

  i2c_state_t state_d;
  i2c_state_t state_q;

  function automatic fe_lane_t field_bit(field_id_e id, logic value, logic [WeightW-1:0] weight,
                                         logic [WeightW-1:0] width_m1, logic first, logic last,
                                         logic [PosW-1:0] pos);
    fe_lane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.field = id;
    lane.value = value;
    lane.weight = weight;
    lane.width_m1 = width_m1;
    lane.first = first;
    lane.last = last;
    lane.msb_first = 1'b1;
    lane.pos = pos;
    return lane;
  endfunction

  // MARKER GROUPS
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

  // STEPS IN POSITION ORDER
  fe_marker_t [NumMarkers-1:0] event_marker;

  always_comb begin
    i2c_state_t            state;
    logic                  value;
    logic       [     3:0] index;
    logic       [PosW-1:0] pos;
    logic                  partial;

    state = restart_i ? '0 : state_q;
    partial = 1'b0;
    lane_o = '0;
    event_marker = '0;

    for (int k = 0; k <= DECISION_LANES; k++) begin
      // Markers of group k
      for (int m = 0; m < NumMarkers; m++) begin
        if (enable_i && marker_i[m].valid && group[m] == GroupW'(k)) begin
          event_marker[m].pos = marker_i[m].pos;
          unique case (marker_i[m].kind)
            MARK_START, MARK_RESTART: begin
              // The name follows the decoder's own transfer, which a bit-rate error has
              // closed even where the bus still counts the next START as repeated.
              event_marker[m].valid = 1'b1;
              event_marker[m].frame_start = 1'b1;
              event_marker[m].field = state.phase == I2cClosed ? I2C_START : I2C_RESTART;
              state = '0;
              state.synced = 1'b1;
              state.phase = I2cAddress;
            end
            MARK_STOP: begin
              // A 10-bit address ends at A0, or at a read bit, so it stays open through
              // the read bit and, for a write, through the second address byte.
              unique case (state.phase)
                I2cAddress:
                partial = state.bit_index == '0 ? 1'b0
                        : state.bit_index < 4'd7 ? 1'b1
                        : state.bit_index == 4'd7 ? state.ten_bit
                        : state.ten_bit && !state.read;
                I2cAddress2: partial = state.bit_index != AckBit;
                I2cData: partial = state.bit_index != '0 && state.bit_index != AckBit;
                default: partial = 1'b0;
              endcase
              event_marker[m].valid = state.synced;
              event_marker[m].abort = partial;
              event_marker[m].field = I2C_STOP;
              state.phase = I2cClosed;
              state.bit_index = '0;
            end
            MARK_RATE_ERR: begin
              event_marker[m].valid = state.synced;
              event_marker[m].abort = 1'b1;
              event_marker[m].field = BITRATE_ERR;
              state.phase = I2cClosed;
              state.bit_index = '0;
            end
            default: ;
          endcase
        end
      end

      // Decision k
      value = 1'b0;
      pos   = '0;
      index = state.bit_index;
      if (k < DECISION_LANES) begin
        value = decision_i[k].value;
        pos   = decision_i[k].pos;
        if (enable_i && decision_i[k].valid) begin
          lane_o[k].pos = pos;
          if (state.phase != I2cClosed && index == AckBit) begin
            lane_o[k] = field_bit(I2C_ACK, value, '0, '0, 1'b1, 1'b1, pos);
            lane_o[k].occurrence = state.ack_count;
            state.ack_count = state.ack_count + OccW'(state.ack_count != '1);
            state.bit_index = '0;
            if (state.phase == I2cAddress) begin
              state.phase = state.ten_bit && !state.read ? I2cAddress2 : I2cData;
            end else if (state.phase == I2cAddress2) begin
              state.phase = I2cData;
            end else begin
              state.data_byte = state.data_byte + OccW'(state.data_byte != '1);
            end
          end else if (state.phase == I2cAddress && index == 4'd7) begin
            lane_o[k] = field_bit(I2C_RW, value, '0, '0, 1'b1, 1'b1, pos);
            state.read = value;
            state.bit_index = AckBit;
          end else if (state.phase == I2cAddress) begin
            // Bits 0 to 4 carry 7-bit weights, since only the fifth bit shows a 10-bit prefix.
            state.prefix = {state.prefix[3:0], value};
            if (index == 4'd4) begin
              state.ten_bit = state.prefix == TenBitPrefix;
            end
            if (state.ten_bit && index >= 4'd5) begin
              lane_o[k] =
                  field_bit(I2C_ADDR, value, 5'd14 - WeightW'(index), 5'd9, 1'b0, 1'b0, pos);
            end else begin
              lane_o[k] = field_bit(I2C_ADDR, value, 5'd6 - WeightW'(index), 5'd6, index == '0,
                                    index == 4'd6, pos);
            end
            state.bit_index = state.bit_index + 1'b1;
          end else if (state.phase == I2cAddress2) begin
            lane_o[k] =
                field_bit(I2C_ADDR, value, 5'd7 - WeightW'(index), 5'd9, 1'b0, index == 4'd7, pos);
            state.bit_index = state.bit_index + 1'b1;
          end else if (state.phase == I2cData) begin
            lane_o[k] = field_bit(I2C_DATA, value, 5'd7 - WeightW'(index), 5'd7, index == '0,
                                  index == 4'd7, pos);
            lane_o[k].occurrence = state.data_byte;
            state.bit_index = state.bit_index + 1'b1;
          end
        end
      end
    end

    state_d = state;
  end

  // MARKER PACKING
  always_comb begin
    marker_o = event_marker;
    if (!event_marker[0].valid) begin
      marker_o[0] = event_marker[1];
      marker_o[1] = '0;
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
  logic [NumMarkers-1:0] start_at;

  assign open_at_entry = state_q.phase != I2cClosed && !restart_i;
  for (genvar m = 0; m < NumMarkers; m++) begin : g_start
    assign start_at[m] = event_marker[m].valid && event_marker[m].frame_start;
  end

  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_lane_check
    `LVT_ASSERT(BitNeedsFrame_A,
                lane_o[i].valid |-> open_at_entry
                || (start_at[0] && event_marker[0].pos <= lane_o[i].pos)
                || (start_at[1] && event_marker[1].pos <= lane_o[i].pos))
  end

  // A START and a repeated START can share a word, but never a sample.
  `LVT_ASSERT(StartsOrdered_A,
              start_at[0] && start_at[1] |-> event_marker[0].pos < event_marker[1].pos)
  `LVT_ASSERT(BitIndexRange_A, state_q.bit_index <= AckBit)
  `LVT_ASSERT(OpenNeedsSync_A, state_q.phase != I2cClosed |-> state_q.synced)

endmodule
