package dec_tb_pkg;
  import lvt_pkg::*;

  // Recessive bits ahead of every CAN start of frame, as for a start in the
  // third intermission bit. Bit recovery flags a start only past 9.5 periods.
  localparam int CanIdleBits = 10;

  // ONE DECISION OR LINE MARKER
  class dec_event;
    longint unsigned sample;
    bit              is_marker;
    bit              value;
    bit              sof;
    marker_kind_e    kind;
    bit              starts_frame;
    fe_lane_t        exp_lane;
    fe_marker_t      exp_marker;
  endclass

  // SETTINGS OF ONE PHASE
  class phase_cfg;
    int unsigned     kind;  // 0 UART, 1 SPI, 2 CAN, 3 LIN, 4 I2C
    bit              enhanced;
    bit              spi;
    bit              can;
    bit              lin;
    bit              i2c;
    bit              sync;  // decoded by the synchronous decoder
    int unsigned     data_bits;
    int unsigned     parity;
    bit              stop2;
    int unsigned     word_bits;
    bit              msb_first;
    int unsigned     period;
    int unsigned     frames;
    longint unsigned start_word;

    // Draws a phase. Plain draws replace randomize(), whose solver calls set the
    // pace of this testbench.
    function void draw();
      int unsigned pick;
      kind = $urandom_range(0, 4);
      enhanced = 1'($urandom());
      data_bits = $urandom_range(5, 9);
      parity = $urandom_range(0, 4);
      stop2 = 1'($urandom());
      pick = $urandom_range(0, 9);
      word_bits = pick < 4 ? $urandom_range(4, 8) : pick < 8 ? $urandom_range(9, 31) : 32;
      msb_first = 1'($urandom());
      pick = $urandom_range(0, 9);
      period = pick < 4 ? $urandom_range(6, 9) :
          pick < 8 ? $urandom_range(10, 40) : $urandom_range(41, 120);
      frames = $urandom_range(2, 10);
      derive();
    endfunction

    function void derive();
      spi  = kind == 1;
      can  = kind == 2;
      lin  = kind == 3;
      i2c  = kind == 4;
      sync = spi || i2c;
    endfunction

    function slot_cfg_t slot_cfg();
      slot_cfg_t cfg;
      cfg = '0;
      cfg.proto = spi ? PROTO_SPI : can ? PROTO_CAN : lin ? PROTO_LIN : i2c ? PROTO_I2C : PROTO_UART;
      cfg.lin_enhanced = enhanced;
      cfg.period = {PeriodIntW'(period), FracW'(0)};
      cfg.sample_point = {PeriodIntW'(period / 2), FracW'(0)};
      cfg.sjw = SjwW'(1);
      cfg.uart_data_bits = 4'(data_bits);
      cfg.uart_parity = parity_e'(parity);
      cfg.uart_stop2 = stop2;
      cfg.spi_word_bits = 6'(word_bits);
      cfg.spi_msb_first = msb_first;
      cfg.spi_cpol = 1'($urandom_range(0, 1));
      cfg.spi_cpha = 1'($urandom_range(0, 1));
      return cfg;
    endfunction
  endclass

  // ONE UART FRAME
  class uart_frame;
    bit [8:0] data;
    bit       zero_data;
    bit       bad_parity;
    bit [1:0] stop_low;
    bit       stray;

    function void draw();
      data = 9'($urandom());
      zero_data = $urandom_range(0, 99) < 15;
      bad_parity = $urandom_range(0, 99) < 15;
      stop_low = $urandom_range(0, 99) < 70 ? 2'd0 : 2'($urandom_range(1, 3));
      stray = $urandom_range(0, 99) < 10;
      derive();
    endfunction

    function void derive();
      if (zero_data) data = '0;
    endfunction
  endclass

  // ONE SPI FRAME
  class spi_frame;
    int unsigned words;
    int unsigned partial;
    bit          rate_error;
    int unsigned error_bit;
    int unsigned after_error;
    bit          second_error;
    bit          bit_at_assert;
    bit          truncate;
    bit          data          [];

    function void draw();
      int unsigned pick;
      pick = $urandom_range(0, 7);
      words = pick == 0 ? 0 : pick < 7 ? $urandom_range(1, 3) : $urandom_range(14, 20);
      partial = $urandom_range(0, 4) < 3 ? 0 : $urandom_range(1, 31);
      rate_error = $urandom_range(0, 99) < 20;
      error_bit = $urandom_range(0, 200);
      after_error = $urandom_range(0, 4);
      second_error = 1'($urandom());
      bit_at_assert = $urandom_range(0, 99) < 30;
      truncate = $urandom_range(0, 99) < 5;
      derive();
    endfunction

    function void derive();
      data = new[words * 40 + 40];
      foreach (data[i]) data[i] = 1'($urandom_range(0, 1));
    endfunction
  endclass

  // ONE CAN FRAME
  typedef enum int {
    CAN_OK,
    CAN_BAD_STUFF,
    CAN_BAD_CRC,
    CAN_BAD_CRC_DELIM,
    CAN_NO_ACK,
    CAN_BAD_ACK_DELIM,
    CAN_BAD_EOF
  } can_fault_e;

  class can_frame;
    bit                 extended;
    bit          [28:0] id;
    bit                 rtr;
    bit          [ 3:0] dlc;
    bit          [63:0] data;
    can_fault_e         fault;
    int unsigned        fault_index;
    int unsigned        idle_bits;
    bit                 same_bits;
    bit                 overload;

    function void draw();
      int unsigned pick;
      extended = 1'($urandom());
      id = 29'($urandom());
      rtr = $urandom_range(0, 99) < 20;
      dlc = 4'($urandom());
      data = {$urandom(), $urandom()};
      pick = $urandom_range(0, 99);
      fault = pick < 60 ? CAN_OK : pick < 68 ? CAN_BAD_STUFF : pick < 76 ? CAN_BAD_CRC
            : pick < 82 ? CAN_BAD_CRC_DELIM : pick < 88 ? CAN_NO_ACK
            : pick < 94 ? CAN_BAD_ACK_DELIM : CAN_BAD_EOF;
      fault_index = $urandom_range(0, 6);
      idle_bits = $urandom_range(0, 6);
      same_bits = $urandom_range(0, 99) < 30;
      overload = $urandom_range(0, 99) < 15;
      derive();
    endfunction

    // Long runs of equal bits give many stuff bits, one after the CRC included.
    function void derive();
      if (same_bits) begin
        id   = $urandom_range(0, 1) ? '0 : '1;
        data = $urandom_range(0, 1) ? '0 : '1;
      end
    endfunction
  endclass

  // ONE LIN FRAME
  class lin_frame;
    bit [ 5:0] id;
    bit [63:0] data;
    bit        bad_sync;
    bit        bad_parity;
    bit        bad_checksum;
    bit [10:0] stop_low;

    function void draw();
      id = 6'($urandom());
      data = {$urandom(), $urandom()};
      bad_sync = $urandom_range(0, 99) < 8;
      bad_parity = $urandom_range(0, 99) < 10;
      bad_checksum = $urandom_range(0, 99) < 12;
      stop_low = $urandom_range(0, 99) < 85 ? 11'd0 : 11'($urandom_range(1, 2047));
      derive();
    endfunction

    // Low stop bits after a bad sync byte must stay silent, so they are drawn often.
    function void derive();
      if (bad_sync && $urandom_range(0, 1) == 1) stop_low[0] = 1;
    endfunction
  endclass

  // ONE I2C TRANSFER, POSSIBLY WITH REPEATED STARTS
  typedef enum int {
    I2C_END_STOP,
    I2C_END_PARTIAL,
    I2C_END_RATE,
    I2C_END_RESTART,
    I2C_END_ADDRESS_STOP
  } i2c_end_e;

  class i2c_transfer;
    bit                ten_bit;
    bit          [9:0] address;
    bit                read;
    bit          [8:0] acks;
    int unsigned       bytes;
    i2c_end_e          ending;
    int unsigned       partial_bits;
    bit          [7:0] data         [];
    int unsigned       stop_after;  // address byte bits before a STOP
    bit                second_stop;

    function void draw();
      int unsigned pick;
      ten_bit = $urandom_range(0, 99) < 25;
      // 7-bit addresses 1111xxx are reserved
      do address = 10'($urandom()); while (!ten_bit && address[6:3] == 4'b1111);
      read = 1'($urandom());
      acks = 9'($urandom());
      pick = $urandom_range(0, 8);
      bytes = pick < 2 ? 0 : pick < 8 ? $urandom_range(1, 4) : $urandom_range(16, 18);
      pick = $urandom_range(0, 99);
      ending = pick < 55 ? I2C_END_STOP : pick < 70 ? I2C_END_PARTIAL
             : pick < 80 ? I2C_END_RATE : I2C_END_RESTART;
      partial_bits = $urandom_range(1, 8);
      // Extra draws only under the plusarg, so default runs keep their streams
      if ($test$plusargs("i2c_address_stops") && $urandom_range(0, 2) == 0) begin
        ending = I2C_END_ADDRESS_STOP;
        stop_after = $urandom_range(0, 8);
        second_stop = 1'($urandom());
      end
      derive();
    endfunction

    function void derive();
      data = new[bytes];
      foreach (data[i]) data[i] = 8'($urandom_range(0, 255));
    endfunction
  endclass

  // GENERATOR AND REFERENCE
  // Every event carries the output that the specification asks for. Restarts
  // are applied afterwards: from the restart word on, every event up to the next
  // frame start (start bit or CS assert) is expected to produce nothing.
  class dec_gen;
    int unsigned     spc;
    dec_event        events                                                                     [$];
    phase_cfg        phases                                                                     [$];
    longint unsigned restart_words                                                              [$];
    bit              reset_at[longint unsigned];
    bit              cut_at[longint unsigned];
    int unsigned     markers_in_word[longint unsigned];
    longint unsigned cursor;
    longint unsigned last_decision;
    bit              any_decision;
    int unsigned     frame_count;
    int unsigned     can_recessive;  // recessive decisions since the last dominant one
    bit              can_open;  // a CAN frame is open
    int              can_seed;  // own stream for the frame-start flags and glitches
    int unsigned     can_starts;
    int unsigned     can_short_starts;  // after fewer than CanIdleBits recessive decisions
    int unsigned     can_flags_open[2];  // flagged decisions in a frame, by value
    int unsigned     can_flags_idle;  // flagged recessive decisions while idle
    int unsigned     can_glitches;  // unflagged dominant decisions after the idle
    bit              i2c_partial;  // last transfer left a byte open
    bit              i2c_tight;  // the next START follows at once
    bit              any_start;
    longint unsigned last_start_word;

    function new(int unsigned spc_value);
      spc = spc_value;
      cursor = 0;
      any_decision = 0;
      any_start = 0;
      i2c_tight = 0;
      frame_count = 0;
      // The CAN flag draws keep to their own stream, so the other protocols
      // see the same stimulus as before for a given seed.
      if (!$value$plusargs("verilator+seed+%d", can_seed)) can_seed = 1;
      $display("tb_dec: CAN flag stream seeded with %0d", can_seed);
      can_starts = 0;
      can_short_starts = 0;
      can_flags_open = '{0, 0};
      can_flags_idle = 0;
      can_glitches = 0;
    endfunction

    function longint unsigned word_of(longint unsigned sample);
      return sample / spc;
    endfunction

    function int unsigned pos_of(longint unsigned sample);
      return int'(sample % spc);
    endfunction

    // Markers beyond two in one word are moved to the next word.
    function longint unsigned add_marker(longint unsigned sample, marker_kind_e kind,
                                         fe_marker_t exp_marker, bit starts_frame);
      dec_event ev;
      if (sample < cursor) sample = cursor;
      if (markers_in_word.exists(word_of(sample)) && markers_in_word[word_of(sample)] >= 2) begin
        sample = (word_of(sample) + 1) * spc;
      end
      if (starts_frame) begin
        any_start = 1;
        last_start_word = word_of(sample);
      end
      if (markers_in_word.exists(word_of(sample))) markers_in_word[word_of(sample)]++;
      else markers_in_word[word_of(sample)] = 1;
      ev = new;
      ev.sample = sample;
      ev.is_marker = 1;
      ev.kind = kind;
      ev.starts_frame = starts_frame;
      ev.exp_lane = '0;
      ev.exp_marker = exp_marker;
      if (exp_marker.valid) ev.exp_marker.pos = PosW'(pos_of(sample));
      events.push_back(ev);
      cursor = sample;
      return sample;
    endfunction

    // Decisions keep the floor of 6 samples.
    function longint unsigned add_decision(longint unsigned sample, bit value, bit sof,
                                           fe_lane_t exp_lane, fe_marker_t exp_marker);
      dec_event ev;
      if (sample < cursor) sample = cursor;
      if (any_decision && sample < last_decision + DecisionFloor) begin
        sample = last_decision + DecisionFloor;
      end
      ev = new;
      ev.sample = sample;
      ev.is_marker = 0;
      ev.value = value;
      ev.sof = sof;
      ev.starts_frame = sof;
      ev.exp_lane = exp_lane;
      ev.exp_lane.pos = PosW'(pos_of(sample));
      ev.exp_marker = exp_marker;
      if (exp_marker.valid) ev.exp_marker.pos = PosW'(pos_of(sample));
      events.push_back(ev);
      cursor = sample;
      last_decision = sample;
      any_decision = 1;
      return sample;
    endfunction

    function longint unsigned bit_gap(int unsigned period);
      int jitter;
      jitter = $urandom_range(0, 2) - 1;
      if (int'(period) + jitter < int'(DecisionFloor)) return DecisionFloor;
      return longint'(int'(period) + jitter);
    endfunction

    // Restart inside the frame that began at first_sample, by commit or by reset.
    function void maybe_cut(longint unsigned first_sample);
      longint unsigned word;
      if ($urandom_range(0, 99) >= 15) return;
      word = word_of(first_sample) + $urandom_range(1, 1 + word_of(cursor - first_sample));
      if (word > word_of(cursor)) return;
      restart_words.push_back(word);
      if ($urandom_range(0, 2) == 0) reset_at[word] = 1;
      else cut_at[word] = 1;
    endfunction

    function void uart_frame_events(phase_cfg cfg);
      uart_frame frame;
      fe_lane_t lane;
      fe_marker_t start;
      fe_marker_t none;
      longint unsigned t;
      longint unsigned first;
      bit parity_bit;
      bit all_zero;
      bit reported;
      bit value;
      int stops;

      frame = new;
      frame.draw();
      frame_count++;
      none = '0;
      start = '0;
      start.valid = 1;
      start.frame_start = 1;
      start.field = FIELD_NONE;

      // start bit
      t = cursor + $urandom_range(DecisionFloor, DecisionFloor + 3 * cfg.period);
      lane = '0;
      t = add_decision(t, 0, 1, lane, start);
      first = t;

      // data, least significant bit first
      all_zero = 1;
      for (int i = 0; i < int'(cfg.data_bits); i++) begin
        value = frame.data[i];
        lane = '0;
        lane.valid = 1;
        lane.field = UART_DATA;
        lane.value = value;
        lane.weight = WeightW'(i);
        lane.width_m1 = WeightW'(cfg.data_bits - 1);
        lane.first = i == 0;
        lane.last = i == int'(cfg.data_bits) - 1;
        if (value) all_zero = 0;
        t = add_decision(t + bit_gap(cfg.period), value, 0, lane, none);
      end

      // parity
      if (cfg.parity != 0) begin
        parity_bit = 0;
        for (int i = 0; i < int'(cfg.data_bits); i++) parity_bit ^= frame.data[i];
        case (cfg.parity)
          1: ;
          2: parity_bit = !parity_bit;
          3: parity_bit = 1;
          default: parity_bit = 0;
        endcase
        value = parity_bit ^ frame.bad_parity;
        lane = '0;
        lane.valid = 1;
        lane.field = UART_PARITY;
        lane.value = value;
        lane.first = 1;
        lane.last = 1;
        lane.err_valid = frame.bad_parity;
        lane.err_field = frame.bad_parity ? UART_PARITY_ERR : FIELD_NONE;
        if (value) all_zero = 0;
        t = add_decision(t + bit_gap(cfg.period), value, 0, lane, none);
      end

      // stop bits
      reported = 0;
      stops = cfg.stop2 ? 2 : 1;
      for (int i = 0; i < stops; i++) begin
        value = !frame.stop_low[i];
        lane  = '0;
        if (!value && !reported) begin
          lane.err_valid = 1;
          lane.err_field = all_zero ? UART_BREAK : UART_FRAME_ERR;
          reported = 1;
        end
        t = add_decision(t + bit_gap(cfg.period), value, 0, lane, none);
      end

      // a decision outside any frame is ignored
      if (frame.stray) begin
        lane = '0;
        t = add_decision(t + bit_gap(cfg.period), 1'($urandom_range(0, 1)), 0, lane, none);
      end

      maybe_cut(first);
    endfunction

    function void spi_bit(int unsigned index, bit value, phase_cfg cfg);
      fe_lane_t lane;
      fe_marker_t none;
      int unsigned word;
      int unsigned offset;
      none = '0;
      word = index / cfg.word_bits;
      offset = index % cfg.word_bits;
      lane = '0;
      lane.valid = 1;
      lane.field = SPI_WORD;
      lane.occurrence = OccW'(word > 15 ? 15 : word);
      lane.value = value;
      lane.weight = WeightW'(cfg.msb_first ? cfg.word_bits - 1 - offset : offset);
      lane.width_m1 = WeightW'(cfg.word_bits - 1);
      lane.first = offset == 0;
      lane.last = offset == cfg.word_bits - 1;
      lane.msb_first = cfg.msb_first;
      void'(add_decision(cursor + bit_gap(cfg.period), value, 0, lane, none));
    endfunction

    function void ignored_bit(phase_cfg cfg);
      fe_lane_t   lane;
      fe_marker_t none;
      lane = '0;
      none = '0;
      void'(add_decision(cursor + bit_gap(cfg.period), 1'($urandom_range(0, 1)), 0, lane, none));
    endfunction

    function fe_marker_t abort_marker(field_id_e id);
      fe_marker_t marker;
      marker = '0;
      marker.valid = 1;
      marker.abort = 1;
      marker.field = id;
      return marker;
    endfunction

    // Returns 0 when the frame was cut short at the end of its phase.
    function bit spi_frame_events(phase_cfg cfg, bit last_in_phase);
      spi_frame frame;
      fe_marker_t start;
      fe_marker_t none;
      fe_lane_t lane;
      longint unsigned first;
      int unsigned bits;
      int unsigned sent;

      frame = new;
      frame.draw();
      frame_count++;
      none = '0;
      start = '0;
      start.valid = 1;
      start.frame_start = 1;
      start.field = FIELD_NONE;

      first = add_marker(cursor + $urandom_range(1, 3 * cfg.period), MARK_CS_ASSERT, start, 1);
      bits = frame.words * cfg.word_bits + (frame.partial % cfg.word_bits);
      sent = 0;

      // first bit on the CS assert sample is taken after the marker
      if (frame.bit_at_assert && bits > 0 && (!any_decision || last_decision + DecisionFloor <= first)) begin
        lane = '0;
        lane.valid = 1;
        lane.field = SPI_WORD;
        lane.value = frame.data[0];
        lane.weight = WeightW'(cfg.msb_first ? cfg.word_bits - 1 : 0);
        lane.width_m1 = WeightW'(cfg.word_bits - 1);
        lane.first = 1;
        lane.last = cfg.word_bits == 1;
        lane.msb_first = cfg.msb_first;
        void'(add_decision(first, frame.data[0], 0, lane, none));
        sent = 1;
      end

      if (frame.rate_error && frame.error_bit < bits) begin
        while (sent < frame.error_bit) begin
          spi_bit(sent, frame.data[sent], cfg);
          sent++;
        end
        void'(add_marker(
            cursor + $urandom_range(1, 5), MARK_RATE_ERR, abort_marker(BITRATE_ERR), 0
        ));
        for (int i = 0; i < int'(frame.after_error); i++) ignored_bit(cfg);
        if (frame.second_error) begin
          void'(add_marker(
              cursor + $urandom_range(1, 5), MARK_RATE_ERR, abort_marker(BITRATE_ERR), 0
          ));
          ignored_bit(cfg);
        end
        if (last_in_phase && frame.truncate) return 0;
        void'(add_marker(cursor + $urandom_range(1, cfg.period), MARK_CS_RELEASE, none, 0));
      end else begin
        while (sent < bits) begin
          spi_bit(sent, frame.data[sent], cfg);
          sent++;
        end
        if (last_in_phase && frame.truncate) return 0;
        void'(add_marker(
            cursor + $urandom_range(
                1, cfg.period
            ),
            MARK_CS_RELEASE,
            (bits % cfg.word_bits) != 0 ? abort_marker(
                SPI_CS_ABORT
            ) : none,
            0
        ));
      end

      maybe_cut(first);
      return 1;
    endfunction

    // Decisions and rate errors before the first CS assert of a phase
    function void spi_preamble(phase_cfg cfg);
      fe_marker_t none;
      none = '0;
      for (int i = 0; i < $urandom_range(0, 4); i++) ignored_bit(cfg);
      if ($urandom_range(0, 3) == 0) begin
        void'(add_marker(cursor + $urandom_range(1, 5), MARK_RATE_ERR, none, 0));
      end
      if ($urandom_range(0, 3) == 0) begin
        void'(add_marker(cursor + $urandom_range(1, 5), MARK_CS_RELEASE, none, 0));
      end
    endfunction

    // CAN bits, one decision per bit period, as on the bus
    function fe_lane_t can_lane(field_id_e id, bit value, int weight, int width_m1, bit first,
                                bit last);
      fe_lane_t lane;
      lane = '0;
      lane.valid = 1;
      lane.field = id;
      lane.value = value;
      lane.weight = WeightW'(weight);
      lane.width_m1 = WeightW'(width_m1);
      lane.first = first;
      lane.last = last;
      lane.msb_first = 1;
      return lane;
    endfunction

    function bit can_draw(int unsigned one_in);
      return ($unsigned($random(can_seed)) % one_in) == 0;
    endfunction

    // Bit recovery flags only the start of frame, which is set by the caller.
    // Every other flag is drawn at random where the decoder must ignore it:
    // on any decision inside a frame, and on recessive decisions while idle.
    function void can_bit(bit value, fe_lane_t lane, fe_marker_t marker, int unsigned period);
      bit flag;
      flag = can_open ? can_draw(6) : value && can_draw(3);
      if (flag && can_open) can_flags_open[value]++;
      else if (flag) can_flags_idle++;
      void'(add_decision(cursor + bit_gap(period), value, flag, lane, marker));
      events[events.size()-1].starts_frame = 0;
      can_recessive = value ? can_recessive + 1 : 0;
    endfunction

    function void can_idle(int unsigned count, bit value, int unsigned period);
      fe_lane_t   lane;
      fe_marker_t none;
      lane = '0;
      none = '0;
      for (int i = 0; i < int'(count); i++) can_bit(value, lane, none, period);
    endfunction

    // Error flag, error delimiter and intermission after a fault
    function void can_error_tail(int unsigned period);
      can_open = 0;
      can_idle(6, 0, period);
      can_idle(9, 1, period);
    endfunction

    function void can_frame_events(phase_cfg cfg);
      can_frame          frame;
      bit                bits       [$];
      fe_lane_t          lanes      [$];
      fe_lane_t          lane;
      fe_marker_t        none;
      fe_marker_t        start;
      fe_marker_t        stop;
      bit         [14:0] crc;
      bit         [10:0] base;
      bit                run_value;
      int                run_length;
      int                stuff_seen;
      int                bytes;
      int                crc_start;

      frame = new;
      frame.draw();
      frame_count++;
      none = '0;
      start = '0;
      start.valid = 1;
      start.frame_start = 1;
      start.field = FIELD_NONE;
      stop = '0;
      stop.valid = 1;
      stop.abort = 1;
      stop.field = FIELD_NONE;

      // bus idle before the start of frame
      can_idle(frame.idle_bits, 1, cfg.period);
      while (can_recessive < CanIdleBits) can_idle(1, 1, cfg.period);

      // An unflagged dominant decision after the idle is no start of frame.
      // Now and then the flagged one follows it after less than the idle,
      // because the decoder must start on the flag and keep no count.
      if (can_draw(5)) begin
        can_glitches++;
        can_idle(1, 0, cfg.period);
        if (can_draw(2)) begin
          can_idle(1 + $unsigned($random(can_seed)) % (CanIdleBits - 1), 1, cfg.period);
        end else begin
          while (can_recessive < CanIdleBits) can_idle(1, 1, cfg.period);
        end
      end
      if (can_recessive < CanIdleBits) can_short_starts++;

      // fields before stuffing
      bits.push_back(0);
      lanes.push_back(can_lane(CAN_SOF, 0, 0, 0, 1, 1));
      base = frame.extended ? frame.id[28:18] : frame.id[10:0];
      for (int k = 0; k < 11; k++) begin
        bits.push_back(base[10-k]);
        lanes.push_back(can_lane(CAN_ID, base[10-k], 28 - k, 28, k == 0, 0));
      end
      lane = '0;
      bits.push_back(frame.extended ? 1'b1 : frame.rtr);
      lanes.push_back(lane);
      bits.push_back(frame.extended);
      lanes.push_back(can_lane(CAN_IDE, frame.extended, 0, 0, 1, 1));
      if (frame.extended) begin
        for (int k = 0; k < 18; k++) begin
          bits.push_back(frame.id[17-k]);
          lanes.push_back(can_lane(CAN_ID, frame.id[17-k], 17 - k, 28, 0, k == 17));
        end
        bits.push_back(frame.rtr);
        lanes.push_back(can_lane(CAN_RTR, frame.rtr, 0, 0, 1, 1));
        bits.push_back(0);
        lanes.push_back(can_lane(CAN_SRR, 1, 0, 0, 1, 1));
        bits.push_back(0);
        lanes.push_back(lane);
      end else begin
        bits.push_back(0);
        lanes.push_back(can_lane(CAN_RTR, frame.rtr, 0, 0, 1, 1));
      end
      for (int k = 0; k < 4; k++) begin
        bits.push_back(frame.dlc[3-k]);
        lanes.push_back(can_lane(CAN_DLC, frame.dlc[3-k], 3 - k, 3, k == 0, k == 3));
      end
      bytes = frame.rtr ? 0 : (frame.dlc > 8 ? 8 : int'(frame.dlc));
      for (int b = 0; b < bytes; b++) begin
        for (int k = 0; k < 8; k++) begin
          bit value;
          value = frame.data[8*b+7-k];
          bits.push_back(value);
          lane = can_lane(CAN_DATA, value, 7 - k, 7, k == 0, k == 7);
          lane.occurrence = OccW'(b);
          lanes.push_back(lane);
        end
      end

      // CRC-15, polynomial 0x4599, over the start of frame to the end of data
      crc = '0;
      foreach (bits[n]) begin
        bit feedback;
        feedback = bits[n] ^ crc[14];
        crc = {crc[13:0], 1'b0};
        if (feedback) crc = crc ^ 15'h4599;
      end
      if (frame.fault == CAN_BAD_CRC) crc[frame.fault_index] = !crc[frame.fault_index];
      crc_start = bits.size();
      for (int k = 0; k < 15; k++) begin
        bits.push_back(crc[14-k]);
        lanes.push_back(can_lane(CAN_CRC, crc[14-k], 14 - k, 14, k == 0, k == 14));
      end
      if (frame.fault == CAN_BAD_CRC) begin
        lanes[bits.size()-1].err_valid = 1;
        lanes[bits.size()-1].err_field = CAN_CRC_ERR;
      end

      // stuffed part on the bus
      run_value  = 0;
      run_length = 0;
      stuff_seen = 0;
      for (int n = 0; n <= bits.size(); n++) begin
        if (run_length == 5) begin
          if (frame.fault == CAN_BAD_STUFF && stuff_seen == int'(frame.fault_index % 3)) begin
            lane = '0;
            lane.err_valid = 1;
            lane.err_field = CAN_STUFF_ERR;
            can_bit(run_value, lane, stop, cfg.period);
            can_error_tail(cfg.period);
            return;
          end
          lane = '0;
          can_bit(!run_value, lane, none, cfg.period);
          stuff_seen++;
          run_value  = !run_value;
          run_length = 1;
        end
        if (n == bits.size()) break;
        can_bit(bits[n], lanes[n], n == 0 ? start : none, cfg.period);
        if (n == 0) begin
          events[events.size()-1].sof = 1;
          events[events.size()-1].starts_frame = 1;
          can_open = 1;
          can_starts++;
        end
        // A CRC error ends the frame at the last CRC bit, before a stuff bit that may follow.
        if (frame.fault == CAN_BAD_CRC && n == bits.size() - 1) can_open = 0;
        if (n > 0 && bits[n] == run_value) run_length++;
        else run_length = 1;
        run_value = bits[n];
      end
      if (frame.fault == CAN_BAD_CRC) begin
        can_error_tail(cfg.period);
        return;
      end

      // delimiters, acknowledge and end of frame
      lane = '0;
      if (frame.fault == CAN_BAD_CRC_DELIM) begin
        lane.err_valid = 1;
        lane.err_field = CAN_FORM_ERR;
        can_bit(0, lane, stop, cfg.period);
        can_error_tail(cfg.period);
        return;
      end
      can_bit(1, lane, none, cfg.period);
      if (frame.fault == CAN_NO_ACK) begin
        lane = can_lane(CAN_ACK, 1, 0, 0, 1, 1);
        lane.err_valid = 1;
        lane.err_field = CAN_ACK_ERR;
        can_bit(1, lane, none, cfg.period);
        can_error_tail(cfg.period);
        return;
      end
      can_bit(0, can_lane(CAN_ACK, 0, 0, 0, 1, 1), none, cfg.period);
      lane = '0;
      if (frame.fault == CAN_BAD_ACK_DELIM) begin
        lane.err_valid = 1;
        lane.err_field = CAN_FORM_ERR;
        can_bit(0, lane, stop, cfg.period);
        can_error_tail(cfg.period);
        return;
      end
      can_bit(1, lane, none, cfg.period);
      for (int k = 0; k < 7; k++) begin
        // A dominant last bit starts an overload frame and is no error.
        if (frame.fault == CAN_BAD_EOF && k == 6 && frame.fault_index == 6) begin
          can_bit(0, can_lane(CAN_EOF, 0, 0, 6, 0, 1), none, cfg.period);
          can_open = 0;
          can_idle(6, 0, cfg.period);
          can_idle(9, 1, cfg.period);
          return;
        end
        if (frame.fault == CAN_BAD_EOF && k == int'(frame.fault_index)) begin
          lane = '0;
          lane.err_valid = 1;
          lane.err_field = CAN_FORM_ERR;
          can_bit(0, lane, stop, cfg.period);
          can_error_tail(cfg.period);
          return;
        end
        can_bit(1, can_lane(CAN_EOF, 1, 6 - k, 6, k == 0, k == 6), none, cfg.period);
      end
      can_open = 0;
      // An overload flag starts after only 8 recessive bits, so bit recovery does not flag it.
      if (frame.overload) begin
        can_idle(6, 0, cfg.period);
        can_idle(9, 1, cfg.period);
      end else begin
        can_idle($urandom_range(1, 2), 1, cfg.period);
      end
    endfunction

    // One LIN byte on the bus: start bit, eight data bits least significant first, stop bit
    function void lin_byte(bit [7:0] value, field_id_e id, int occurrence, bit expect_bits,
                           bit stop_low, field_id_e error, phase_cfg cfg);
      fe_lane_t   lane;
      fe_marker_t none;
      none = '0;
      lane = '0;
      void'(add_decision(cursor + bit_gap(cfg.period) * $urandom_range(1, 3), 0, 1, lane, none));
      events[events.size()-1].starts_frame = 0;
      for (int k = 0; k < 8; k++) begin
        lane = '0;
        if (expect_bits) begin
          lane.valid = 1;
          lane.field = id;
          lane.occurrence = OccW'(occurrence);
          lane.value = value[k];
          lane.weight = WeightW'(k);
          lane.width_m1 = 7;
          lane.first = k == 0;
          lane.last = k == 7;
          if (k == 7 && error != FIELD_NONE) begin
            lane.err_valid = 1;
            lane.err_field = error;
          end
        end
        void'(add_decision(cursor + bit_gap(cfg.period), value[k], 0, lane, none));
      end
      lane = '0;
      if (expect_bits && stop_low) begin
        lane.err_valid = 1;
        lane.err_field = LIN_FRAME_ERR;
      end
      void'(add_decision(cursor + bit_gap(cfg.period), !stop_low, 0, lane, none));
    endfunction

    function void lin_frame_events(phase_cfg cfg);
      lin_frame              frame;
      fe_marker_t            start;
      fe_lane_t              lane;
      fe_marker_t            none;
      longint unsigned       first;
      longint unsigned       break_end;
      bit              [7:0] pid;
      bit              [7:0] sync;
      bit              [8:0] sum;
      bit              [7:0] checksum;
      bit                    open;
      int                    length;

      frame = new;
      frame.draw();
      frame_count++;
      none = '0;
      start = '0;
      start.valid = 1;
      start.frame_start = 1;
      start.field = LIN_BREAK;

      // The break reads as a zero byte with a low stop bit, and no frame is open yet.
      lane = '0;
      void'(add_decision(cursor + $urandom_range(DecisionFloor, 3 * cfg.period), 0, 1, lane, none));
      events[events.size()-1].starts_frame = 0;
      for (int k = 0; k < 9; k++)
      void'(add_decision(cursor + bit_gap(cfg.period), 0, 0, lane, none));
      break_end = cursor + $urandom_range(1, 4 * cfg.period);
      // +lin_idle_markers puts an idle marker, which LIN ignores, ahead of some break ends
      if ($test$plusargs("lin_idle_markers") && $urandom_range(0, 1) == 0) begin
        void'(add_marker(break_end, MARK_IDLE, none, 0));
      end
      first = add_marker(break_end, MARK_BREAK_END, start, 1);

      sync  = frame.bad_sync ? 8'h55 ^ (8'h1 << $urandom_range(0, 7)) : 8'h55;
      lin_byte(sync, LIN_SYNC, 0, 1, frame.stop_low[0], frame.bad_sync ? LIN_SYNC_ERR : FIELD_NONE,
               cfg);
      // A bad sync byte closes the frame, so its stop bit reports nothing.
      if (frame.bad_sync) events[events.size()-1].exp_lane.err_valid = 0;
      // A low stop bit closes the frame as well.
      open = !frame.bad_sync && !frame.stop_low[0];

      pid[5:0] = frame.id;
      pid[6] = frame.id[0] ^ frame.id[1] ^ frame.id[2] ^ frame.id[4];
      pid[7] = !(frame.id[1] ^ frame.id[3] ^ frame.id[4] ^ frame.id[5]);
      if (frame.bad_parity) pid[7] = !pid[7];
      lin_byte(pid, LIN_PID, 0, open, frame.stop_low[1],
               frame.bad_parity ? LIN_PARITY_ERR : FIELD_NONE, cfg);
      open = open && !frame.stop_low[1];

      length = frame.id < 32 ? 2 : frame.id < 48 ? 4 : 8;
      sum = (cfg.enhanced && frame.id < 60) ? {1'b0, pid} : '0;
      for (int b = 0; b < length; b++) begin
        bit [7:0] value;
        value = frame.data[8*b+:8];
        sum   = sum + value;
        if (sum[8]) sum = sum - 255;
        lin_byte(value, LIN_DATA, b, open, frame.stop_low[2+b], FIELD_NONE, cfg);
        open = open && !frame.stop_low[2+b];
      end
      checksum = ~sum[7:0];
      if (frame.bad_checksum) checksum = checksum ^ (8'h1 << $urandom_range(0, 7));
      lin_byte(checksum, LIN_CHECKSUM, 0, open, frame.stop_low[10],
               frame.bad_checksum ? LIN_CHECKSUM_ERR : FIELD_NONE, cfg);
      maybe_cut(first);
    endfunction

    function fe_lane_t i2c_lane(field_id_e id, bit value, int weight, int width_m1, bit first,
                                bit last, int occurrence);
      fe_lane_t lane;
      lane = '0;
      lane.valid = 1;
      lane.field = id;
      lane.occurrence = OccW'(occurrence > 15 ? 15 : occurrence);
      lane.value = value;
      lane.weight = WeightW'(weight);
      lane.width_m1 = WeightW'(width_m1);
      lane.first = first;
      lane.last = last;
      lane.msb_first = 1;
      return lane;
    endfunction

    function void i2c_bit(bit value, fe_lane_t lane, phase_cfg cfg);
      fe_marker_t none;
      none = '0;
      void'(add_decision(cursor + bit_gap(cfg.period), value, 0, lane, none));
    endfunction

    // Returns 1 when the transfer ended with a repeated START.
    function bit i2c_transfer_events(phase_cfg cfg, bit repeated);
      i2c_transfer           transfer;
      fe_marker_t            marker;
      fe_lane_t              lane;
      bit              [7:0] first_byte;
      int                    acks;
      int                    bits_in_byte;
      int                    address_bits;
      longint unsigned       first;

      transfer = new;
      transfer.draw();
      frame_count++;

      // START or repeated START
      marker = '0;
      marker.valid = 1;
      marker.frame_start = 1;
      marker.field = repeated ? I2C_RESTART : I2C_START;
      // A repeated START right after an empty START can share its word.
      first = add_marker(
          cursor + (i2c_tight ? $urandom_range(
              2, 6
          ) : $urandom_range(
              1, 2 * cfg.period
          )),
          repeated ? MARK_RESTART : MARK_START,
          marker,
          1
      );
      i2c_tight = transfer.ending == I2C_END_RESTART && $urandom_range(0, 3) == 0;

      // address
      if (transfer.ten_bit) first_byte = {5'b11110, transfer.address[9:8], transfer.read};
      else first_byte = {transfer.address[6:0], transfer.read};
      if (transfer.ending == I2C_END_ADDRESS_STOP) begin
        i2c_address_stop(transfer, first_byte, first, cfg);
        return 0;
      end
      // A repeated START may cut the address short.
      address_bits = transfer.ending == I2C_END_RESTART && transfer.partial_bits <= 6 ?
          int'(transfer.partial_bits) : 7;
      if (i2c_tight) address_bits = 0;
      for (int k = 0; k < address_bits; k++) begin
        if (transfer.ten_bit && k >= 5)
          lane = i2c_lane(I2C_ADDR, first_byte[7-k], 14 - k, 9, 0, 0, 0);
        else
          lane = i2c_lane(
              I2C_ADDR, first_byte[7-k], 6 - k, 6, k == 0, k == 6 && !transfer.ten_bit, 0
          );
        i2c_bit(first_byte[7-k], lane, cfg);
      end
      if (address_bits < 7) begin
        i2c_partial = address_bits > 0;
        maybe_cut(first);
        return 1;
      end
      i2c_partial = 0;
      i2c_bit(transfer.read, i2c_lane(I2C_RW, transfer.read, 0, 0, 1, 1, 0), cfg);
      acks = 0;
      i2c_bit(transfer.acks[0], i2c_lane(I2C_ACK, transfer.acks[0], 0, 0, 1, 1, acks), cfg);
      acks++;
      if (transfer.ten_bit && !transfer.read) begin
        for (int k = 0; k < 8; k++) begin
          i2c_bit(transfer.address[7-k], i2c_lane(
                  I2C_ADDR, transfer.address[7-k], 7 - k, 9, 0, k == 7, 0), cfg);
        end
        i2c_bit(transfer.acks[1], i2c_lane(I2C_ACK, transfer.acks[1], 0, 0, 1, 1, acks), cfg);
        acks++;
      end

      // data bytes
      foreach (transfer.data[b]) begin
        for (int k = 0; k < 8; k++) begin
          i2c_bit(transfer.data[b][7-k], i2c_lane(
                  I2C_DATA, transfer.data[b][7-k], 7 - k, 7, k == 0, k == 7, b), cfg);
        end
        i2c_bit(transfer.acks[2+b%7], i2c_lane(I2C_ACK, transfer.acks[2+b%7], 0, 0, 1, 1, acks),
                cfg);
        acks++;
      end

      // ending
      bits_in_byte = 0;
      if (transfer.ending == I2C_END_PARTIAL || transfer.ending == I2C_END_RATE) begin
        for (int k = 0; k < int'(transfer.partial_bits); k++) begin
          bit value;
          value = 1'($urandom_range(0, 1));
          i2c_bit(value, i2c_lane(I2C_DATA, value, 7 - k, 7, k == 0, k == 7, int'(transfer.bytes)),
                  cfg);
        end
        bits_in_byte = int'(transfer.partial_bits) % 8;
      end
      if (transfer.ending == I2C_END_RATE) begin
        marker = '0;
        marker.valid = 1;
        marker.abort = 1;
        marker.field = BITRATE_ERR;
        void'(add_marker(cursor + $urandom_range(1, 5), MARK_RATE_ERR, marker, 0));
        lane = '0;
        for (int k = 0; k < $urandom_range(0, 3); k++) i2c_bit(1'($urandom_range(0, 1)), lane, cfg);
        bits_in_byte = 0;
      end
      maybe_cut(first);
      if (transfer.ending == I2C_END_RESTART) return 1;

      marker = '0;
      marker.valid = 1;
      marker.abort = bits_in_byte != 0;
      marker.field = I2C_STOP;
      void'(add_marker(cursor + $urandom_range(1, cfg.period), MARK_STOP, marker, 0));
      return 0;
    endfunction

    // STOP after 0 to 7 address bits or after the RW bit. It aborts while an
    // address instance is open: a 7-bit address ends at its seventh bit, and a
    // 10-bit one at A0 or at a RW bit of 1. A second STOP outside the transfer
    // gives its marker without an abort.
    function void i2c_address_stop(i2c_transfer transfer, bit [7:0] first_byte,
                                   longint unsigned first, phase_cfg cfg);
      fe_marker_t marker;
      fe_lane_t   lane;
      int         bits;
      bits = transfer.stop_after > 7 ? 7 : int'(transfer.stop_after);
      for (int k = 0; k < bits; k++) begin
        if (transfer.ten_bit && k >= 5)
          lane = i2c_lane(I2C_ADDR, first_byte[7-k], 14 - k, 9, 0, 0, 0);
        else
          lane = i2c_lane(
              I2C_ADDR, first_byte[7-k], 6 - k, 6, k == 0, k == 6 && !transfer.ten_bit, 0
          );
        i2c_bit(first_byte[7-k], lane, cfg);
      end
      if (transfer.stop_after == 8) begin
        i2c_bit(transfer.read, i2c_lane(I2C_RW, transfer.read, 0, 0, 1, 1, 0), cfg);
      end
      maybe_cut(first);
      marker = '0;
      marker.valid = 1;
      marker.field = I2C_STOP;
      marker.abort = (bits > 0 && bits < 7) || (transfer.ten_bit && transfer.stop_after == 7)
          || (transfer.ten_bit && !transfer.read && transfer.stop_after == 8);
      void'(add_marker(cursor + $urandom_range(1, cfg.period), MARK_STOP, marker, 0));
      i2c_partial = 0;
      if (transfer.second_stop) begin
        marker.abort = 0;
        void'(add_marker(cursor + $urandom_range(2, cfg.period + 2), MARK_STOP, marker, 0));
      end
    endfunction

    function void build(int unsigned num_phases);
      for (int p = 0; p < int'(num_phases); p++) begin
        phase_cfg cfg;
        cfg = new;
        cfg.draw();
        cfg.start_word = word_of(cursor) + $urandom_range(2, 5);
        cursor = cfg.start_word * spc + $urandom_range(0, spc - 1);
        phases.push_back(cfg);
        restart_words.push_back(cfg.start_word);
        if (cfg.spi) begin
          spi_preamble(cfg);
          for (int f = 0; f < int'(cfg.frames); f++) begin
            if (!spi_frame_events(cfg, f == int'(cfg.frames) - 1)) break;
          end
        end else if (cfg.i2c) begin
          bit repeated;
          repeated = 0;
          for (int f = 0; f < int'(cfg.frames); f++) repeated = i2c_transfer_events(cfg, repeated);
          if (repeated) begin
            fe_marker_t stop;
            stop = '0;
            stop.valid = 1;
            stop.abort = i2c_partial;
            stop.field = I2C_STOP;
            void'(add_marker(cursor + $urandom_range(1, cfg.period), MARK_STOP, stop, 0));
          end
        end else if (cfg.lin) begin
          for (int f = 0; f < int'(cfg.frames); f++) lin_frame_events(cfg);
        end else if (cfg.can) begin
          can_recessive = 0;
          can_open = 0;
          for (int f = 0; f < int'(cfg.frames); f++) can_frame_events(cfg);
        end else begin
          for (int f = 0; f < int'(cfg.frames); f++) uart_frame_events(cfg);
        end
        cursor = cursor + 1;
      end
      apply_restarts();
    endfunction

    function void apply_restarts();
      foreach (restart_words[r]) begin
        foreach (events[e]) begin
          if (events[e].sample < restart_words[r] * spc) continue;
          // The slot restart closes any I2C transfer, so the next START is no repeated START.
          if (events[e].starts_frame && events[e].is_marker && events[e].kind == MARK_RESTART) begin
            events[e].kind = MARK_START;
            events[e].exp_marker.field = I2C_START;
          end
          if (events[e].starts_frame) break;
          events[e].exp_lane.valid = 0;
          events[e].exp_lane.err_valid = 0;
          events[e].exp_marker = '0;
        end
      end
    endfunction

    function longint unsigned last_word();
      return word_of(cursor) + 2;
    endfunction
  endclass

endpackage
