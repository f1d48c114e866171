module lvt_xcheck;

  import lvt_pkg::*;
  import lvt_model_pkg::*;

  localparam int unsigned FracScale = 256;
  localparam int MismatchMaxPpm = 30000;
  localparam real PeriodMin = 8.0;
  localparam real PeriodMax = 200.0;
  localparam int unsigned ParityErrorPercent = 10;
  localparam int unsigned FrameErrorPercent = 5;
  localparam int unsigned CutPercent = 15;
  localparam int unsigned IdlePulsePercent = 20;
  localparam int unsigned BackToBackPercent = 20;
  localparam int unsigned SelectEdgePercent = 20;
  localparam int unsigned LeadWords = 2;
  localparam int unsigned NackPercent = 10;
  localparam int unsigned TenBitPercent = 25;
  localparam int unsigned ReadPercent = 30;
  localparam int unsigned CrcErrorPercent = 10;
  localparam int unsigned StuffErrorPercent = 10;
  localparam int unsigned RemotePercent = 10;
  localparam int unsigned ExtendedPercent = 40;
  localparam int unsigned ChecksumErrorPercent = 10;
  localparam int unsigned PidErrorPercent = 10;
  localparam int CanMismatchMaxPpm = 10000;
  localparam int unsigned CanErrorIdleBits = 170;
  localparam byte VcdCodeFirst = "!";

  // REGISTER OFFSETS
  localparam int unsigned RegSlotProto = 'h200;
  localparam int unsigned RegSlotLines = 'h204;
  localparam int unsigned RegSlotPeriod = 'h208;
  localparam int unsigned RegSlotSample = 'h20C;
  localparam int unsigned RegSlotFrac = 'h210;
  localparam int unsigned RegSlotSjw = 'h214;
  localparam int unsigned RegSlotUart = 'h218;
  localparam int unsigned RegSlotSpi = 'h21C;
  localparam int unsigned RegSlotExt = 'h220;

  lvt_build_t large_build = '{16, 16, 4, 8, 4, 2, 8, 3};
  lvt_build_t small_build = '{4, 8, 2, 4, 2, 1, 4, 2};

  // STREAM OF LINE LEVELS
  // One entry per sample, indexed by line (clock, data, select).
  class xcheck_stream;
    bit [NumLines-1:0] samples[$];
    bit [NumLines-1:0] level;

    function void set(int unsigned line, bit value);
      level[line] = value;
    endfunction

    function void run_to(longint sample);
      while (longint'(samples.size()) < sample) samples.push_back(level);
    endfunction

    function longint now();
      return longint'(samples.size());
    endfunction
  endclass

  // ONE CASE: CONFIGURATION, STREAM, FILES
  class xcheck_case;
    string name;
    string out_dir;
    lvt_build_t build;
    string build_name;
    bit [31:0] regs[int unsigned];
    xcheck_stream stream;
    int unsigned channel[NumLines];
    bit invert[NumLines];
    bit line_used[NumLines];
    string line_name[NumLines];
    string header;
    string frame_lines[$];

    function new(string name, string out_dir);
      this.name = name;
      this.out_dir = out_dir;
      stream = new();
      if ($urandom_range(1, 0)) begin
        build = large_build;
        build_name = "large";
      end else begin
        build = small_build;
        build_name = "small";
      end
      line_name = '{"clk", "data", "cs"};
      foreach (line_used[line]) begin
        line_used[line] = 0;
        invert[line] = 0;
      end
    endfunction

    // distinct random channels for the used lines
    function void pick_channels();
      int unsigned taken[$];
      int unsigned pick;

      foreach (channel[line]) begin
        channel[line] = 0;
        if (!line_used[line]) continue;
        do pick = $urandom_range(build.num_channels - 1, 0); while (pick inside {taken});
        taken.push_back(pick);
        channel[line] = pick;
      end
      regs[RegSlotLines] = channel[LineClock] | (32'(invert[LineClock]) << 4) |
          (channel[LineData] << 8) | (32'(invert[LineData]) << 12) |
          (channel[LineSelect] << 16) | (32'(invert[LineSelect]) << 20);
    endfunction

    function void add_frame(int index, longint first_sample, longint end_sample, real bit_period,
                            string flags, string sent);
      string line;

      line = $sformatf("frame %0d %0d %0d %0.3f", index, first_sample, end_sample, bit_period);
      frame_lines.push_back({line, " ", flags, " ", sent});
    endfunction

    function bit [MaxChannels-1:0][MaxSpc-1:0] word_at(longint first_sample);
      bit [MaxChannels-1:0][MaxSpc-1:0] word;
      bit [NumLines-1:0] levels;

      word = '0;
      for (int unsigned k = 0; k < build.spc; k++) begin
        levels = stream.samples[first_sample+k];
        foreach (channel[line]) begin
          if (line_used[line]) word[channel[line]][k] = levels[line] ^ invert[line];
        end
      end
      return word;
    endfunction

    // VCD of the raw channels, one tick (1 ps) per sample
    function void write_vcd();
      int file;
      bit [NumLines-1:0] raw;
      bit [NumLines-1:0] last_raw;

      file = $fopen({out_dir, "/", name, ".vcd"}, "w");
      if (file == 0) $fatal(1, "xcheck: cannot write %s.vcd", name);
      $fwrite(file, "$timescale 1 ps $end\n$scope module %s $end\n", name);
      foreach (line_name[line]) begin
        if (line_used[line])
          $fwrite(file, "$var wire 1 %c %s $end\n", VcdCodeFirst + line, line_name[line]);
      end
      $fwrite(file, "$upscope $end\n$enddefinitions $end\n");
      foreach (stream.samples[n]) begin
        raw = stream.samples[n] ^ {invert[LineSelect], invert[LineData], invert[LineClock]};
        if (n != 0 && raw == last_raw) continue;
        $fwrite(file, "#%0d\n", n);
        foreach (line_name[line]) begin
          if (line_used[line] && (n == 0 || raw[line] != last_raw[line]))
            $fwrite(file, "%0d%c\n", raw[line], VcdCodeFirst + line);
        end
        last_raw = raw;
      end
      $fwrite(file, "#%0d\n", stream.samples.size());
      $fclose(file);
    endfunction

    // Pads the stream to whole words plus one idle word of look-ahead, runs
    // the model over it and writes the case log.
    function void run_model();
      lvt_model model;
      bit [11:0] err_addr;
      lvt_model_field_t entries[$];
      longint words;
      int file;

      model = new(build);
      if (!model.commit(regs, err_addr)) $fatal(1, "xcheck: %s refused at 0x%0h", name, err_addr);
      model.log_fields(1);

      words = (stream.now() + build.spc - 1) / build.spc;
      stream.run_to((words + 1) * build.spc);
      for (longint w = 0; w <= words; w++) model.push_word(word_at(w * build.spc));
      model.take_field_log(0, entries);

      file = $fopen({out_dir, "/", name, ".log"}, "w");
      if (file == 0) $fatal(1, "xcheck: cannot write %s.log", name);
      $fwrite(file, "case %s build %s %s\n", name, build_name, header);
      foreach (frame_lines[i]) $fwrite(file, "%s\n", frame_lines[i]);
      foreach (entries[i]) begin
        $fwrite(file, "%s %s %0d %0d %0h %0d %0d\n", entries[i].error ? "error" : "field",
                entries[i].field.name(), entries[i].field, entries[i].occurrence, entries[i].value,
                entries[i].first_sample, entries[i].last_sample);
      end
      $fclose(file);
    endfunction
  endclass

  // RANDOM HELPERS
  // Periods are drawn log-uniformly so that short periods are as common as long ones.
  function automatic real draw_period();
    real fraction = $urandom_range(1000, 0) / 1000.0;
    return PeriodMin * ((PeriodMax / PeriodMin) ** fraction);
  endfunction

  function automatic bit parity_of(bit [8:0] data, int unsigned bits, int unsigned parity);
    bit ones = 0;
    for (int unsigned j = 0; j < bits; j++) ones ^= data[j];
    case (parity)
      PARITY_EVEN: return ones;
      PARITY_ODD: return !ones;
      PARITY_MARK: return 1;
      default: return 0;
    endcase
  endfunction

  // UART CASE
  function automatic void uart_case(string name, string out_dir, int unsigned frames);
    xcheck_case test = new(name, out_dir);
    int unsigned period_fixed;
    int unsigned sample_fixed;
    int unsigned sjw;
    int unsigned sjw_max;
    int unsigned data_bits = $urandom_range(9, 5);
    int unsigned parity = $urandom_range(4, 0);
    bit stop2 = $urandom_range(1, 0);
    int mismatch_ppm = int'($urandom_range(2 * MismatchMaxPpm, 0)) - MismatchMaxPpm;
    real actual;
    int unsigned frame_bits;

    // sample point 40 to 60% of the bit, and a resync of at least one sample
    period_fixed = int'(draw_period() * FracScale);
    sample_fixed = period_fixed * $urandom_range(60, 40) / 100;
    sjw_max = period_fixed / FracScale - DecisionFloor;
    if (sjw_max > period_fixed / FracScale / 8 + 1) sjw_max = period_fixed / FracScale / 8 + 1;
    sjw = $urandom_range(sjw_max, 1);
    actual = real'(period_fixed) / FracScale * (1.0 + mismatch_ppm / 1.0e6);
    frame_bits = 1 + data_bits + (parity != PARITY_NONE) + (stop2 ? 2 : 1);

    test.line_used[LineData] = 1;
    test.invert[LineData] = $urandom_range(1, 0);
    test.regs[RegSlotProto] = PROTO_UART;
    test.regs[RegSlotPeriod] = period_fixed / FracScale;
    test.regs[RegSlotSample] = sample_fixed / FracScale;
    test.regs[RegSlotFrac] = (period_fixed % FracScale) | ((sample_fixed % FracScale) << 8);
    test.regs[RegSlotSjw] = sjw;
    test.regs[RegSlotUart] = data_bits | (parity << 4) | (32'(stop2) << 8);
    test.pick_channels();
    test.header = {
      $sformatf(
          "proto uart period_fixed %0d sample_fixed %0d sjw %0d", period_fixed, sample_fixed, sjw
      ),
      $sformatf(" data_bits %0d parity %0d stop2 %0d", data_bits, parity, stop2),
      $sformatf(" invert %0d mismatch_ppm %0d", test.invert[LineData], mismatch_ppm)
    };

    // the first frame after the commit waits for floor(F T) idle samples
    test.stream.set(LineData, 1);
    test.stream.run_to(LeadWords * test.build.spc + frame_bits * period_fixed / FracScale + 1 +
                       $urandom_range(period_fixed / FracScale, 1));
    for (int i = 0; i < int'(frames); i++) begin
      bit [8:0] data = $urandom();
      bit parity_bit;
      bit frame_error = 0;
      bit level;
      longint start = test.stream.now();
      longint gap = 0;
      string flags = "";

      data &= (9'd1 << data_bits) - 1;
      parity_bit = parity_of(data, data_bits, parity);
      if (parity != PARITY_NONE && $urandom_range(99, 0) < ParityErrorPercent) begin
        parity_bit = !parity_bit;
        flags = {flags, "parity_err,"};
      end
      if ($urandom_range(99, 0) < FrameErrorPercent) begin
        frame_error = 1;
        flags = {flags, "frame_err,"};
      end

      for (int j = 0; j < int'(frame_bits); j++) begin
        if (j == 0) level = 0;
        else if (j <= int'(data_bits)) level = data[j-1];
        else if (parity != PARITY_NONE && j == int'(data_bits) + 1) level = parity_bit;
        else level = !frame_error;
        test.stream.set(LineData, level);
        test.stream.run_to(start + longint'($floor(actual * (j + 1))));
      end

      // Idle gap of up to three bits. A frame with a low stop bit needs a
      // high line before the next start edge.
      if (frame_error || $urandom_range(99, 0) >= BackToBackPercent) begin
        gap = longint'($floor(actual * $urandom_range(3, 1)));
        gap += $urandom_range(period_fixed / FracScale, 0);
      end
      test.stream.set(LineData, 1);
      test.stream.run_to(test.stream.now() + gap);
      if (flags == "") flags = "-";
      test.add_frame(i, start, test.stream.now(), actual, flags, $sformatf("%0d", data));
    end

    test.write_vcd();
    test.run_model();
  endfunction

  // SPI CASE
  // Bit k has its leading clock edge at t0 + k P and its trailing edge half a
  // period later. CPHA 0 samples on the leading edge and changes data on the
  // trailing one, CPHA 1 the other way round.
  function automatic void spi_case(string name, string out_dir, int unsigned frames);
    xcheck_case test = new(name, out_dir);
    real period = draw_period();
    real half = period / 2.0;
    int unsigned word_bits = $urandom_range(1, 0) ? 8 : $urandom_range(32, 4);
    bit msb_first = $urandom_range(1, 0);
    bit cpol = $urandom_range(1, 0);
    bit cpha = $urandom_range(1, 0);
    bit cs_high = $urandom_range(1, 0);

    foreach (test.line_used[line]) test.line_used[line] = 1;
    test.regs[RegSlotProto] = PROTO_SPI;
    test.regs[RegSlotSpi] = word_bits | (32'(msb_first) << 8) | (32'(cpol) << 9) |
        (32'(cpha) << 10) | (32'(cs_high) << 11);
    test.pick_channels();
    test.header = {
      $sformatf("proto spi period %0.3f word_bits %0d msb_first %0d", period, word_bits, msb_first),
      $sformatf(" cpol %0d cpha %0d cs_high %0d", cpol, cpha, cs_high)
    };

    test.stream.set(LineClock, cpol);
    test.stream.set(LineSelect, !cs_high);
    test.stream.set(LineData, $urandom_range(1, 0));
    test.stream.run_to(LeadWords * test.build.spc + $urandom_range(int'(period), 1));
    for (int i = 0; i < int'(frames); i++) begin
      int unsigned words = $urandom_range(4, 1);
      int unsigned total_bits = words * word_bits;
      bit cut = $urandom_range(99, 0) < CutPercent;
      bit [31:0] values[] = new[words];
      longint start;
      real t0;
      real last_trailing;
      real release_at;
      string sent = "";
      int unsigned word;
      int unsigned index;

      foreach (values[w]) begin
        values[w] = $urandom();
        if (word_bits < 32) values[w] &= (32'd1 << word_bits) - 1;
      end
      if (cut) total_bits -= $urandom_range(word_bits - 1, 1);

      // a few clock pulses with the select inactive, which must be ignored
      if ($urandom_range(99, 0) < IdlePulsePercent) begin
        for (int pulse = 0; pulse < 3; pulse++) begin
          t0 = test.stream.now() + half;
          test.stream.set(LineClock, !cpol);
          test.stream.run_to(longint'($floor(t0)));
          test.stream.set(LineClock, cpol);
          test.stream.run_to(longint'($floor(t0 + half)));
        end
        test.stream.run_to(test.stream.now() + longint'($floor(period)));
      end

      start = test.stream.now();
      test.stream.set(LineSelect, cs_high);
      // CPHA 0 sometimes takes its first bit at the select edge itself
      if (cpha == 0 && $urandom_range(99, 0) < SelectEdgePercent) t0 = start;
      else t0 = start + half + $urandom_range(int'(period), 1);
      for (int unsigned k = 0; k < total_bits; k++) begin
        word  = k / word_bits;
        index = msb_first ? word_bits - 1 - k % word_bits : k % word_bits;
        if (cpha == 0 && k == 0) test.stream.set(LineData, values[word][index]);
        test.stream.run_to(longint'($floor(t0 + k * period)));
        if (cpha) test.stream.set(LineData, values[word][index]);
        test.stream.set(LineClock, !cpol);
        test.stream.run_to(longint'($floor(t0 + k * period + half)));
        test.stream.set(LineClock, cpol);
        if (cpha == 0 && k + 1 < total_bits) begin
          word  = (k + 1) / word_bits;
          index = msb_first ? word_bits - 1 - (k + 1) % word_bits : (k + 1) % word_bits;
          test.stream.set(LineData, values[word][index]);
        end
      end
      last_trailing = t0 + (total_bits - 1) * period + half;

      // A cut frame releases the select between two clock edges.
      if (cut) release_at = last_trailing + half / 2.0;
      else release_at = last_trailing + half + $urandom_range(int'(half), 0);
      test.stream.run_to(longint'($floor(release_at)));
      test.stream.set(LineSelect, !cs_high);
      for (int unsigned w = 0; w < total_bits / word_bits; w++) begin
        if (w != 0) sent = {sent, ","};
        sent = {sent, $sformatf("%0h", values[w])};
      end
      if (sent == "") sent = "-";
      test.add_frame(i, start, test.stream.now(), period, cut ? "cut" : "-", sent);
      test.stream.run_to(test.stream.now() + longint'($floor(period * $urandom_range(4, 1))));
    end

    test.write_vcd();
    test.run_model();
  endfunction

  // I2C CASE
  // One bit takes a period P from SCL falling: SDA changes at P/4, SCL rises
  // at P/2 and falls at P. START and a repeated START drop SDA while SCL is
  // high, STOP raises it.
  class i2c_writer;
    xcheck_stream stream;
    real period;
    real time_now;
    string tokens;

    function new(xcheck_stream stream, real period);
      this.stream = stream;
      this.period = period;
      tokens = "";
    endfunction

    function void at(real offset, int unsigned line, bit value);
      stream.run_to(longint'($floor(time_now + offset)));
      stream.set(line, value);
    endfunction

    function void token(string text);
      tokens = (tokens == "") ? text : {tokens, ",", text};
    endfunction

    function void start(bit repeated);
      if (repeated) begin
        at(period / 4, LineData, 1);
        at(period / 2, LineClock, 1);
        at(period * 3 / 4, LineData, 0);
        at(period, LineClock, 0);
        time_now += period;
        token("restart");
      end else begin
        time_now = stream.now();
        at(0, LineData, 0);
        at(period / 4, LineClock, 0);
        time_now += period / 4;
        token("start");
      end
    endfunction

    function void send_bit(bit value);
      at(period / 4, LineData, value);
      at(period / 2, LineClock, 1);
      at(period, LineClock, 0);
      time_now += period;
    endfunction

    function void send_byte(bit [7:0] value, bit ack);
      for (int j = 7; j >= 0; j--) send_bit(value[j]);
      send_bit(ack);
    endfunction

    function void stop();
      at(period / 4, LineData, 0);
      at(period / 2, LineClock, 1);
      at(period * 3 / 4, LineData, 1);
      time_now += period * 3 / 4;
      stream.run_to(longint'($floor(time_now)));
      token("stop");
    endfunction
  endclass

  function automatic bit draw_ack(ref string flags);
    if ($urandom_range(99, 0) < NackPercent) begin
      if (flags == "-") flags = "nack";
      return 1;
    end
    return 0;
  endfunction

  function automatic void i2c_case(string name, string out_dir, int unsigned frames);
    xcheck_case test = new(name, out_dir);
    real period = 12.0 + draw_period();
    i2c_writer writer;

    test.line_used[LineClock] = 1;
    test.line_used[LineData] = 1;
    test.regs[RegSlotProto] = PROTO_I2C;
    test.pick_channels();
    test.header = $sformatf("proto i2c period %0.3f", period);

    test.stream.set(LineClock, 1);
    test.stream.set(LineData, 1);
    test.stream.run_to(LeadWords * test.build.spc + $urandom_range(int'(period), 1));
    for (int i = 0; i < int'(frames); i++) begin
      bit ten_bit = $urandom_range(99, 0) < TenBitPercent;
      bit read = $urandom_range(99, 0) < ReadPercent;
      bit [9:0] address = $urandom();
      int unsigned bytes = $urandom_range(4, 0);
      longint start;
      string flags = "-";
      bit ack;

      writer = new(test.stream, period);
      start = test.stream.now();
      writer.start(0);
      if (ten_bit) begin
        // write the full address, then a repeated START and the prefix only for a read
        ack = draw_ack(flags);
        writer.send_byte({5'b11110, address[9:8], 1'b0}, ack);
        writer.token($sformatf("ack:%0d", ack));
        ack = draw_ack(flags);
        writer.send_byte(address[7:0], ack);
        writer.token($sformatf("addr:%0h:0", address));
        writer.token($sformatf("ack:%0d", ack));
        if (read) begin
          writer.start(1);
          ack = draw_ack(flags);
          writer.send_byte({5'b11110, address[9:8], 1'b1}, ack);
          writer.token($sformatf("addr:%0h:1", {address[9:8], 8'h00}));
          writer.token($sformatf("ack:%0d", ack));
        end
      end else begin
        // 7-bit addresses 0x78 to 0x7B are the 10-bit prefix
        address[6:0] = $urandom_range(119, 0);
        ack = draw_ack(flags);
        writer.send_byte({address[6:0], read}, ack);
        writer.token($sformatf("addr:%0h:%0d", address[6:0], read));
        writer.token($sformatf("ack:%0d", ack));
      end
      for (int unsigned b = 0; b < bytes; b++) begin
        bit [7:0] data = $urandom();
        ack = draw_ack(flags);
        writer.send_byte(data, ack);
        writer.token($sformatf("data:%0h", data));
        writer.token($sformatf("ack:%0d", ack));
      end
      writer.stop();
      test.stream.run_to(test.stream.now() + longint'($floor(period * $urandom_range(4, 1))));
      test.add_frame(i, start, test.stream.now(), period, flags, writer.tokens);
    end

    test.write_vcd();
    test.run_model();
  endfunction

  // CAN CASE
  class can_frame_bits;
    bit bus[$];  // bus bits from the start of frame to the last EOF bit
    int unsigned last_dlc_bus;  // bus index of the last DLC bit
    int unsigned last_crc_bus;  // bus index of the last CRC bit
    string tokens;

    function void push(ref bit bits[$], input bit [31:0] value, input int unsigned count);
      for (int i = int'(count) - 1; i >= 0; i--) bits.push_back(value[i]);
    endfunction

    function void token(string text);
      tokens = (tokens == "") ? text : {tokens, ",", text};
    endfunction

    // Bits and tokens of one frame, with a CRC XOR crc_flip and the ACK slot
    // value given. The CRC is computed here bit by bit, apart from the model.
    function void build(bit extended, bit [28:0] id, bit remote, bit [3:0] dlc, bit [7:0] data[],
                        bit [14:0] crc_flip, bit ack);
      bit bits[$];
      bit [14:0] crc;
      bit feedback;
      int unsigned run;
      bit last;
      int unsigned dlc_end;

      bits.push_back(0);
      if (extended) begin
        push(bits, id[28:18], 11);
        push(bits, 2'b11, 2);
        push(bits, id[17:0], 18);
        push(bits, {remote, 2'b00}, 3);
      end else begin
        push(bits, id[10:0], 11);
        push(bits, {remote, 2'b00}, 3);
      end
      push(bits, dlc, 4);
      dlc_end = bits.size() - 1;
      foreach (data[i]) push(bits, data[i], 8);
      crc = 0;
      foreach (bits[i]) begin
        feedback = bits[i] ^ crc[14];
        crc = {crc[13:0], 1'b0} ^ (feedback ? 15'h4599 : 15'h0);
      end
      crc ^= crc_flip;
      push(bits, crc, 15);

      bus.delete();
      run = 0;
      foreach (bits[i]) begin
        if (run == 5) begin
          bus.push_back(!last);
          last = !last;
          run  = 1;
        end
        if (i == dlc_end) last_dlc_bus = bus.size();
        if (i == bits.size() - 1) last_crc_bus = bus.size();
        bus.push_back(bits[i]);
        if (i != 0 && bits[i] == last) run++;
        else run = 1;
        last = bits[i];
      end
      if (run == 5) bus.push_back(!last);
      bus.push_back(1);
      bus.push_back(ack);
      repeat (8) bus.push_back(1);

      tokens = "sof";
      token($sformatf("id:%0h:%0d", extended ? id : id[10:0], extended));
      token($sformatf("rtr:%0d", remote));
      if (extended) token("srr:1");
      token($sformatf("dlc:%0d", dlc));
      foreach (data[i]) token($sformatf("data:%0h", data[i]));
      token($sformatf("crc:%0h", crc));
      if (crc_flip != 0) begin
        token("crc_err");
      end else begin
        token($sformatf("ack:%0d", ack));
        if (ack) token("ack_err");
        else token("eof");
      end
    endfunction
  endclass

  function automatic void can_case(string name, string out_dir, int unsigned frames);
    xcheck_case test = new(name, out_dir);
    int unsigned period_fixed;
    int unsigned sample_fixed;
    int unsigned sjw;
    int unsigned sjw_max;
    int mismatch_ppm;
    real bit_time;
    real phase2;
    real tolerance;
    int unsigned tolerance_ppm;
    real actual;
    can_frame_bits frame;

    // sample point 60 to 80% of the bit
    period_fixed = int'((PeriodMin + 8.0 + draw_period()) * FracScale);
    sample_fixed = period_fixed * $urandom_range(80, 60) / 100;
    sjw_max = period_fixed / FracScale - DecisionFloor;
    if (sjw_max > period_fixed / FracScale / 4 + 1) sjw_max = period_fixed / FracScale / 4 + 1;
    sjw = $urandom_range(sjw_max, 2);

    // The oscillator tolerance of CAN: an SJW resync must catch up the drift
    // of 10 bits without an edge, and phase segment 2 the drift of 13 bits.
    bit_time = real'(period_fixed) / FracScale;
    phase2 = real'(period_fixed - sample_fixed) / FracScale;
    tolerance = sjw / (20.0 * bit_time);
    if (phase2 / (2.0 * (13.0 * bit_time - phase2)) < tolerance)
      tolerance = phase2 / (2.0 * (13.0 * bit_time - phase2));
    tolerance_ppm = int'(tolerance * 1.0e6);
    if (tolerance_ppm > CanMismatchMaxPpm) tolerance_ppm = CanMismatchMaxPpm;
    mismatch_ppm = int'($urandom_range(2 * tolerance_ppm, 0)) - int'(tolerance_ppm);
    actual = bit_time * (1.0 + mismatch_ppm / 1.0e6);

    test.line_used[LineData] = 1;
    test.regs[RegSlotProto] = PROTO_CAN;
    test.regs[RegSlotPeriod] = period_fixed / FracScale;
    test.regs[RegSlotSample] = sample_fixed / FracScale;
    test.regs[RegSlotFrac] = (period_fixed % FracScale) | ((sample_fixed % FracScale) << 8);
    test.regs[RegSlotSjw] = sjw;
    test.pick_channels();
    test.header = {
      $sformatf(
          "proto can period_fixed %0d sample_fixed %0d sjw %0d", period_fixed, sample_fixed, sjw
      ),
      $sformatf(" mismatch_ppm %0d", mismatch_ppm)
    };

    // The first start of frame needs 9.5 bit periods of recessive line after
    // the commit.
    test.stream.set(LineData, 1);
    test.stream.run_to(LeadWords * test.build.spc + 11 * period_fixed / FracScale +
                       $urandom_range(period_fixed / FracScale, 1));

    for (int i = 0; i < int'(frames); i++) begin
      bit extended = $urandom_range(99, 0) < ExtendedPercent;
      bit remote = $urandom_range(99, 0) < RemotePercent;
      bit [28:0] id = $urandom();
      bit [3:0] dlc = $urandom_range(8, 0);
      bit [7:0] data[];
      bit [14:0] crc_flip = 0;
      bit ack = 0;
      int unsigned idle_bits = $urandom_range(5, 0);
      longint start = test.stream.now();
      string flags = "-";

      // Identifier bits 10 to 4 all recessive are not allowed. sigrok reads
      // data bytes after a remote frame's DLC, so remote frames send DLC 0.
      if (id[28:22] == 7'h7F) id[28] = 0;
      if (remote) dlc = 0;
      if (!extended && id[10:4] == 7'h7F) id[10] = 0;
      data = new[remote ? 0 : dlc];
      foreach (data[k]) data[k] = $urandom();
      if ($urandom_range(99, 0) < CrcErrorPercent) begin
        crc_flip = $urandom_range(32767, 1);
        flags = "crc_err";
      end else if ($urandom_range(99, 0) < NackPercent) begin
        ack = 1;
        flags = "ack_err";
      end
      frame = new();
      frame.build(extended, id, remote, dlc, data, crc_flip, ack);

      // a stuff bit after the DLC sent with the wrong value
      if (flags == "-" && $urandom_range(99, 0) < StuffErrorPercent) begin
        for (int k = frame.last_dlc_bus + 6; k <= frame.last_crc_bus; k++) begin
          if (frame.bus[k] != frame.bus[k-1] && frame.bus[k-1] == frame.bus[k-5] &&
              frame.bus[k-1] == frame.bus[k-2] && frame.bus[k-1] == frame.bus[k-3] &&
              frame.bus[k-1] == frame.bus[k-4] && frame.bus[k-6] != frame.bus[k-1]) begin
            frame.bus[k] = frame.bus[k-1];
            flags = $sformatf("stuff_err@%0d", start + longint'($floor(actual * k)));
            frame.tokens = "";
            break;
          end
        end
        if (flags != "-") begin
          frame.tokens = "sof";
          frame.token($sformatf("id:%0h:%0d", extended ? id : id[10:0], extended));
          frame.token($sformatf("rtr:%0d", remote));
          if (extended) frame.token("srr:1");
          frame.token($sformatf("dlc:%0d", dlc));
          frame.token("stuff_err");
          idle_bits = CanErrorIdleBits;
        end
      end

      foreach (frame.bus[k]) begin
        test.stream.set(LineData, frame.bus[k]);
        test.stream.run_to(start + longint'($floor(actual * (k + 1))));
      end
      test.stream.set(LineData, 1);
      test.stream.run_to(start + longint'($floor(actual * (frame.bus.size() + 3 + idle_bits))));
      test.add_frame(i, start, test.stream.now(), actual, flags, frame.tokens);
    end

    test.write_vcd();
    test.run_model();
  endfunction

  // LIN CASE
  function automatic bit [7:0] lin_pid(bit [5:0] id);
    bit p0 = id[0] ^ id[1] ^ id[2] ^ id[4];
    bit p1 = !(id[1] ^ id[3] ^ id[4] ^ id[5]);
    return {p1, p0, id};
  endfunction

  function automatic void lin_case(string name, string out_dir, int unsigned frames);
    xcheck_case test = new(name, out_dir);
    int unsigned period_fixed;
    int unsigned sample_fixed;
    int unsigned sjw;
    int unsigned sjw_max;
    bit enhanced = $urandom_range(1, 0);
    int mismatch_ppm = int'($urandom_range(2 * MismatchMaxPpm, 0)) - MismatchMaxPpm;
    real actual;

    period_fixed = int'(draw_period() * FracScale);
    sample_fixed = period_fixed * $urandom_range(60, 40) / 100;
    sjw_max = period_fixed / FracScale - DecisionFloor;
    if (sjw_max > period_fixed / FracScale / 8 + 1) sjw_max = period_fixed / FracScale / 8 + 1;
    sjw = $urandom_range(sjw_max, 1);
    actual = real'(period_fixed) / FracScale * (1.0 + mismatch_ppm / 1.0e6);

    test.line_used[LineData] = 1;
    test.regs[RegSlotProto] = PROTO_LIN;
    test.regs[RegSlotPeriod] = period_fixed / FracScale;
    test.regs[RegSlotSample] = sample_fixed / FracScale;
    test.regs[RegSlotFrac] = (period_fixed % FracScale) | ((sample_fixed % FracScale) << 8);
    test.regs[RegSlotSjw] = sjw;
    test.regs[RegSlotExt] = enhanced;
    test.pick_channels();
    test.header = {
      $sformatf(
          "proto lin period_fixed %0d sample_fixed %0d sjw %0d", period_fixed, sample_fixed, sjw
      ),
      $sformatf(" enhanced %0d mismatch_ppm %0d", enhanced, mismatch_ppm)
    };

    test.stream.set(LineData, 1);
    test.stream.run_to(LeadWords * test.build.spc + $urandom_range(period_fixed / FracScale, 1));
    for (int i = 0; i < int'(frames); i++) begin
      // sigrok uses the enhanced checksum for identifiers 62 and 63, classic here
      bit [5:0] id = enhanced ? $urandom_range(61, 0) : $urandom_range(63, 0);
      bit [7:0] pid = lin_pid(id);
      int unsigned count = (id < 32) ? 2 : (id < 48) ? 4 : 8;
      bit [7:0] bytes[$];
      int unsigned sum;
      bit [7:0] checksum;
      longint start = test.stream.now();
      longint byte_start;
      string flags = "-";
      string tokens;

      if ($urandom_range(99, 0) < PidErrorPercent) begin
        pid[6+$urandom_range(1, 0)] ^= 1;
        flags = "parity_err";
      end
      sum = (enhanced && id < 60) ? pid : 0;
      tokens = $sformatf("break,sync:55,pid:%0h", pid);
      if (flags != "-") tokens = {tokens, ",parity_err"};
      bytes.push_back(8'h55);
      bytes.push_back(pid);
      for (int unsigned k = 0; k < count; k++) begin
        bit [7:0] data = $urandom();
        bytes.push_back(data);
        sum += data;
        if (sum > 255) sum -= 255;
        tokens = {tokens, $sformatf(",data:%0h", data)};
      end
      checksum = ~sum;
      if ($urandom_range(99, 0) < ChecksumErrorPercent) begin
        checksum ^= $urandom_range(255, 1);
        flags = (flags == "-") ? "checksum_err" : {flags, ",checksum_err"};
      end
      bytes.push_back(checksum);
      tokens = {tokens, $sformatf(",checksum:%0h", checksum)};
      if (flags != "-" && flags != "parity_err") tokens = {tokens, ",checksum_err"};

      // break of 14 to 16 bits and a delimiter of 1 or 2 bits
      test.stream.set(LineData, 0);
      test.stream.run_to(start + longint'($floor(actual * $urandom_range(16, 14))));
      test.stream.set(LineData, 1);
      test.stream.run_to(test.stream.now() + longint'($floor(actual * $urandom_range(2, 1))));
      foreach (bytes[b]) begin
        byte_start = test.stream.now();
        for (int j = 0; j < 10; j++) begin
          test.stream.set(LineData, (j == 0) ? 1'b0 : (j == 9) ? 1'b1 : bytes[b][j-1]);
          test.stream.run_to(byte_start + longint'($floor(actual * (j + 1))));
        end
        if ($urandom_range(1, 0)) test.stream.run_to(test.stream.now() + longint'($floor(actual)));
      end
      test.stream.run_to(test.stream.now() + longint'($floor(actual * $urandom_range(6, 2))));
      test.add_frame(i, start, test.stream.now(), actual, flags, tokens);
    end
    // sigrok closes the last frame after two idle bytes
    test.stream.run_to(test.stream.now() + longint'($floor(actual * 30)));

    test.write_vcd();
    test.run_model();
  endfunction

  // MAIN
  initial begin
    string out_dir;
    int unsigned uart_cases;
    int unsigned spi_cases;
    int unsigned i2c_cases;
    int unsigned can_cases;
    int unsigned lin_cases;
    int unsigned frames;
    int unsigned seed;
    int manifest;
    string name;

    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("UART_CASES=%d", uart_cases)) uart_cases = 40;
    if (!$value$plusargs("SPI_CASES=%d", spi_cases)) spi_cases = 40;
    if (!$value$plusargs("I2C_CASES=%d", i2c_cases)) i2c_cases = 40;
    if (!$value$plusargs("CAN_CASES=%d", can_cases)) can_cases = 40;
    if (!$value$plusargs("LIN_CASES=%d", lin_cases)) lin_cases = 40;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 8;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);

    manifest = $fopen({out_dir, "/cases.txt"}, "w");
    if (manifest == 0) $fatal(1, "xcheck: cannot write %s/cases.txt", out_dir);
    for (int unsigned i = 0; i < uart_cases; i++) begin
      name = $sformatf("uart_%03d", i);
      uart_case(name, out_dir, frames);
      $fwrite(manifest, "%s %0d\n", name, frames);
    end
    for (int unsigned i = 0; i < spi_cases; i++) begin
      name = $sformatf("spi_%03d", i);
      spi_case(name, out_dir, frames);
      $fwrite(manifest, "%s %0d\n", name, frames);
    end
    for (int unsigned i = 0; i < i2c_cases; i++) begin
      name = $sformatf("i2c_%03d", i);
      i2c_case(name, out_dir, frames);
      $fwrite(manifest, "%s %0d\n", name, frames);
    end
    for (int unsigned i = 0; i < can_cases; i++) begin
      name = $sformatf("can_%03d", i);
      can_case(name, out_dir, frames);
      $fwrite(manifest, "%s %0d\n", name, frames);
    end
    for (int unsigned i = 0; i < lin_cases; i++) begin
      name = $sformatf("lin_%03d", i);
      lin_case(name, out_dir, frames);
      $fwrite(manifest, "%s %0d\n", name, frames);
    end
    $fclose(manifest);
    $display("xcheck: %0d UART, %0d SPI, %0d I2C, %0d CAN and %0d LIN cases of %0d frames, seed %0d",
             uart_cases, spi_cases, i2c_cases, can_cases, lin_cases, frames, seed);
    $finish;
  end

endmodule
