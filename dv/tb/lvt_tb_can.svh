  // CAN FRAME
  typedef enum int unsigned {
    CAN_FRAME_OK,
    CAN_FRAME_STUFF,
    CAN_FRAME_CRC,
    CAN_FRAME_FORM,
    CAN_FRAME_ACK
  } can_fault_e;

  localparam int unsigned CanErrorFlag = 6;
  localparam int unsigned CanErrorDelimiter = 8;
  localparam int unsigned CanIntermission = 3;
  localparam int unsigned CanLeadBits = 13;  // ceil(9.5 T) of recessive line with a margin
  localparam bit [14:0] CanCrcPoly = 15'h4599;

  class lvt_can_frame;
    int unsigned error_percent;
    int unsigned pattern_percent;
    bit [7:0] pattern[2];

    // Every field spans its range by its width. Weights are applied in
    // post_randomize, because constraints cost a solver call per frame.
    rand bit extended;
    rand bit [10:0] base_id;
    rand bit [17:0] ext_id;
    rand bit [3:0] remote_roll;
    rand bit [3:0] dlc;
    rand bit [3:0] dlc_roll;
    rand bit [6:0] fault_roll;
    rand bit [1:0] fault_pick;
    rand bit [9:0] fault_spot;
    rand bit [3:0] gap_roll;
    rand bit [5:0] idle_roll;
    rand bit [5:0] overload_roll;
    rand bit [31:0] fill_seed;

    can_fault_e fault;
    bit remote;
    int unsigned intermission;  // recessive bits after EOF before the next SOF may start
    int unsigned idle_bits;
    bit overload;  // seventh EOF bit dominant
    bit gap_data;  // eight data bytes 0x07, 0x87, ... with ten bits between falling edges

    // Payload and bus bits, built after randomize
    bit [7:0] data[];
    bit [14:0] crc;
    bit bus_bits[$];  // SOF to the last intermission bit, stuff bits included
    bit stuff[$];
    int unsigned id_last;  // bus bit index of the last identifier bit
    int unsigned crc_last;  // bus bit index of the last CRC bit
    int unsigned fault_at;  // bus bit index of the injected fault
    longint unsigned start;  // sample of the SOF edge

    function bit faulty();
      return fault != CAN_FRAME_OK;
    endfunction

    function int unsigned data_bytes();
      if (remote) return 0;
      return (dlc > 8) ? 8 : int'(dlc);
    endfunction

    function bit [28:0] full_id();
      return {base_id, ext_id};
    endfunction

    function void post_randomize();
      fault  = (fault_roll % 100 < error_percent) ? can_fault_e'(1 + fault_pick) : CAN_FRAME_OK;
      remote = remote_roll == 0;
      if (dlc_roll < 9) dlc = 4'(dlc % 9);
      intermission = (gap_roll < 12) ? CanIntermission : 1 + gap_roll % 2;
      idle_bits = (idle_roll < 40) ? 0 : ((idle_roll < 56) ? 1 + idle_roll % 4 : idle_roll - 23);
      overload = overload_roll == 0;
      fill_payload();
    endfunction

    function void fill_payload();
      int unsigned fill;
      fill = fill_seed;
      if (gap_data) begin
        remote = 0;
        dlc = 8;
      end
      data = new[data_bytes()];
      foreach (data[i]) begin
        fill = fill * 1103515245 + 12345;
        data[i] = fill[23:16];
        if (i < 2 && (fill % 100) < pattern_percent) data[i] = pattern[i];
        if (gap_data) data[i] = (i == 0) ? 8'h07 : 8'h87;
      end
      build();
    endfunction

    static function bit [14:0] crc15(bit bits[$]);
      bit [14:0] value;
      bit next;
      value = '0;
      foreach (bits[i]) begin
        next  = bits[i] ^ value[14];
        value = {value[13:0], 1'b0};
        if (next) value = value ^ CanCrcPoly;
      end
      return value;
    endfunction

    function void push(bit value, bit is_stuff);
      bus_bits.push_back(value);
      stuff.push_back(is_stuff);
    endfunction

    function void push_run(bit value, int unsigned count);
      for (int unsigned i = 0; i < count; i++) push(value, 0);
    endfunction

    // Stuffed part, SOF to the last CRC bit
    function void stuff_bits(bit plain[$], int unsigned plain_id_last);
      bit run_value;
      int unsigned run_length;
      run_value  = 1'b1;
      run_length = 0;
      foreach (plain[i]) begin
        push(plain[i], 0);
        if (i == plain_id_last) id_last = bus_bits.size() - 1;
        if (plain[i] == run_value) begin
          run_length++;
        end else begin
          run_value  = plain[i];
          run_length = 1;
        end
        if (run_length == 5) begin
          push(!run_value, 1);
          run_value  = !run_value;
          run_length = 1;
        end
      end
    endfunction

    function void build();
      bit plain[$];
      int unsigned plain_id_last;
      int unsigned stuff_spots[$];
      int unsigned tail;
      int unsigned tail_base;
      bus_bits.delete();
      stuff.delete();

      // Arbitration, control and data fields
      plain.push_back(1'b0);
      for (int i = 10; i >= 0; i--) plain.push_back(base_id[i]);
      if (extended) begin
        plain.push_back(1'b1);
        plain.push_back(1'b1);
        for (int i = 17; i >= 0; i--) plain.push_back(ext_id[i]);
        plain_id_last = plain.size() - 1;
        plain.push_back(remote);
        plain.push_back(1'b0);
        plain.push_back(1'b0);
      end else begin
        plain_id_last = plain.size() - 1;
        plain.push_back(remote);
        plain.push_back(1'b0);
        plain.push_back(1'b0);
      end
      for (int i = 3; i >= 0; i--) plain.push_back(dlc[i]);
      foreach (data[b]) begin
        for (int i = 7; i >= 0; i--) plain.push_back(data[b][i]);
      end
      crc = crc15(plain);
      if (fault == CAN_FRAME_CRC) crc[fault_spot%15] = !crc[fault_spot%15];
      for (int i = 14; i >= 0; i--) plain.push_back(crc[i]);
      stuff_bits(plain, plain_id_last);
      crc_last = bus_bits.size() - 1;
      if (stuff[crc_last]) crc_last--;
      tail_base = bus_bits.size() - 1;

      // A stuff error needs a stuff bit past the identifier to break
      if (fault == CAN_FRAME_STUFF) begin
        foreach (stuff[i]) begin
          if (stuff[i] && i > 2) stuff_spots.push_back(i);
        end
        if (stuff_spots.size() == 0) fault = CAN_FRAME_FORM;
      end

      if (fault == CAN_FRAME_STUFF) begin
        fault_at = stuff_spots[fault_spot%stuff_spots.size()];
        bus_bits[fault_at] = !bus_bits[fault_at];
        while (bus_bits.size() > fault_at + 1) begin
          void'(bus_bits.pop_back());
          void'(stuff.pop_back());
        end
        error_tail();
        return;
      end

      // CRC delimiter, ACK slot, ACK delimiter, EOF
      push(1'b1, 0);
      push(fault == CAN_FRAME_ACK, 0);
      push(1'b1, 0);
      push_run(1'b1, 7);
      if (fault == CAN_FRAME_FORM) begin
        tail = fault_spot % 8;
        fault_at = (tail == 0) ? tail_base + 1 : tail_base + 2 + tail;
        bus_bits[fault_at] = 1'b0;
      end else if (fault == CAN_FRAME_ACK) begin
        fault_at = tail_base + 2;
      end
      if (fault == CAN_FRAME_FORM || fault == CAN_FRAME_ACK) begin
        while (bus_bits.size() > fault_at + 1) begin
          void'(bus_bits.pop_back());
          void'(stuff.pop_back());
        end
        error_tail();
        return;
      end

      // Error-free and CRC-error frames end with the intermission. An
      // overload flag starts on the seventh EOF bit.
      if (overload && fault == CAN_FRAME_OK) begin
        intermission = CanIntermission;
        bus_bits[$]  = 1'b0;
        push_run(1'b0, CanErrorFlag - 1);
        push_run(1'b1, CanErrorDelimiter);
        push_run(1'b1, CanIntermission);
      end else begin
        if (fault != CAN_FRAME_OK) intermission = CanIntermission;
        push_run(1'b1, intermission);
      end
    endfunction

    // Error flag, error delimiter and intermission after a fault
    function void error_tail();
      intermission = CanIntermission;
      overload = 0;
      push_run(1'b0, CanErrorFlag);
      push_run(1'b1, CanErrorDelimiter);
      push_run(1'b1, CanIntermission);
    endfunction

    function string describe();
      return $sformatf(
          "%s id 0x%0h%s dlc %0d bytes %0d fault %s at %0d, intermission %0d",
          extended ? "extended" : "standard",
          extended ? 32'(full_id()) : 32'(base_id),
          remote ? " remote" : "",
          dlc,
          data.size(),
          fault.name(),
          fault_at,
          intermission
      );
    endfunction
  endclass

  // CAN BUS GENERATOR
  // Frames follow each other at the bus rate of the slot. After a frame that
  // ends early in its intermission the next SOF falls in that intermission.
  class lvt_can_gen extends lvt_bus_gen;
    lvt_can_frame frame;
    lvt_can_frame log[$];
    bit keep_frames;
    int unsigned force_intermission;  // 1 or 2 puts every SOF inside the intermission
    bit plain_frames;  // clean frames, DLC up to 8, full intermission
    bit step_phase;  // each SOF after a full intermission lands one position further in its word
    int unsigned phase_steps;
    int unsigned error_idle;  // recessive bits added after an error tail
    // A start of frame in the second intermission bit follows only nine
    // recessive bits, which the idle threshold never takes, so only runs
    // that compare with the model alone send it.
    int unsigned shortest_intermission = 2;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      fresh_frame();
      horizon = horizon + idle_lead();
    endfunction

    // A restarted slot needs ceil(9.5 T) recessive samples before it takes a
    // start of frame, from the first word of the new epoch. The 64 samples
    // cover the words between the commit and that word.
    virtual function longint unsigned idle_lead();
      return longint'($ceil(real'(CanLeadBits) * setup.period_real())) + 64;
    endfunction

    function void fresh_frame();
      frame = new();
      frame.srandom($urandom);
      frame.error_percent = setup.error_percent;
      frame.pattern_percent = setup.pattern_percent;
      frame.pattern = setup.pattern;
      frame.gap_data = setup.can_gap_data;
    endfunction

    virtual function bit idle_level(int unsigned line);
      if (line == LineData) return 1'b1;
      return stim.last_level(setup.channel[line]) ^ invert(line);
    endfunction

    virtual function void next_frame();
      if (frame.randomize() == 0) $fatal(1, "CAN frame draw failed");
      // sigrok-cli's CAN decoder loses its place after a DLC above 8, an
      // error frame or a short intermission, so its cross-check uses these.
      if (plain_frames) begin
        frame.fault = CAN_FRAME_OK;
        frame.overload = 0;
        frame.intermission = CanIntermission;
        frame.dlc = 4'(frame.dlc % 9);
        frame.fill_payload();
      end
      if (frame.intermission < shortest_intermission) begin
        frame.intermission = shortest_intermission;
        frame.build();
      end
      if (force_intermission != 0 && !frame.faulty()) begin
        frame.overload = 0;
        frame.intermission = force_intermission;
        frame.build();
      end
    endfunction

    virtual function void emit_frame();
      real period;
      longint unsigned edge_at;
      int jitter;
      next_frame();
      period = setup.bus_period();
      frame.start = horizon;
      line_put(LineData, horizon, 1'b0);
      for (int i = 1; i < frame.bus_bits.size(); i++) begin
        if (frame.bus_bits[i] == frame.bus_bits[i-1]) continue;
        jitter  = (setup.jitter > 0) ? int'(pick(0, 2 * setup.jitter)) - int'(setup.jitter) : 0;
        edge_at = horizon + longint'($floor(real'(i) * period + real'(jitter)));
        line_put(LineData, edge_at, frame.bus_bits[i]);
      end
      horizon = horizon + longint'($floor(real'(frame.bus_bits.size()) * period));

      // optional recessive bits after an error tail
      if (frame.faulty()) horizon = horizon + longint'($ceil(real'(error_idle) * period));
      if (frame.intermission == CanIntermission) begin
        horizon = horizon + longint'($floor(real'(frame.idle_bits) * period));
        if (step_phase) begin
          horizon = horizon + (longint'(phase_steps * 5) + stim.spc - horizon % stim.spc) % stim.spc;
          phase_steps++;
        end
      end
      flush_line(LineData, horizon);
      if (frame.faulty()) errors_sent++;
      frames_sent++;
      note_frame(PROTO_CAN);
      if (keep_frames) begin
        log.push_back(frame);
        fresh_frame();
      end
    endfunction
  endclass
