class lvt_model_i2c;

  int unsigned slot;
  lvt_model_cfg cfg;

  bit open;
  bit started;  // a START was seen since the restart
  int unsigned group_bit;  // 0 to 7 byte bits, 8 acknowledge
  int unsigned byte_index;
  int unsigned data_count;
  int unsigned ack_count;
  bit [7:0] address_byte;
  bit ten_bit;
  bit second_address;  // the current byte holds A7 to A0
  bit address_open;  // an I2C_ADDR instance has started and not ended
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
    started = 0;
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
    // STOP and bit-rate error markers before the first START are dropped
    if (!started && bit_marker.kind != MARK_START) return;
    case (bit_marker.kind)
      MARK_START: begin
        started = 1;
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
