  // LIN FRAME
  typedef enum int unsigned {
    LIN_FRAME_OK,
    LIN_FRAME_SYNC,
    LIN_FRAME_PARITY,
    LIN_FRAME_CHECKSUM,
    LIN_FRAME_STOP,
    LIN_FRAME_SHORT_BREAK
  } lin_fault_e;

  localparam int unsigned LinBreakBits = 13;
  localparam bit [7:0] LinSync = 8'h55;

  class lvt_lin_frame;
    int unsigned error_percent;
    int unsigned pattern_percent;
    bit [7:0] pattern[2];
    bit enhanced;  // slot setting

    rand bit [5:0] id;
    rand bit [6:0] fault_roll;
    rand bit [2:0] fault_pick;
    rand bit [9:0] fault_spot;
    rand bit [2:0] break_extra;
    rand bit [1:0] delimiter_extra;
    rand bit [3:0] space_roll;
    rand bit [6:0] byte_space_roll;
    rand bit [5:0] idle_roll;
    rand bit [7:0] bad_sync;
    rand bit [31:0] fill_seed;

    lin_fault_e fault;
    int unsigned break_bits;
    int unsigned delimiter_bits;
    int unsigned response_space;
    int unsigned idle_bits;

    bit [7:0] pid;
    bit [7:0] sync;
    bit [7:0] data[];
    bit [7:0] checksum;
    bit bus_bits[$];  // break to the last stop bit and the idle after it
    longint unsigned start;

    function bit faulty();
      return fault != LIN_FRAME_OK;
    endfunction

    static function int unsigned length_of(bit [5:0] id);
      if (id < 32) return 2;
      if (id < 48) return 4;
      return 8;
    endfunction

    static function bit [7:0] protect(bit [5:0] id);
      bit p0;
      bit p1;
      p0 = id[0] ^ id[1] ^ id[2] ^ id[4];
      p1 = !(id[1] ^ id[3] ^ id[4] ^ id[5]);
      return {p1, p0, id};
    endfunction

    function bit [7:0] sum();
      bit [8:0] total;
      total = '0;
      if (enhanced && id < 60) total = {1'b0, pid};
      foreach (data[i]) begin
        total = {1'b0, total[7:0]} + {1'b0, data[i]} + {8'b0, total[8]};
      end
      total = {1'b0, total[7:0]} + {8'b0, total[8]};
      return ~total[7:0];
    endfunction

    function void post_randomize();
      int unsigned fill;
      fault = (fault_roll % 100 < error_percent) ? lin_fault_e'(1 + fault_pick % 5) : LIN_FRAME_OK;
      break_bits = LinBreakBits + break_extra;
      delimiter_bits = 1 + delimiter_extra;
      response_space = (space_roll < 10) ? 0 : space_roll - 7;
      idle_bits = (idle_roll < 24) ? 0 : ((idle_roll < 48) ? idle_roll % 8 + 1 : idle_roll - 24);
      pid = protect(id);
      sync = LinSync;
      if (fault == LIN_FRAME_SYNC) sync = (bad_sync == LinSync) ? 8'h54 : bad_sync;
      data = new[length_of(id)];
      fill = fill_seed;
      foreach (data[i]) begin
        fill = fill * 1103515245 + 12345;
        data[i] = fill[23:16];
        if (i < 2 && (fill % 100) < pattern_percent) data[i] = pattern[i];
      end
      checksum = sum();
      if (fault == LIN_FRAME_PARITY) pid[6+fault_spot%2] = !pid[6+fault_spot%2];
      if (fault == LIN_FRAME_CHECKSUM) checksum[fault_spot%8] = !checksum[fault_spot%8];
    endfunction

    // Bytes on the bus_bits: sync, protected identifier, data, checksum
    function int unsigned byte_count();
      return 3 + data.size();
    endfunction

    function bit [7:0] byte_at(int unsigned index);
      if (index == 0) return sync;
      if (index == 1) return pid;
      if (index == byte_count() - 1) return checksum;
      return data[index-2];
    endfunction

    // The break is at least min_break bits, so it is 13 bit times of the
    // receiver whatever the mismatch and jitter.
    function void build(int unsigned min_break);
      int unsigned low_bits;
      bit [7:0] value;
      bus_bits.delete();
      low_bits = (break_bits > min_break) ? break_bits : min_break;
      if (fault == LIN_FRAME_SHORT_BREAK) low_bits = 9 + fault_spot % 2;
      for (int unsigned i = 0; i < low_bits; i++) bus_bits.push_back(1'b0);
      for (int unsigned i = 0; i < delimiter_bits; i++) bus_bits.push_back(1'b1);
      for (int unsigned b = 0; b < byte_count(); b++) begin
        value = byte_at(b);
        bus_bits.push_back(1'b0);
        for (int i = 0; i < 8; i++) bus_bits.push_back(value[i]);
        if (fault == LIN_FRAME_STOP && b == fault_spot % byte_count()) begin
          bus_bits.push_back(1'b0);
          bus_bits.push_back(1'b1);
        end else begin
          bus_bits.push_back(1'b1);
        end
        if (b == 1) begin
          for (int unsigned i = 0; i < response_space; i++) bus_bits.push_back(1'b1);
        end else if ((byte_space_roll + b * 37) % 128 < 24) begin
          bus_bits.push_back(1'b1);
        end
      end
      for (int unsigned i = 0; i < idle_bits; i++) bus_bits.push_back(1'b1);
    endfunction

    function string describe();
      return $sformatf(
          "id %0d pid 0x%02h sync 0x%02h %0d bytes checksum 0x%02h%s fault %s",
          id,
          pid,
          sync,
          data.size(),
          checksum,
          enhanced ? " enhanced" : "",
          fault.name()
      );
    endfunction
  endclass

  // LIN BUS GENERATOR
  class lvt_lin_gen extends lvt_bus_gen;
    lvt_lin_frame frame;
    lvt_lin_frame log[$];
    bit keep_frames;

    function new(lvt_stimulus stim, lvt_slot_setup setup, int unsigned glitch_n[NumLines]);
      super.new(stim, setup, glitch_n);
      fresh_frame();
      horizon = horizon + idle_lead();
    endfunction

    // A restarted slot counts a break only from a falling edge in or after
    // the first word of the new epoch. The lead covers the words between the
    // commit and that word.
    virtual function longint unsigned idle_lead();
      return 64;
    endfunction

    function void fresh_frame();
      frame = new();
      frame.srandom($urandom);
      frame.error_percent = setup.error_percent;
      frame.pattern_percent = setup.pattern_percent;
      frame.pattern = setup.pattern;
      frame.enhanced = setup.lin_enhanced;
    endfunction

    virtual function bit idle_level(int unsigned line);
      if (line == LineData) return 1'b1;
      return stim.last_level(setup.channel[line]) ^ invert(line);
    endfunction

    // Fewest bus bits whose low time is 13 receiver bit times and a sample
    virtual function int unsigned min_break(real period);
      real need;
      need = real'(LinBreakBits) * setup.period_real() + 2.0 + real'(setup.jitter);
      return int'($ceil(need / period));
    endfunction

    virtual function void next_frame();
      if (frame.randomize() == 0) $fatal(1, "LIN frame draw failed");
    endfunction

    virtual function void emit_frame();
      real period;
      longint unsigned edge_at;
      int jitter;
      next_frame();
      period = setup.bus_period();
      frame.build(min_break(period));
      frame.start = horizon;
      line_put(LineData, horizon, 1'b0);
      for (int i = 1; i < frame.bus_bits.size(); i++) begin
        if (frame.bus_bits[i] == frame.bus_bits[i-1]) continue;
        jitter  = (setup.jitter > 0) ? int'(pick(0, 2 * setup.jitter)) - int'(setup.jitter) : 0;
        edge_at = horizon + longint'($floor(real'(i) * period + real'(jitter)));
        line_put(LineData, edge_at, frame.bus_bits[i]);
      end
      horizon = horizon + longint'($floor(real'(frame.bus_bits.size()) * period)) + 1;
      flush_line(LineData, horizon);
      if (frame.faulty()) errors_sent++;
      frames_sent++;
      note_frame(PROTO_LIN);
      if (keep_frames) begin
        log.push_back(frame);
        fresh_frame();
      end
    endfunction
  endclass
