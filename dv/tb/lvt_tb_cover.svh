  // COVER POINTS
  // The test plan's cover points, sampled from the committed register image,
  // the model's decisions and field log, the CTRL writes and the ports. A bin
  // that no run of the list hits fails make coverage. Bins that depend on the
  // build take a code, so that the two builds add up to one bin.
  localparam longint unsigned TimeTop = (64'h1 << 40) - 1;
  localparam int unsigned CountTop = 1 << 24;
  localparam int unsigned NotUsed = 99;

  class lvt_cover;
    // One object for the whole run. With Verilator 5.052 the bins of a freed
    // covergroup stay registered and were written with garbage counts, so the
    // object must outlive every environment (the self-test tests swap theirs).
    static lvt_cover shared;
    lvt_build_t build;
    bit was_reset;
    longint unsigned words_before;
    bit valid_before;
    int unsigned bubbles;
    longint unsigned disarm_clock;
    bit disarm_seen;

    // Slot protocol settings of every slot that a commit turns on
    covergroup cg_slot with function sample (
        int unsigned proto, int unsigned uart_bits, int unsigned parity, int unsigned stop_bits,
        int unsigned spi_mode, int unsigned spi_order, int unsigned spi_cs, int unsigned spi_bits,
        int unsigned lin_checksum, int unsigned period, int unsigned fraction);
      cp_proto: coverpoint proto {
        bins uart = {PROTO_UART}; bins lin = {PROTO_LIN}; bins can = {PROTO_CAN};
        bins spi = {PROTO_SPI}; bins i2c = {PROTO_I2C};
      }
      cp_uart_bits: coverpoint uart_bits {
        bins five = {5}; bins six = {6}; bins seven = {7}; bins eight = {8}; bins nine = {9};
      }
      cp_parity: coverpoint parity {
        bins none = {PARITY_NONE}; bins even = {PARITY_EVEN}; bins odd = {PARITY_ODD};
        bins mark = {PARITY_MARK}; bins space = {PARITY_SPACE};
      }
      cp_stop: coverpoint stop_bits {bins one = {1}; bins two = {2};}
      cp_spi_mode: coverpoint spi_mode {
        bins mode0 = {0}; bins mode1 = {1}; bins mode2 = {2}; bins mode3 = {3};
      }
      cp_spi_order: coverpoint spi_order {bins lsb_first = {0}; bins msb_first = {1};}
      cp_spi_cs: coverpoint spi_cs {bins active_low = {0}; bins active_high = {1};}
      cp_spi_bits: coverpoint spi_bits {bins four = {4}; bins middle = {[5 : 31]}; bins top = {32};}
      cp_lin_checksum: coverpoint lin_checksum {bins classic = {0}; bins enhanced = {1};}
      cp_period: coverpoint period {
        bins minimum = {8}; bins short_bits = {[9 : 255]}; bins long_bits = {[256 : 65536]};
      }
      cp_fraction: coverpoint fraction {bins whole = {0}; bins fractional = {[1 : 255]};}
    endgroup

    // Comparators of the active slots
    covergroup cg_comparator with function sample (
        int unsigned kind, int unsigned format, int unsigned any, int unsigned width);
      cp_kind: coverpoint kind {
        bins mask_eq = {CMP_MASK_EQ}; bins mask_ne = {CMP_MASK_NE};
        bins in_range = {CMP_IN_RANGE}; bins out_range = {CMP_OUT_RANGE};
      }
      cp_format: coverpoint format {
        bins can_standard = {0}; bins can_extended = {1}; bins i2c_7bit = {2}; bins i2c_10bit = {3};
      }
      cp_occurrence: coverpoint any {bins one = {0}; bins any = {1};}
      cp_width: coverpoint width {
        bins one = {1}; bins narrow = {[2 : 8]}; bins wide = {[9 : 31]}; bins top = {32};
      }
    endgroup

    // Enabled branches of the states of the build
    covergroup cg_branch with function sample (
        int unsigned kind, int unsigned window, int unsigned action);
      cp_kind: coverpoint kind {
        bins condition = {BR_COND}; bins counter = {BR_COUNTER}; bins timeout = {BR_TIMEOUT};
      }
      cp_window: coverpoint window {
        bins none = {WIN_NONE}; bins within_window = {WIN_WITHIN}; bins after_window = {WIN_AFTER};
      }
      cp_action: coverpoint action {
        bins advance = {ACT_ADVANCE}; bins trigger = {ACT_TRIGGER}; bins restart = {ACT_RESTART};
      }
    endgroup

    // Counters, timers and holdoff that an enabled branch or the holdoff uses.
    // Lengths in samples are coded 0 (SPC), 1 (between) and 2 (2^40-1).
    covergroup cg_limits with function sample (
        int unsigned counter, int unsigned timer, int unsigned events, int unsigned time_code,
        int unsigned single_shot);
      cp_counter: coverpoint counter {
        bins one = {1}; bins two = {2}; bins three = {3}; bins middle = {[4 : CountTop - 1]};
        bins top = {CountTop};
      }
      cp_timer: coverpoint timer {bins minimum = {0}; bins middle = {1}; bins top = {2};}
      cp_holdoff_events: coverpoint events {
        bins one = {1}; bins middle = {[2 : CountTop - 1]}; bins top = {CountTop};
      }
      cp_holdoff_time: coverpoint time_code {bins minimum = {0}; bins middle = {1}; bins top = {2};}
      cp_single_shot: coverpoint single_shot {bins off = {0}; bins on = {1};}
    endgroup

    // Qualifiers that an enabled condition uses, and the front end
    covergroup cg_front with function sample (
        int unsigned qual_kind, int unsigned pulse_mode, int unsigned margin_top,
        int unsigned pulse_top, int unsigned glitch, int unsigned invert);
      cp_qual_kind: coverpoint qual_kind {
        bins setup_hold = {QUAL_SETUP_HOLD}; bins pulse = {QUAL_PULSE};
      }
      cp_pulse_mode: coverpoint pulse_mode {
        bins less = {PULSE_LESS}; bins greater = {PULSE_GREATER};
        bins inside_limits = {PULSE_INSIDE}; bins outside_limits = {PULSE_OUTSIDE};
      }
      cp_margin: coverpoint margin_top {bins below = {0}; bins top = {1};}
      cp_pulse_limit: coverpoint pulse_top {bins below = {0}; bins top = {1};}
      cp_glitch: coverpoint glitch {bins off = {0}; bins short_filter = {1}; bins full_word = {2};}
      cp_invert: coverpoint invert {bins plain = {0}; bins inverted = {1};}
    endgroup

    // Field instances and errors that the model decodes from the sent frames
    covergroup cg_field with function sample (field_id_e field, int unsigned width, bit value);
      cp_field: coverpoint field {
        bins uart_data = {UART_DATA}; bins uart_parity_err = {UART_PARITY_ERR};
        bins uart_frame_err = {UART_FRAME_ERR}; bins uart_break = {UART_BREAK};
        bins spi_word = {SPI_WORD}; bins spi_cs_abort = {SPI_CS_ABORT};
        bins i2c_start = {I2C_START}; bins i2c_restart = {I2C_RESTART}; bins i2c_stop = {I2C_STOP};
        bins i2c_addr = {I2C_ADDR}; bins i2c_data = {I2C_DATA};
        bins lin_break = {LIN_BREAK}; bins lin_pid = {LIN_PID}; bins lin_data = {LIN_DATA};
        bins lin_sync_err = {LIN_SYNC_ERR}; bins lin_parity_err = {LIN_PARITY_ERR};
        bins lin_checksum_err = {LIN_CHECKSUM_ERR}; bins lin_frame_err = {LIN_FRAME_ERR};
        bins can_id = {CAN_ID}; bins can_data = {CAN_DATA}; bins can_stuff_err = {CAN_STUFF_ERR};
        bins can_crc_err = {CAN_CRC_ERR}; bins can_form_err = {CAN_FORM_ERR};
        bins can_ack_err = {CAN_ACK_ERR}; bins bitrate_err = {BITRATE_ERR};
      }
      cp_can_id: coverpoint width iff (field == CAN_ID) {bins standard = {11}; bins extended = {29};}
      cp_i2c_addr: coverpoint width iff (field == I2C_ADDR) {bins seven = {7}; bins ten = {10};}
      cp_i2c_ack: coverpoint value iff (field == I2C_ACK) {bins ack = {0}; bins nack = {1};}
    endgroup

    // Decisions per slot and word, and the word boundary
    covergroup cg_decisions with function sample (int unsigned count, int unsigned boundary);
      cp_count: coverpoint count {bins one = {1}; bins two = {2}; bins three = {3};}
      cp_boundary: coverpoint boundary {bins first = {1}; bins last = {2};}
    endgroup

    // CTRL writes against the arm state of the model
    covergroup cg_arm with function sample (int unsigned command, int unsigned arm, bit soon);
      cp_arm_from: coverpoint arm iff (command == 1) {
        bins disarmed = {ARM_DISARMED}; bins armed = {ARM_ARMED}; bins holdoff = {ARM_HOLDOFF};
        bins done = {ARM_DONE};
      }
      cp_disarm_from: coverpoint arm iff (command == 2) {
        bins armed = {ARM_ARMED}; bins holdoff = {ARM_HOLDOFF}; bins done = {ARM_DONE};
      }
      cp_arm_after_disarm: coverpoint soon iff (command == 1) {bins within_four_clocks = {1};}
    endgroup

    // Ports: bubbles, reset under traffic and the records
    covergroup cg_port with function sample (
        int unsigned bubble, bit reset_traffic, int unsigned position, int unsigned source);
      cp_bubble: coverpoint bubble {bins one = {1}; bins two = {2}; bins three = {3};}
      cp_reset: coverpoint reset_traffic {bins in_traffic = {1};}
      cp_position: coverpoint position {bins first = {1}; bins last = {2};}
      cp_source: coverpoint source {
        bins slot = {[0 : 3]}; bins qualifier = {[4 : 5]}; bins timer = {[6 : 7]};
      }
    endgroup

    function new(lvt_build_t build);
      this.build = build;
      cg_slot = new();
      cg_comparator = new();
      cg_branch = new();
      cg_limits = new();
      cg_front = new();
      cg_field = new();
      cg_decisions = new();
      cg_arm = new();
      cg_port = new();
    endfunction

    static function lvt_cover get(lvt_build_t build);
      if (shared == null) shared = new(build);
      return shared;
    endfunction

    function int unsigned length_code(bit [39:0] length);
      if (length == 40'(build.spc)) return 0;
      if (longint'(length) == TimeTop) return 2;
      return (length > 40'(build.spc)) ? 1 : NotUsed;
    endfunction

    // CTRL WRITE
    // The arm state is the model's before the write. An ARM samples the
    // shadow image that it commits.
    function void ctrl(bit [1:0] command, bit [1:0] arm, lvt_reg_image image,
                       longint unsigned clock);
      bit soon;
      soon = disarm_seen && clock - disarm_clock <= 4;
      if (command[1]) begin
        cg_arm.sample(2, arm, 0);
        disarm_seen  = 1;
        disarm_clock = clock;
      end else if (command[0]) begin
        cg_arm.sample(1, arm, soon);
        commit(image.regs);
      end
    endfunction

    function void commit(bit [31:0] regs[int unsigned]);
      bit [31:0] value;
      bit [31:0] cmp;
      bit [31:0] branch;
      bit [31:0] cond;
      proto_e proto;
      field_id_e field;
      int unsigned width;
      int unsigned format;
      bit used_qual[NumQualifiers];
      bit invert;

      // Slots and their comparators
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        proto = proto_e'(regs[slot_addr(s, SlotProto)][2:0]);
        if (proto == PROTO_OFF) continue;
        value = regs[slot_addr(s, SlotUart)];
        cg_slot.sample(
            proto, (proto == PROTO_UART) ? value[3:0] : NotUsed,
            (proto == PROTO_UART) ? value[6:4] : NotUsed,
            (proto == PROTO_UART) ? 1 + value[8] : NotUsed,
            (proto == PROTO_SPI) ? regs[slot_addr(s, SlotSpi)][10:9] : NotUsed,
            (proto == PROTO_SPI) ? regs[slot_addr(s, SlotSpi)][8] : NotUsed,
            (proto == PROTO_SPI) ? regs[slot_addr(s, SlotSpi)][11] : NotUsed,
            (proto == PROTO_SPI) ? regs[slot_addr(s, SlotSpi)][5:0] : NotUsed,
            (proto == PROTO_LIN) ? regs[slot_addr(s, SlotExt)][0] : NotUsed,
            (proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN}) ?
                regs[slot_addr(s, SlotPeriod)][24:0] : NotUsed,
            (proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN}) ?
                regs[slot_addr(s, SlotFrac)][7:0] : NotUsed);
        value = regs[slot_addr(s, SlotLines)];
        invert = (proto == PROTO_SPI) ? (value[4] | value[12] | value[20]) :
            (proto == PROTO_I2C) ? (value[4] | value[12]) : value[12];
        cg_front.sample(NotUsed, NotUsed, NotUsed, NotUsed, NotUsed, invert);
        for (int unsigned c = 0; c < NumComparators; c++) begin
          cmp = regs[cmp_addr(s, c, CmpCtrl)];
          if (!cmp[0]) continue;
          field = field_id_e'(cmp[13:8]);
          if (field == SPI_WORD) width = regs[slot_addr(s, SlotSpi)][5:0];
          else if (field == UART_DATA) width = regs[slot_addr(s, SlotUart)][3:0];
          else width = proto_field_width(field, cmp[24]);
          if (field == CAN_ID) format = cmp[24];
          else if (field == I2C_ADDR) format = 2 + cmp[24];
          else format = NotUsed;
          cg_comparator.sample(cmp[2:1], format, cmp[16], width);
        end
      end

      // Branches with their counters and timers
      for (int unsigned st = 0; st < build.num_states; st++) begin
        for (int unsigned b = 0; b < NumBranches; b++) begin
          branch = regs[branch_addr(st, b)];
          if (!branch[0]) continue;
          cg_branch.sample(branch[2:1], branch[9:8], branch[17:16]);
          if (branch[2:1] == BR_COUNTER && branch[6:4] < build.num_counters) begin
            cg_limits.sample(regs[counter_addr(branch[6:4], CounterLimit)][24:0], NotUsed, NotUsed,
                             NotUsed, NotUsed);
          end
          if (branch[2:1] == BR_TIMEOUT && branch[6:4] < build.num_timers) begin
            cg_limits.sample(NotUsed, length_code(timer_length(regs, branch[6:4])), NotUsed,
                             NotUsed, NotUsed);
          end
          if (branch[9:8] != WIN_NONE && branch[12] < build.num_timers) begin
            cg_limits.sample(NotUsed, length_code(timer_length(regs, branch[12])), NotUsed,
                             NotUsed, NotUsed);
          end
        end
      end

      // Holdoff and mode
      value = regs[AddrHoldoffCtrl];
      cg_limits.sample(NotUsed, NotUsed, value[0] ? regs[AddrHoldoffEvents][24:0] : NotUsed,
                       value[0] ? NotUsed : length_code(
                       {regs[AddrHoldoffLenHi][7:0], regs[AddrHoldoffLenLo]}),
                       regs[AddrMode][0]);

      // Qualifiers of enabled conditions, and the glitch filters
      foreach (used_qual[q]) used_qual[q] = 0;
      for (int unsigned k = 0; k < build.num_conditions; k++) begin
        cond = regs[cond_addr(k, CondCtrl)];
        if (!cond[0]) continue;
        for (int unsigned q = 0; q < NumQualifiers; q++) if (cond[8+q]) used_qual[q] = 1;
      end
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        value = regs[qual_addr(q, QualCtrl)];
        if (!used_qual[q] || value[1:0] == QUAL_OFF) continue;
        cg_front.sample(
            value[1:0], (value[1:0] == QUAL_PULSE) ? value[21:20] : NotUsed,
            (value[1:0] == QUAL_SETUP_HOLD) ? (regs[qual_addr(q, QualMargin)][7:0] == 8'hFF ||
                                               regs[qual_addr(q, QualMargin)][15:8] == 8'hFF) :
                NotUsed,
            (value[1:0] == QUAL_PULSE) ? (regs[qual_addr(q, QualMin)] == 32'hFFFF_FFFF ||
                                          regs[qual_addr(q, QualMax)] == 32'hFFFF_FFFF) : NotUsed,
            NotUsed, NotUsed);
      end
      for (int unsigned ch = 0; ch < build.num_channels; ch++) begin
        value = regs[glitch_addr(ch)];
        cg_front.sample(NotUsed, NotUsed, NotUsed, NotUsed,
                        (value[4:0] == 0) ? 0 : (value[4:0] < build.spc) ? 1 : 2, NotUsed);
      end
    endfunction

    function bit [39:0] timer_length(bit [31:0] regs[int unsigned], int unsigned timer);
      return {regs[timer_addr(timer, TimerLenHi)][7:0], regs[timer_addr(timer, TimerLenLo)]};
    endfunction

    // CLOCK
    // Called once per clock after the outputs are read, with the count of
    // accepted words. The model has processed the word before the last
    // accepted one, so its decisions and field log are those of that word.
    function void clock(bit in_reset, longint unsigned words, bit trigger, record_t record,
                        lvt_model model);
      lvt_model_field_t entries[$];
      int unsigned boundary;
      bit accepted;

      accepted = words != words_before;
      words_before = words;

      if (in_reset) begin
        if (!was_reset) cg_port.sample(NotUsed, valid_before, NotUsed, NotUsed);
        was_reset = 1;
        valid_before = 0;
        bubbles = 0;
        return;
      end
      was_reset = 0;

      // Bubbles after a valid word
      if (accepted) begin
        if (valid_before && bubbles > 0) cg_port.sample(bubbles, 0, NotUsed, NotUsed);
        bubbles = 0;
        valid_before = 1;
      end else if (valid_before) begin
        bubbles++;
      end

      if (trigger) begin
        boundary = (record.timestamp % build.spc == 0) ? 1 :
            (record.timestamp % build.spc == build.spc - 1) ? 2 : NotUsed;
        cg_port.sample(NotUsed, 0, boundary, record.source);
      end

      if (!accepted) return;
      model.log_fields(1);
      for (int unsigned s = 0; s < build.num_slots; s++) begin
        if (model.slots[s].decisions.size() > 0) begin
          foreach (model.slots[s].decisions[i]) begin
            boundary = (model.slots[s].decisions[i].sample % build.spc == 0) ? 1 :
                (model.slots[s].decisions[i].sample % build.spc == build.spc - 1) ? 2 : NotUsed;
            cg_decisions.sample(NotUsed, boundary);
          end
          cg_decisions.sample(model.slots[s].decisions.size(), NotUsed);
        end
        model.take_field_log(s, entries);
        foreach (entries[i]) cg_field.sample(entries[i].field, entries[i].width, entries[i].value[0]);
      end
    endfunction
  endclass
