// CAN 2.0A/B field decoder of one slot with destuffing and CRC-15 check.
module lvt_dec_can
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
    input  decision_t  [DECISION_LANES-1:0] decision_i,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned CrcW = 15;
  localparam logic [CrcW-1:0] CrcPoly = 15'h4599;
  localparam int unsigned CountW = 5;
  localparam int unsigned RunW = 3;
  localparam logic [RunW-1:0] StuffRun = 3'd5;

  typedef enum logic [3:0] {
    CanIdle,
    CanId,
    CanBit12,
    CanIde,
    CanIdExt,
    CanRtrExt,
    CanR1,
    CanR0,
    CanDlc,
    CanData,
    CanCrc,
    CanCrcDelim,
    CanAck,
    CanAckDelim,
    CanEof
  } can_field_e;

  typedef struct packed {
    can_field_e        field;
    logic [CountW-1:0] count;       // bit of the current field
    logic [OccW-1:0]   byte_index;
    logic [3:0]        dlc;
    logic              bit12;       // RTR or SRR, known at IDE
    logic              extended;
    logic              rtr;
    logic [CrcW-1:0]   crc;
    logic              run_value;   // destuffing run
    logic [RunW-1:0]   run_length;
  } can_state_t;

  localparam can_state_t StateIdle = '{field: CanIdle, default: '0};

  can_state_t state_d;
  can_state_t state_q;

  function automatic logic [CrcW-1:0] crc_step(logic [CrcW-1:0] crc, logic value);
    logic feedback;
    feedback = value ^ crc[CrcW-1];
    return {crc[CrcW-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
  endfunction

  function automatic fe_lane_t field_bit(field_id_e id, logic value, logic [CountW-1:0] count,
                                         logic [WeightW-1:0] width_m1, logic [PosW-1:0] pos);
    fe_lane_t lane;
    lane = '0;
    lane.valid = 1'b1;
    lane.field = id;
    lane.value = value;
    lane.weight = width_m1 - WeightW'(count);
    lane.width_m1 = width_m1;
    lane.first = count == '0;
    lane.last = WeightW'(count) == width_m1;
    lane.msb_first = 1'b1;
    lane.pos = pos;
    return lane;
  endfunction

  // DECISION STEPS
  logic [DECISION_LANES-1:0] frame_start;
  logic [DECISION_LANES-1:0] frame_abort;
  logic [DECISION_LANES-1:0] open_before;
  logic [DECISION_LANES-1:0] consumed;  // lanes stepped through this clock

  always_comb begin
    can_state_t       state;
    logic             value;
    logic             stuffed;
    logic             error;
    logic       [3:0] bytes;

    state = restart_i ? StateIdle : state_q;
    lane_o = '0;
    frame_start = '0;
    frame_abort = '0;
    open_before = '0;
    bytes = '0;
    consumed = '0;

    for (int i = 0; i < DECISION_LANES; i++) begin
      value = decision_i[i].value;
      stuffed = 1'b0;
      error = 1'b0;
      open_before[i] = state.field != CanIdle;

      if (enable_i && decision_i[i].valid) begin
        lane_o[i].pos = decision_i[i].pos;
        consumed[i] = 1'b1;

        // Destuffing, from the start of frame to a stuff bit that follows the CRC
        if (state.field inside {[CanId : CanCrc]}
            || (state.field == CanCrcDelim && state.run_length == StuffRun)) begin
          if (state.run_length == StuffRun) begin
            stuffed = 1'b1;
            if (value == state.run_value) begin
              lane_o[i].err_valid = 1'b1;
              lane_o[i].err_field = CAN_STUFF_ERR;
              frame_abort[i] = 1'b1;
              error = 1'b1;
            end
            state.run_length = 1;
          end else if (value == state.run_value) begin
            state.run_length = state.run_length + 1'b1;
          end else begin
            state.run_length = 1;
          end
          state.run_value = value;
        end

        if (state.field inside {[CanId : CanData]} && !stuffed) begin
          state.crc = crc_step(state.crc, value);
        end

        if (!stuffed) begin
          unique case (state.field)
            CanIdle: begin
              // Bit recovery flags the first decision after a hard sync, which
              // needs the idle threshold of recessive time.
              if (!value && decision_i[i].sof) begin
                frame_start[i] = 1'b1;
                lane_o[i] = field_bit(CAN_SOF, value, '0, '0, decision_i[i].pos);
                state.field = CanId;
                state.count = '0;
                state.byte_index = '0;
                state.crc = crc_step('0, value);
                state.run_value = value;
                state.run_length = 1;
              end
            end
            CanId: begin
              // The base bits open the 29-bit instance, and a standard frame ends it at IDE.
              lane_o[i] = field_bit(CAN_ID, value, state.count, 5'd28, decision_i[i].pos);
              lane_o[i].last = 1'b0;
              if (state.count == 5'd10) begin
                state.field = CanBit12;
              end
              state.count = state.count + 1'b1;
            end
            CanBit12: begin
              state.bit12 = value;
              state.field = CanIde;
            end
            CanIde: begin
              lane_o[i] = field_bit(CAN_IDE, value, '0, '0, decision_i[i].pos);
              state.extended = value;
              state.count = '0;
              state.field = value ? CanIdExt : CanR0;
              state.rtr = state.bit12;
            end
            CanIdExt: begin
              lane_o[i] = field_bit(CAN_ID, value, state.count, 5'd28, decision_i[i].pos);
              lane_o[i].weight = 5'd17 - state.count;
              lane_o[i].first = 1'b0;
              lane_o[i].last = state.count == 5'd17;
              state.field = state.count == 5'd17 ? CanRtrExt : CanIdExt;
              state.count = state.count + 1'b1;
            end
            CanRtrExt: begin
              lane_o[i]   = field_bit(CAN_RTR, value, '0, '0, decision_i[i].pos);
              state.rtr   = value;
              state.field = CanR1;
            end
            CanR1: begin
              // Bit 12 of an extended frame is reported here, once IDE has named it SRR.
              lane_o[i]   = field_bit(CAN_SRR, state.bit12, '0, '0, decision_i[i].pos);
              state.field = CanR0;
            end
            CanR0: begin
              // Bit 12 of a standard frame is reported here, once IDE has named it RTR.
              if (!state.extended) begin
                lane_o[i] = field_bit(CAN_RTR, state.bit12, '0, '0, decision_i[i].pos);
              end
              state.count = '0;
              state.field = CanDlc;
            end
            CanDlc: begin
              lane_o[i] = field_bit(CAN_DLC, value, state.count, 5'd3, decision_i[i].pos);
              state.dlc = {state.dlc[2:0], value};
              if (state.count == 5'd3) begin
                bytes = state.rtr ? 4'd0 : (state.dlc > 4'd8 ? 4'd8 : state.dlc);
                state.field = bytes == '0 ? CanCrc : CanData;
                state.dlc = bytes;
                state.count = '0;
              end else begin
                state.count = state.count + 1'b1;
              end
            end
            CanData: begin
              lane_o[i] =
                  field_bit(CAN_DATA, value, {2'b00, state.count[2:0]}, 5'd7, decision_i[i].pos);
              lane_o[i].occurrence = state.byte_index;
              if (state.count[2:0] == 3'd7) begin
                state.byte_index = state.byte_index + 1'b1;
                state.count = '0;
                if (state.byte_index == state.dlc) begin
                  state.field = CanCrc;
                end
              end else begin
                state.count = state.count + 1'b1;
              end
            end
            CanCrc: begin
              lane_o[i] = field_bit(CAN_CRC, value, state.count, 5'd14, decision_i[i].pos);
              state.crc = crc_step(state.crc, value);
              if (state.count == 5'd14) begin
                state.field = CanCrcDelim;
                if (state.crc != '0) begin
                  lane_o[i].err_valid = 1'b1;
                  lane_o[i].err_field = CAN_CRC_ERR;
                  error = 1'b1;
                end
              end
              state.count = state.count + 1'b1;
            end
            CanCrcDelim, CanAckDelim: begin
              if (!value) begin
                lane_o[i].err_valid = 1'b1;
                lane_o[i].err_field = CAN_FORM_ERR;
                frame_abort[i] = 1'b1;
                error = 1'b1;
              end
              state.field = state.field == CanCrcDelim ? CanAck : CanEof;
              state.count = '0;
            end
            CanAck: begin
              lane_o[i] = field_bit(CAN_ACK, value, '0, '0, decision_i[i].pos);
              if (value) begin
                lane_o[i].err_valid = 1'b1;
                lane_o[i].err_field = CAN_ACK_ERR;
                error = 1'b1;
              end
              state.field = CanAckDelim;
            end
            CanEof: begin
              // A dominant last bit is an overload condition, not an error.
              if (!value && state.count != 5'd6) begin
                lane_o[i].err_valid = 1'b1;
                lane_o[i].err_field = CAN_FORM_ERR;
                frame_abort[i] = 1'b1;
                error = 1'b1;
              end else begin
                lane_o[i] = field_bit(CAN_EOF, value, state.count, 5'd6, decision_i[i].pos);
              end
              if (state.count == 5'd6) begin
                state.field = CanIdle;
              end
              state.count = state.count + 1'b1;
            end
            default: state.field = CanIdle;
          endcase
        end

        if (error) begin
          state.field = CanIdle;
        end
      end
    end

    state_d = state;
  end

  // MARKERS
  always_comb begin
    marker_o = '0;
    for (int i = DECISION_LANES - 1; i >= 0; i--) begin
      if (frame_start[i] || frame_abort[i]) begin
        marker_o[1] = marker_o[0];
        marker_o[0] = '0;
        marker_o[0].valid = 1'b1;
        marker_o[0].frame_start = frame_start[i];
        marker_o[0].abort = frame_abort[i];
        marker_o[0].field = FIELD_NONE;
        marker_o[0].pos = decision_i[i].pos;
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else if (enable_i || restart_i) begin
      state_q <= state_d;
    end
  end

  // ASSERTIONS
  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_lane_check
    `LVT_ASSERT(BitNeedsFrame_A, lane_o[i].valid |-> open_before[i] || frame_start[i])
  end

  `LVT_ASSERT(OneFrameStart_A, $countones(frame_start) <= 1)
  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_consumed
    `LVT_ASSERT(LaneConsumed_A, enable_i && decision_i[i].valid |-> consumed[i])
  end
  `LVT_ASSERT(MarkerBudget_A, $countones(frame_start | frame_abort) <= NumMarkers)
  `LVT_ASSERT(RunInRange_A, state_q.run_length <= StuffRun)

endmodule
