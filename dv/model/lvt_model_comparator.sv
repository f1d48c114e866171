class lvt_model_comparator;

  int unsigned slot;
  int unsigned index;
  lvt_model_cfg cfg;

  bit level;
  bit tracking;  // an instance is open and undecided
  bit [31:0] known;
  bit [31:0] value;
  bit msb_first;

  // format gate of CAN_ID and I2C_ADDR
  bit gate_open;
  bit pending;  // matched before the format was known
  bit [6:0] address_bits;  // I2C address byte bits as they arrive

  // running state seen by the self-test observation points
  localparam bit [1:0] OrderEq = 2'd0;
  localparam bit [1:0] OrderLt = 2'd1;
  localparam bit [1:0] OrderGt = 2'd2;

  bit live;
  bit decided;
  bit result;
  bit mismatch;
  bit [1:0] order_low;
  bit [1:0] order_high;
  bit bit_decided;  // the last take_bit call decided an instance
  bit bit_match;

  function new(int unsigned slot, int unsigned index);
    this.slot  = slot;
    this.index = index;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void restart();
    level = 0;
    tracking = 0;
    pending = 0;
    live = 0;
    decided = 0;
    result = 0;
    mismatch = 0;
    order_low = OrderEq;
    order_high = OrderEq;
    bit_decided = 0;
    bit_match = 0;
  endfunction

  function bit selects(field_id_e field, int unsigned occurrence);
    if (!cfg.cmp_enable[slot][index]) return 0;
    if (int'(field) != cfg.cmp_field[slot][index]) return 0;
    return cfg.cmp_occ_any[slot][index] || occurrence == cfg.cmp_occurrence[slot][index];
  endfunction

  // frame start or abort on the slot
  function void end_frame();
    level = 0;
    tracking = 0;
    pending = 0;
    live = 0;
  endfunction

  // marker event or error lane that this comparator selects
  function void end_selected(field_id_e field);
    if (selects(field, 0)) live = 0;
  endfunction

  // OBSERVED STATE
  // A field bit on a valid lane, ahead of its decision. Errors and marker
  // events are one-bit instances for the decision but never pass here.
  function void observe_bit(fe_lane_t lane);
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] above;
    int unsigned weight;

    if (lane.field == FIELD_NONE || !selects(lane.field, lane.occurrence)) return;
    a = cfg.cmp_a[slot][index];
    b = cfg.cmp_b[slot][index];
    weight = lane.weight;
    above = (lane.width_m1 >= 31) ? '0 : ~((32'd1 << (lane.width_m1 + 1)) - 1);
    if (lane.first) begin
      live = 1;
      decided = 0;
      mismatch = (a & b & above) != 0;
      order_low = (lane.msb_first && (a & above) != 0) ? OrderLt : OrderEq;
      order_high = (lane.msb_first && (b & above) != 0) ? OrderLt : OrderEq;
    end
    if (lane.value != a[weight] && b[weight]) mismatch = 1;
    if (lane.value != a[weight] && (!lane.msb_first || order_low == OrderEq))
      order_low = lane.value ? OrderGt : OrderLt;
    if (lane.value != b[weight] && (!lane.msb_first || order_high == OrderEq))
      order_high = lane.value ? OrderGt : OrderLt;
  endfunction

  // after take_bit on the same lane
  function void observe_decision(fe_lane_t lane);
    if (lane.field == FIELD_NONE || !selects(lane.field, lane.occurrence)) return;
    if (!bit_decided || !live) return;
    live = 0;
    decided = 1;
    result = bit_match;
  endfunction

  // {ORD_HIGH, ORD_LOW, MISMATCH, RESULT, DECIDED, LIVE}
  function bit [7:0] observed();
    return {order_high, order_low, mismatch, result, decided, live};
  endfunction

  // clear at the first bit of a selected instance
  function void clear_on_first(field_id_e field, int unsigned occurrence, bit first);
    if (first && selects(field, occurrence)) level = 0;
  endfunction

  // CAN_IDE lane of the frame. A CAN_ID comparator decides no earlier than
  // this lane, and only when the frame has its format. Returns 1 on a match.
  function bit take_ide(bit ide);
    if (!tracking || int'(cfg.cmp_field[slot][index]) != CAN_ID || gate_open) return 0;
    if (ide != cfg.cmp_format[slot][index]) begin
      tracking = 0;
      pending  = 0;
      return 0;
    end
    gate_open = 1;
    if (!pending) return 0;
    tracking = 0;
    pending = 0;
    level = 1;
    return 1;
  endfunction

  // BIT-SERIAL DECISION
  // Returns 1 when this bit decides the instance as a match.
  function bit take_bit(field_id_e field, int unsigned occurrence, bit bit_value,
                        int unsigned weight, int unsigned width_m1, bit first, bit last,
                        bit bit_msb_first);
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] low;
    bit [31:0] high;
    bit decided;
    bit match;
    bit format;
    int unsigned value_width_m1;

    bit_decided = 0;
    bit_match = 0;
    if (!selects(field, occurrence)) return 0;
    format = cfg.cmp_format[slot][index];
    if (first) begin
      tracking = 1;
      pending = 0;
      gate_open = 1;
      value_width_m1 = width_m1;
      if (field == CAN_ID) begin
        gate_open = 0;
        value_width_m1 = format ? 28 : 10;
      end else if (field == I2C_ADDR) begin
        gate_open = format;
        value_width_m1 = format ? 9 : 6;
      end
      value = '0;
      known = (value_width_m1 >= 31) ? '0 : ~((32'd1 << (value_width_m1 + 1)) - 1);
      msb_first = bit_msb_first;
    end
    if (!tracking) return 0;

    // format views of the identifier and the address
    if (field == CAN_ID && !format) begin
      if (weight < 18) return 0;
      weight -= 18;
    end
    if (field == I2C_ADDR) begin
      if (width_m1 == 6 && weight >= 2) address_bits[weight] = bit_value;
      if (format) begin
        // a 7-bit address has no lanes of width 10
        if (width_m1 != 9) begin
          if (weight < 2) begin
            tracking = 0;
            pending  = 0;
          end
          return 0;
        end
      end else begin
        if (width_m1 != 6) return 0;
        if (weight == 2) begin
          if (address_bits[6:2] == 5'b11110) begin
            tracking = 0;
            pending  = 0;
            return 0;
          end
          gate_open = 1;
          if (pending) begin
            tracking = 0;
            pending = 0;
            level = 1;
            bit_decided = 1;
            bit_match = 1;
            return 1;
          end
        end
      end
    end
    if (pending) return 0;

    known[weight] = 1;
    value[weight] = bit_value;
    a = cfg.cmp_a[slot][index];
    b = cfg.cmp_b[slot][index];
    decided = 0;
    match = 0;

    case (cfg.cmp_kind[slot][index])
      CMP_MASK_EQ, CMP_MASK_NE: begin
        if (((value ^ a) & b & known) != 0) begin
          decided = 1;
          match   = (cfg.cmp_kind[slot][index] == CMP_MASK_NE);
        end else if ((b & ~known) == 0) begin
          decided = 1;
          match   = (cfg.cmp_kind[slot][index] == CMP_MASK_EQ);
        end
      end
      default: begin
        // Consistent values of an MSB-first field form [low, high]. An empty
        // range (A > B) decides at the first bit. An LSB-first field only
        // decides at its last bit, where known is all ones.
        low  = value;
        high = value | ~known;
        if (known == '1) begin
          decided = 1;
          match   = (value >= a && value <= b);
        end else if (msb_first) begin
          if (low >= a && high <= b) begin
            decided = 1;
            match   = 1;
          end else if (high < a || low > b || a > b) begin
            decided = 1;
            match   = 0;
          end
        end
        if (decided && cfg.cmp_kind[slot][index] == CMP_OUT_RANGE) match = !match;
      end
    endcase

    if (last && !decided) begin
      $error("lvt_model: comparator %0d.%0d left undecided at the last bit", slot, index);
    end
    if (!decided) return 0;

    // A match before the format is known waits for it. A mismatch emits
    // nothing whatever the format.
    if (!gate_open && match) begin
      pending = 1;
      return 0;
    end
    tracking = 0;
    bit_decided = 1;
    bit_match = match;
    if (match) level = 1;
    return match;
  endfunction

endclass
