class lvt_model_lin;

  int unsigned slot;
  lvt_model_cfg cfg;

  bit open;
  int unsigned byte_index;  // 0 sync, 1 PID, then data, then checksum
  int unsigned bit_index;  // 0 start, 1 to 8 data, 9 stop
  bit in_byte;
  bit [7:0] value;
  bit [7:0] pid;
  int unsigned data_bytes;
  int unsigned sum;

  function new(int unsigned slot);
    this.slot = slot;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    open = 0;
    in_byte = 0;
  endfunction

  static function int unsigned data_length(bit [5:0] id);
    if (id < 32) return 2;
    if (id < 48) return 4;
    return 8;
  endfunction

  static function bit pid_ok(bit [7:0] pid);
    bit p0;
    bit p1;
    p0 = pid[0] ^ pid[1] ^ pid[2] ^ pid[4];
    p1 = !(pid[1] ^ pid[3] ^ pid[4] ^ pid[5]);
    return pid[6] == p0 && pid[7] == p1;
  endfunction

  // 8-bit sum with end-around carry
  static function int unsigned carry_add(int unsigned sum, bit [7:0] value);
    sum += value;
    if (sum > 255) sum -= 255;
    return sum;
  endfunction

  function field_id_e byte_field();
    if (byte_index == 0) return LIN_SYNC;
    if (byte_index == 1) return LIN_PID;
    if (byte_index < 2 + data_bytes) return LIN_DATA;
    return LIN_CHECKSUM;
  endfunction

  function void mark(input lvt_model_marker_t bit_marker, input int unsigned pos,
                     ref fe_marker_t markers[$]);
    if (bit_marker.kind != MARK_BREAK_END) return;
    markers.push_back(lvt_model_lanes::marker(1, 0, LIN_BREAK, pos));
    open = 1;
    in_byte = 0;
    byte_index = 0;
    data_bytes = 0;
    sum = 0;
  endfunction

  function void decode(input lvt_model_decision_t decision, input int unsigned pos,
                       ref fe_lane_t lanes[$]);
    fe_lane_t lane;
    field_id_e field;
    int unsigned occurrence;
    bit enhanced;

    if (!open) return;
    if (decision.sof) begin
      in_byte = 1;
      bit_index = 1;
      value = 0;
      return;
    end
    if (!in_byte) return;
    lane = lvt_model_lanes::empty(pos);

    // stop bit
    if (bit_index == 9) begin
      in_byte = 0;
      if (!decision.value) begin
        lane.err_valid = 1;
        lane.err_field = LIN_FRAME_ERR;
        lanes.push_back(lane);
        open = 0;
        return;
      end
      if (byte_index > 1 + data_bytes) open = 0;
      byte_index++;
      return;
    end

    // data bits, least significant first
    field = byte_field();
    occurrence = (field == LIN_DATA) ? byte_index - 2 : 0;
    value[bit_index-1] = decision.value;
    lane = lvt_model_lanes::field_bit(field, occurrence, decision.value, bit_index - 1, 8,
                                      bit_index == 1, bit_index == 8, 0, pos);
    if (bit_index == 8) begin
      case (field)
        LIN_SYNC: begin
          if (value != 8'h55) begin
            lane.err_valid = 1;
            lane.err_field = LIN_SYNC_ERR;
            open = 0;
          end
        end
        LIN_PID: begin
          pid = value;
          data_bytes = data_length(value[5:0]);
          if (!pid_ok(value)) begin
            lane.err_valid = 1;
            lane.err_field = LIN_PARITY_ERR;
          end
          enhanced = cfg.lin_enhanced[slot] && value[5:0] < 60;
          sum = enhanced ? value : 0;
        end
        LIN_DATA: sum = carry_add(sum, value);
        default: begin
          if (value != 8'(~sum)) begin
            lane.err_valid = 1;
            lane.err_field = LIN_CHECKSUM_ERR;
          end
        end
      endcase
    end
    bit_index++;
    lanes.push_back(lane);
  endfunction

endclass
