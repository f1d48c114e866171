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
  bit synced;  // a CS assert seen since the restart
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
    synced     = 0;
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
        synced = 1;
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
      // ignored, like decisions, before the first CS assert after a restart
      MARK_RATE_ERR: begin
        marker.abort = 1;
        marker.field = BITRATE_ERR;
        if (synced) markers.push_back(marker);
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
