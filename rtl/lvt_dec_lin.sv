// LIN field decoder of one slot: sync, protected identifier, data and checksum.
module lvt_dec_lin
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
    input  logic                            enhanced_i,
    input  decision_t  [DECISION_LANES-1:0] decision_i,
    input  marker_t    [    NumMarkers-1:0] marker_i,
    output fe_lane_t   [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [    NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned GroupW = $clog2(DECISION_LANES + 1);
  localparam int unsigned ByteW = 8;
  localparam int unsigned IdW = 6;
  localparam logic [ByteW-1:0] SyncByte = 8'h55;
  localparam logic [IdW-1:0] FirstDiagnosticId = 6'd60;  // always classic checksum

  typedef struct packed {
    logic             open;         // break seen, checksum not yet complete
    logic             in_byte;      // start bit decided
    logic [3:0]       bit_index;    // data bits 0 to 7, then the stop bit
    logic [3:0]       byte_number;  // 0 sync, 1 identifier, then data and checksum
    logic [ByteW-1:0] shift;
    logic [3:0]       data_bytes;
    logic [ByteW-1:0] sum;          // sum with end-around carry
  } lin_state_t;

  lin_state_t state_d;
  lin_state_t state_q;

  function automatic logic [ByteW-1:0] carry_add(logic [ByteW-1:0] a, logic [ByteW-1:0] b);
    logic [ByteW:0] total;
    total = {1'b0, a} + {1'b0, b};
    return total[ByteW-1:0] + ByteW'(total[ByteW]);
  endfunction

  function automatic logic [1:0] id_parity(logic [IdW-1:0] id);
    return {~(id[1] ^ id[3] ^ id[4] ^ id[5]), id[0] ^ id[1] ^ id[2] ^ id[4]};
  endfunction

  // Data length follows the identifier ranges of LIN 1.x.
  function automatic logic [3:0] id_length(logic [IdW-1:0] id);
    return id < 6'd32 ? 4'd2 : id < 6'd48 ? 4'd4 : 4'd8;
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
  logic [DECISION_LANES-1:0] consumed;  // lanes stepped through this clock

  always_comb begin
    lin_state_t                      state;
    logic                            value;
    logic       [         ByteW-1:0] full;
    field_id_e                       byte_field;
    logic       [DECISION_LANES-1:0] complete;
    field_id_e                       complete_field;
    logic                            check_error;
    field_id_e                       error_id;
    logic                            after;

    state = restart_i ? '0 : state_q;
    lane_o = '0;
    event_marker = '0;
    full = '0;
    byte_field = FIELD_NONE;
    complete = '0;
    complete_field = FIELD_NONE;
    consumed = '0;

    for (int k = 0; k <= DECISION_LANES; k++) begin
      // Break end opens a frame
      for (int m = 0; m < NumMarkers; m++) begin
        if (enable_i && marker_i[m].valid && marker_i[m].kind == MARK_BREAK_END
            && group[m] == GroupW'(k)) begin
          event_marker[m].valid = 1'b1;
          event_marker[m].frame_start = 1'b1;
          event_marker[m].field = LIN_BREAK;
          event_marker[m].pos = marker_i[m].pos;
          state = '0;
          state.open = 1'b1;
        end
      end

      if (k < DECISION_LANES) begin
        value = decision_i[k].value;
        if (enable_i && decision_i[k].valid) begin
          lane_o[k].pos = decision_i[k].pos;
          consumed[k] = 1'b1;

          if (state.open && decision_i[k].sof) begin
            state.in_byte = 1'b1;
            state.bit_index = '0;
            state.shift = '0;
          end else if (state.open && state.in_byte && state.bit_index < 4'd8) begin
            // Data bit
            if (state.byte_number == 4'd0) begin
              byte_field = LIN_SYNC;
            end else if (state.byte_number == 4'd1) begin
              byte_field = LIN_PID;
            end else if (state.byte_number < state.data_bytes + 4'd2) begin
              byte_field = LIN_DATA;
            end else begin
              byte_field = LIN_CHECKSUM;
            end
            lane_o[k].valid = 1'b1;
            lane_o[k].field = byte_field;
            lane_o[k].occurrence = byte_field == LIN_DATA ? state.byte_number - 4'd2 : '0;
            lane_o[k].value = value;
            lane_o[k].weight = WeightW'(state.bit_index);
            lane_o[k].width_m1 = WeightW'(ByteW - 1);
            lane_o[k].first = state.bit_index == '0;
            lane_o[k].last = state.bit_index == 4'd7;
            state.shift = {value, state.shift[ByteW-1:1]};

            if (state.bit_index == 4'd7) begin
              complete[k] = 1'b1;
              complete_field = byte_field;
              full = state.shift;
            end
            state.bit_index = state.bit_index + 1'b1;
          end else if (state.open && state.in_byte) begin
            // Stop bit
            if (!value) begin
              lane_o[k].err_valid = 1'b1;
              lane_o[k].err_field = LIN_FRAME_ERR;
            end
            state.in_byte = 1'b0;
            if (!value || state.byte_number == state.data_bytes + 4'd2) begin
              state.open = 1'b0;
            end
            state.byte_number = state.byte_number + 1'b1;
          end
        end
      end
    end

    // BYTE CHECKS
    // These sit after the step chain to keep the checksum adder out of it. A byte spans ten
    // decisions, so at most one completes per word, and only its stop bit and the next start
    // bit can follow it in the same word.
    check_error = 1'b0;
    error_id = FIELD_NONE;
    if (|complete) begin
      unique case (complete_field)
        LIN_SYNC: begin
          if (full != SyncByte) begin
            check_error = 1'b1;
            error_id = LIN_SYNC_ERR;
            state.open = 1'b0;
          end
        end
        LIN_PID: begin
          if (full[ByteW-1:IdW] != id_parity(full[IdW-1:0])) begin
            check_error = 1'b1;
            error_id = LIN_PARITY_ERR;
          end
          state.data_bytes = id_length(full[IdW-1:0]);
          state.sum = enhanced_i && full[IdW-1:0] < FirstDiagnosticId ? full : '0;
        end
        LIN_DATA: state.sum = carry_add(state.sum, full);
        default: begin
          if (full != ~state.sum) begin
            check_error = 1'b1;
            error_id = LIN_CHECKSUM_ERR;
          end
        end
      endcase
    end

    after = 1'b0;
    for (int k = 0; k < DECISION_LANES; k++) begin
      if (complete[k]) begin
        lane_o[k].err_valid = check_error;
        lane_o[k].err_field = error_id;
      end
      // A bad sync byte closes the frame before its stop bit.
      if (after && error_id == LIN_SYNC_ERR) begin
        lane_o[k].err_valid = 1'b0;
      end
      after = after | complete[k];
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

  assign open_at_entry = state_q.open && !restart_i;
  for (genvar m = 0; m < NumMarkers; m++) begin : g_start
    assign start_at[m] = event_marker[m].valid && event_marker[m].frame_start;
  end

  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_lane_check
    `LVT_ASSERT(BitNeedsFrame_A,
                lane_o[i].valid |-> open_at_entry
                || (start_at[0] && event_marker[0].pos <= lane_o[i].pos)
                || (start_at[1] && event_marker[1].pos <= lane_o[i].pos))
  end

  `LVT_ASSERT(OneFrameStart_A, !(start_at[0] && start_at[1]))
  for (genvar i = 0; i < DECISION_LANES; i++) begin : g_consumed
    `LVT_ASSERT(LaneConsumed_A, enable_i && decision_i[i].valid |-> consumed[i])
  end
  `LVT_ASSERT(ByteInFrame_A, state_q.open |-> state_q.byte_number <= 4'd10)

endmodule
