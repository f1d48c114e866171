class lvt_model_uart;

  int unsigned slot;
  lvt_model_cfg cfg;

  bit in_frame;
  int unsigned bit_index;
  bit parity_sum;
  bit all_zero;
  bit stop_reported;

  function new(int unsigned slot);
    this.slot = slot;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    in_frame  = 0;
    bit_index = 0;
  endfunction

  function void decode(input lvt_model_decision_t decision, input int unsigned pos,
                       ref fe_lane_t lanes[$], ref fe_marker_t markers[$]);
    int unsigned data_bits;
    bit has_parity;
    bit expected;
    fe_lane_t lane;
    fe_marker_t marker;

    data_bits = cfg.uart_data_bits[slot];
    has_parity = (cfg.uart_parity[slot] != PARITY_NONE);
    lane = '0;
    lane.pos = PosW'(pos);
    lane.occurrence = '0;

    // start bit
    if (decision.sof) begin
      in_frame = 0;
      if (decision.value) return;
      in_frame = 1;
      bit_index = 1;
      parity_sum = 0;
      all_zero = 1;
      stop_reported = 0;
      marker = '0;
      marker.valid = 1;
      marker.frame_start = 1;
      marker.field = FIELD_NONE;
      marker.pos = PosW'(pos);
      markers.push_back(marker);
      return;
    end
    if (!in_frame) return;

    // data bits
    if (bit_index <= data_bits) begin
      lane.valid = 1;
      lane.field = UART_DATA;
      lane.value = decision.value;
      lane.weight = WeightW'(bit_index - 1);
      lane.width_m1 = WeightW'(data_bits - 1);
      lane.first = (bit_index == 1);
      lane.last = (bit_index == data_bits);
      lane.msb_first = 0;
      parity_sum ^= decision.value;
      if (decision.value) all_zero = 0;
      lanes.push_back(lane);

      // parity bit
    end else if (has_parity && bit_index == data_bits + 1) begin
      case (cfg.uart_parity[slot])
        PARITY_EVEN: expected = parity_sum;
        PARITY_ODD: expected = !parity_sum;
        PARITY_MARK: expected = 1;
        default: expected = 0;
      endcase
      lane.valid = 1;
      lane.field = UART_PARITY;
      lane.value = decision.value;
      lane.first = 1;
      lane.last  = 1;
      if (decision.value != expected) begin
        lane.err_valid = 1;
        lane.err_field = UART_PARITY_ERR;
      end
      if (decision.value) all_zero = 0;
      lanes.push_back(lane);

      // stop bits
    end else if (!decision.value && !stop_reported) begin
      stop_reported  = 1;
      lane.err_valid = 1;
      lane.err_field = all_zero ? UART_BREAK : UART_FRAME_ERR;
      lanes.push_back(lane);
    end

    bit_index++;
    if (bit_index == 1 + data_bits + has_parity + (cfg.uart_stop2[slot] ? 2 : 1)) in_frame = 0;
  endfunction

endclass


class lvt_model_spi;

  int unsigned slot;
  lvt_model_cfg cfg;

  bit in_frame;
  bit ignoring;
  int unsigned word_index;
  int unsigned bit_index;

  function new(int unsigned slot);
    this.slot = slot;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    in_frame   = 0;
    ignoring   = 0;
    word_index = 0;
    bit_index  = 0;
  endfunction

  function void mark(input lvt_model_marker_t bit_marker, input int unsigned pos,
                     ref fe_marker_t markers[$]);
    fe_marker_t marker;

    marker = '0;
    marker.valid = 1;
    marker.field = FIELD_NONE;
    marker.pos = PosW'(pos);
    case (bit_marker.kind)
      MARK_CS_ASSERT: begin
        in_frame = 1;
        ignoring = 0;
        word_index = 0;
        bit_index = 0;
        marker.frame_start = 1;
        markers.push_back(marker);
      end
      MARK_CS_RELEASE: begin
        if (in_frame && !ignoring && bit_index != 0) begin
          marker.abort = 1;
          marker.field = SPI_CS_ABORT;
          markers.push_back(marker);
        end
        in_frame  = 0;
        bit_index = 0;
      end
      // reported even before the first CS assert, where decisions are ignored
      MARK_RATE_ERR: begin
        marker.abort = 1;
        marker.field = BITRATE_ERR;
        markers.push_back(marker);
        ignoring  = 1;
        bit_index = 0;
      end
      default: ;
    endcase
  endfunction

  function void decode(input lvt_model_decision_t decision, input int unsigned pos,
                       ref fe_lane_t lanes[$]);
    int unsigned word_bits;
    fe_lane_t lane;

    if (!in_frame || ignoring) return;
    word_bits = cfg.spi_word_bits[slot];
    lane = '0;
    lane.valid = 1;
    lane.field = SPI_WORD;
    lane.occurrence = OccW'((word_index > 15) ? 15 : word_index);
    lane.value = decision.value;
    lane.weight = WeightW'(cfg.spi_msb_first[slot] ? word_bits - 1 - bit_index : bit_index);
    lane.width_m1 = WeightW'(word_bits - 1);
    lane.first = (bit_index == 0);
    lane.last = (bit_index == word_bits - 1);
    lane.msb_first = cfg.spi_msb_first[slot];
    lane.pos = PosW'(pos);
    lanes.push_back(lane);

    bit_index++;
    if (bit_index == word_bits) begin
      bit_index = 0;
      word_index++;
    end
  endfunction

endclass


// FIELD-EVENT HELPERS
class lvt_model_lanes;

  static function fe_lane_t field_bit(field_id_e field, int unsigned occurrence, bit value,
                                      int unsigned weight, int unsigned width, bit first, bit last,
                                      bit msb_first, int unsigned pos);
    fe_lane_t lane;
    lane = '0;
    lane.valid = 1;
    lane.field = field;
    lane.occurrence = OccW'((occurrence > 15) ? 15 : occurrence);
    lane.value = value;
    lane.weight = WeightW'(weight);
    lane.width_m1 = WeightW'(width - 1);
    lane.first = first;
    lane.last = last;
    lane.msb_first = msb_first;
    lane.pos = PosW'(pos);
    return lane;
  endfunction

  static function fe_lane_t empty(int unsigned pos);
    fe_lane_t lane;
    lane = '0;
    lane.pos = PosW'(pos);
    return lane;
  endfunction

  static function fe_marker_t marker(bit frame_start, bit abort, field_id_e field,
                                     int unsigned pos);
    fe_marker_t result;
    result = '0;
    result.valid = 1;
    result.frame_start = frame_start;
    result.abort = abort;
    result.field = field;
    result.pos = PosW'(pos);
    return result;
  endfunction

  // lanes that carry nothing are dropped
  static function void push(ref fe_lane_t lanes[$], input fe_lane_t lane);
    if (lane.valid || lane.err_valid) lanes.push_back(lane);
  endfunction

endclass


class lvt_model_i2c;

  int unsigned slot;
  lvt_model_cfg cfg;

  bit open;
  int unsigned group_bit;  // 0 to 7 byte bits, 8 acknowledge
  int unsigned byte_index;
  int unsigned data_count;
  int unsigned ack_count;
  bit [7:0] address_byte;
  bit ten_bit;
  bit second_address;  // the current byte holds A7 to A0
  bit address_open;  // an I2C_ADDR instance has some but not all of its bits
  bit data_open;

  function new(int unsigned slot);
    this.slot = slot;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    open = 0;
    begin_transfer();
  endfunction

  function void begin_transfer();
    group_bit = 0;
    byte_index = 0;
    data_count = 0;
    ack_count = 0;
    ten_bit = 0;
    second_address = 0;
    address_open = 0;
    data_open = 0;
  endfunction

  function void mark(input lvt_model_marker_t bit_marker, input int unsigned pos,
                     ref fe_marker_t markers[$]);
    case (bit_marker.kind)
      MARK_START: begin
        markers.push_back(lvt_model_lanes::marker(1, 0, open ? I2C_RESTART : I2C_START, pos));
        open = 1;
        begin_transfer();
      end
      MARK_STOP: begin
        markers.push_back(lvt_model_lanes::marker(0, address_open || data_open, I2C_STOP, pos));
        open = 0;
        begin_transfer();
      end
      MARK_RATE_ERR: begin
        markers.push_back(lvt_model_lanes::marker(0, 1, BITRATE_ERR, pos));
        open = 0;
        begin_transfer();
      end
      default: ;
    endcase
  endfunction

  function void decode(input lvt_model_decision_t decision, input int unsigned pos,
                       ref fe_lane_t lanes[$]);
    bit value;
    fe_lane_t lane;

    if (!open) return;
    value = decision.value;
    lane  = lvt_model_lanes::empty(pos);

    // acknowledge closes the group of nine
    if (group_bit == 8) begin
      lane = lvt_model_lanes::field_bit(I2C_ACK, ack_count, value, 0, 1, 1, 1, 1, pos);
      ack_count++;
      if (byte_index == 0) second_address = ten_bit && !address_byte[0];
      else second_address = 0;
      byte_index++;
      group_bit = 0;
      lanes.push_back(lane);
      return;
    end

    // address byte: A6..A0 or the 11110 prefix with A9 A8, then R/W
    if (byte_index == 0) begin
      address_byte[7-group_bit] = value;
      if (group_bit == 5) ten_bit = (address_byte[7:3] == 5'b11110);
      if (group_bit == 7) begin
        lane = lvt_model_lanes::field_bit(I2C_RW, 0, value, 0, 1, 1, 1, 1, pos);
        if (ten_bit && value) address_open = 0;
      end else if (group_bit < 5 || !ten_bit) begin
        lane = lvt_model_lanes::field_bit(I2C_ADDR, 0, value, 6 - group_bit, 7, group_bit == 0,
                                          group_bit == 6, 1, pos);
        address_open = !(group_bit == 6);
      end else begin
        lane = lvt_model_lanes::field_bit(I2C_ADDR, 0, value, 9 + 5 - group_bit, 10, 0, 0, 1, pos);
        address_open = 1;
      end
    end else if (second_address) begin
      lane = lvt_model_lanes::field_bit(I2C_ADDR, 0, value, 7 - group_bit, 10, 0, group_bit == 7,
                                        1, pos);
      address_open = (group_bit != 7);
    end else begin
      lane = lvt_model_lanes::field_bit(I2C_DATA, data_count, value, 7 - group_bit, 8,
                                        group_bit == 0, group_bit == 7, 1, pos);
      data_open = (group_bit != 7);
      if (group_bit == 7) data_count++;
    end
    group_bit++;
    lanes.push_back(lane);
  endfunction

endclass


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


class lvt_model_can;

  int unsigned slot;
  lvt_model_cfg cfg;

  typedef enum int unsigned {
    CAN_HUNT,
    CAN_BASE_ID,
    CAN_AFTER_ID,  // RTR or SRR
    CAN_IDE_BIT,
    CAN_EXT_ID,
    CAN_EXT_RTR,
    CAN_R1,
    CAN_R0,
    CAN_DLC_BITS,
    CAN_DATA_BITS,
    CAN_CRC_BITS,
    CAN_CRC_DELIM,
    CAN_ACK_SLOT,
    CAN_ACK_DELIM,
    CAN_EOF_BITS
  } can_step_e;

  can_step_e step;
  int unsigned count;  // bits taken in the current field
  int unsigned recessive;  // consecutive recessive decisions
  int unsigned needed;  // recessive decisions before a start of frame
  bit stuffing;
  int unsigned run_length;
  bit run_value;
  bit [14:0] crc;
  bit [14:0] received_crc;
  bit after_id;
  bit extended;
  bit remote;
  bit [3:0] dlc;
  int unsigned data_bytes;

  function new(int unsigned slot);
    this.slot = slot;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    step = CAN_HUNT;
    recessive = 0;
    needed = 11;
  endfunction

  static function bit [14:0] crc_step(bit [14:0] crc, bit value);
    bit next;
    next = value ^ crc[14];
    crc  = crc << 1;
    if (next) crc ^= 15'h4599;
    return crc;
  endfunction

  // the frame ends with an error, and hunting needs 11 recessive bits again
  function void fail();
    step = CAN_HUNT;
    recessive = 0;
    needed = 11;
  endfunction

  function void next_field(can_step_e next);
    step  = next;
    count = 0;
  endfunction

  function void decode(input lvt_model_decision_t decision, input int unsigned pos,
                       ref fe_lane_t lanes[$], ref fe_marker_t markers[$]);
    bit value;
    fe_lane_t lane;

    value = decision.value;
    lane  = lvt_model_lanes::empty(pos);

    // start of frame
    if (step == CAN_HUNT) begin
      if (value) begin
        recessive++;
        return;
      end
      if (recessive < needed) begin
        recessive = 0;
        return;
      end
      recessive = 0;
      markers.push_back(lvt_model_lanes::marker(1, 0, FIELD_NONE, pos));
      lanes.push_back(lvt_model_lanes::field_bit(CAN_SOF, 0, 0, 0, 1, 1, 1, 1, pos));
      crc = crc_step(0, 0);
      stuffing = 1;
      run_length = 1;
      run_value = 0;
      extended = 0;
      remote = 0;
      dlc = 0;
      data_bytes = 0;
      next_field(CAN_BASE_ID);
      return;
    end
    recessive = value ? recessive + 1 : 0;

    // destuffing up to the last CRC bit, and the stuff bit that may follow it
    if (stuffing && run_length == 5) begin
      if (value == run_value) begin
        lane.err_valid = 1;
        lane.err_field = CAN_STUFF_ERR;
        lanes.push_back(lane);
        markers.push_back(lvt_model_lanes::marker(0, 1, FIELD_NONE, pos));
        fail();
        return;
      end
      run_value  = value;
      run_length = 1;
      if (step == CAN_CRC_DELIM) stuffing = 0;
      return;
    end
    if (stuffing) begin
      if (value == run_value) run_length++;
      else begin
        run_value  = value;
        run_length = 1;
      end
    end
    if (step inside {[CAN_BASE_ID : CAN_DATA_BITS]}) crc = crc_step(crc, value);

    case (step)
      CAN_BASE_ID: begin
        lane = lvt_model_lanes::field_bit(CAN_ID, 0, value, 28 - count, 29, count == 0, 0, 1, pos);
        count++;
        if (count == 11) next_field(CAN_AFTER_ID);
      end
      CAN_AFTER_ID: begin
        after_id = value;
        next_field(CAN_IDE_BIT);
      end
      CAN_IDE_BIT: begin
        extended = value;
        lane = lvt_model_lanes::field_bit(CAN_IDE, 0, value, 0, 1, 1, 1, 1, pos);
        if (extended) next_field(CAN_EXT_ID);
        else begin
          remote = after_id;
          next_field(CAN_R0);
        end
      end
      CAN_EXT_ID: begin
        lane = lvt_model_lanes::field_bit(CAN_ID, 0, value, 17 - count, 29, 0, count == 17, 1, pos);
        count++;
        if (count == 18) next_field(CAN_EXT_RTR);
      end
      CAN_EXT_RTR: begin
        remote = value;
        lane = lvt_model_lanes::field_bit(CAN_RTR, 0, value, 0, 1, 1, 1, 1, pos);
        next_field(CAN_R1);
      end
      CAN_R1: begin
        lane = lvt_model_lanes::field_bit(CAN_SRR, 0, after_id, 0, 1, 1, 1, 1, pos);
        next_field(CAN_R0);
      end
      CAN_R0: begin
        if (!extended) lane = lvt_model_lanes::field_bit(CAN_RTR, 0, after_id, 0, 1, 1, 1, 1, pos);
        next_field(CAN_DLC_BITS);
      end
      CAN_DLC_BITS: begin
        dlc[3-count] = value;
        lane = lvt_model_lanes::field_bit(CAN_DLC, 0, value, 3 - count, 4, count == 0, count == 3,
                                          1, pos);
        count++;
        if (count == 4) begin
          data_bytes = remote ? 0 : (dlc > 8) ? 8 : dlc;
          next_field(data_bytes == 0 ? CAN_CRC_BITS : CAN_DATA_BITS);
        end
      end
      CAN_DATA_BITS: begin
        lane = lvt_model_lanes::field_bit(CAN_DATA, count / 8, value, 7 - count % 8, 8,
                                          count % 8 == 0, count % 8 == 7, 1, pos);
        count++;
        if (count == 8 * data_bytes) next_field(CAN_CRC_BITS);
      end
      CAN_CRC_BITS: begin
        received_crc[14-count] = value;
        lane = lvt_model_lanes::field_bit(CAN_CRC, 0, value, 14 - count, 15, count == 0,
                                          count == 14, 1, pos);
        count++;
        if (count == 15) begin
          if (received_crc != crc) begin
            lane.err_valid = 1;
            lane.err_field = CAN_CRC_ERR;
            lanes.push_back(lane);
            fail();
            return;
          end
          // a stuff bit may still follow the last CRC bit
          if (run_length != 5) stuffing = 0;
          next_field(CAN_CRC_DELIM);
        end
      end
      CAN_CRC_DELIM, CAN_ACK_DELIM: begin
        stuffing = 0;
        if (!value) begin
          lane.err_valid = 1;
          lane.err_field = CAN_FORM_ERR;
          lanes.push_back(lane);
          markers.push_back(lvt_model_lanes::marker(0, 1, FIELD_NONE, pos));
          fail();
          return;
        end
        next_field(step == CAN_CRC_DELIM ? CAN_ACK_SLOT : CAN_EOF_BITS);
      end
      CAN_ACK_SLOT: begin
        lane = lvt_model_lanes::field_bit(CAN_ACK, 0, value, 0, 1, 1, 1, 1, pos);
        if (value) begin
          lane.err_valid = 1;
          lane.err_field = CAN_ACK_ERR;
          lanes.push_back(lane);
          fail();
          return;
        end
        next_field(CAN_ACK_DELIM);
      end
      CAN_EOF_BITS: begin
        if (!value && count < 6) begin
          lane.err_valid = 1;
          lane.err_field = CAN_FORM_ERR;
          lanes.push_back(lane);
          markers.push_back(lvt_model_lanes::marker(0, 1, FIELD_NONE, pos));
          fail();
          return;
        end
        lane = lvt_model_lanes::field_bit(CAN_EOF, 0, value, 6 - count, 7, count == 0, count == 6,
                                          1, pos);
        count++;
        if (count == 7) begin
          step   = CAN_HUNT;
          needed = 9;
        end
      end
      default: ;
    endcase
    lvt_model_lanes::push(lanes, lane);
  endfunction

endclass
