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
  endfunction

  static function bit [14:0] crc_step(bit [14:0] crc, bit value);
    bit next;
    next = value ^ crc[14];
    crc  = crc << 1;
    if (next) crc ^= 15'h4599;
    return crc;
  endfunction

  // the frame ends with an error, and the next start of frame needs the idle threshold
  function void fail();
    step = CAN_HUNT;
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

    // start of frame, a dominant decision with the frame-start flag of bit recovery
    if (step == CAN_HUNT) begin
      if (value || !decision.sof) return;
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
        if (count == 7) step = CAN_HUNT;
      end
      default: ;
    endcase
    lvt_model_lanes::push(lanes, lane);
  endfunction

endclass
