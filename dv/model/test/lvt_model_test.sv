module lvt_model_test;

  import lvt_pkg::*;
  import lvt_model_pkg::*;

  // The cases live in a class so that Verilator compiles each of them once
  // instead of inlining every task into the initial block.
  class lvt_model_cases;

    localparam int unsigned WaveLength = 4096;
    localparam int unsigned UartPeriod = 16;

    // REGISTER OFFSETS
    localparam int unsigned RegMode = 'h010;
    localparam int unsigned RegGlitch = 'h100;
    localparam int unsigned RegQualCtrl = 'h180;
    localparam int unsigned RegQualMask = 'h184;
    localparam int unsigned RegQualMargin = 'h188;
    localparam int unsigned RegQualMin = 'h18C;
    localparam int unsigned RegQualMax = 'h190;
    localparam int unsigned QualStep = 'h20;
    localparam int unsigned RegSlotProto = 'h200;
    localparam int unsigned RegSlotLines = 'h204;
    localparam int unsigned RegSlotPeriod = 'h208;
    localparam int unsigned RegSlotSample = 'h20C;
    localparam int unsigned RegSlotFrac = 'h210;
    localparam int unsigned RegSlotSjw = 'h214;
    localparam int unsigned RegSlotUart = 'h218;
    localparam int unsigned RegSlotSpi = 'h21C;
    localparam int unsigned RegCmpCtrl = 'h400;
    localparam int unsigned RegCmpA = 'h404;
    localparam int unsigned RegCmpB = 'h408;
    localparam int unsigned RegCondCtrl = 'h500;
    localparam int unsigned RegCondSlots = 'h504;
    localparam int unsigned RegBranch = 'h600;
    localparam int unsigned RegCounterLimit = 'h704;
    localparam int unsigned RegTimerState = 'h740;
    localparam int unsigned RegTimerLength = 'h744;
    localparam int unsigned RegHoldoffCtrl = 'h780;
    localparam int unsigned RegHoldoffLen = 'h784;

    // SPI on clock 0, data 1, select 2 (active low), 8 bits MSB first, mode 0
    localparam bit [31:0] SpiLines = 32'h0002_0100;
    localparam bit [31:0] SpiByteMsbFirst = 32'h108;

    lvt_build_t large_build = '{16, 16, 4, 8, 4, 2, 8, 3};
    lvt_build_t small_build = '{4, 8, 2, 4, 2, 1, 4, 2};

    int unsigned passed = 0;
    int unsigned failed = 0;

    bit wave[MaxChannels][WaveLength];
    bit [31:0] regs[int unsigned];

    // CHECKS
    function automatic void check(string name, bit ok);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s", name);
      end
    endfunction

    function automatic void check_record(string name, lvt_model model, int unsigned index,
                                         longint unsigned timestamp, int unsigned state,
                                         int unsigned source, int unsigned field, int unsigned spc);
      lvt_exp_record_t record;
      if (index >= model.records.size()) begin
        check($sformatf("%s: record %0d present", name, index), 0);
        return;
      end
      record = model.records[index];
      check($sformatf(
            "%s: record %0d timestamp %0d (got %0d)", name, index, timestamp, record.timestamp),
            record.timestamp == timestamp);
      check($sformatf(
            "%s: record %0d word %0d (got %0d)", name, index, timestamp / spc, record.word_index),
            record.word_index == timestamp / spc);
      check($sformatf("%s: record %0d state %0d (got %0d)", name, index, state, record.state),
            record.state == state);
      check($sformatf("%s: record %0d source %0d (got %0d)", name, index, source, record.source),
            record.source == source);
      check($sformatf("%s: record %0d field %0d (got %0d)", name, index, field, record.field),
            record.field == field);
    endfunction

    // STIMULUS
    function automatic void clear_wave(bit [MaxChannels-1:0] idle);
      for (int ch = 0; ch < MaxChannels; ch++) begin
        for (int n = 0; n < WaveLength; n++) wave[ch][n] = idle[ch];
      end
    endfunction

    function automatic void set_level(int unsigned ch, int unsigned first, int unsigned count,
                                      bit level);
      for (int unsigned n = first; n < first + count; n++) wave[ch][n] = level;
    endfunction

    // 8N1 frame, least significant bit first
    function automatic void uart_frame(int unsigned ch, int unsigned start, bit [7:0] data);
      set_level(ch, start, UartPeriod, 0);
      for (int j = 0; j < 8; j++) set_level(ch, start + UartPeriod * (j + 1), UartPeriod, data[j]);
      set_level(ch, start + UartPeriod * 9, UartPeriod, 1);
    endfunction

    // mode 0, MSB first, select active low, 8 samples per clock period
    function automatic void spi_word(int unsigned clock, int unsigned data, int unsigned select,
                                     int unsigned start, bit [7:0] value);
      set_level(select, start, 72, 0);
      for (int j = 0; j < 8; j++) begin
        set_level(data, start + 8 * j, 8, value[7-j]);
        set_level(clock, start + 8 * j + 4, 4, 1);
      end
    endfunction

    // 8N1 frame with its own bit length and a stop bit of stop_length samples
    function automatic void uart_frame_timed(int unsigned ch, int unsigned start,
                                             int unsigned bit_length, bit [7:0] data,
                                             int unsigned stop_length);
      set_level(ch, start, bit_length, 0);
      for (int j = 0; j < 8; j++) set_level(ch, start + bit_length * (j + 1), bit_length, data[j]);
      set_level(ch, start + bit_length * 9, stop_length, 1);
    endfunction

    // several words in one select, same timing as spi_word
    function automatic void spi_words(int unsigned clock, int unsigned data, int unsigned select,
                                      int unsigned start, bit [7:0] values[]);
      set_level(select, start, 64 * values.size() + 8, 0);
      foreach (values[w]) begin
        for (int j = 0; j < 8; j++) begin
          set_level(data, start + 64 * w + 8 * j, 8, values[w][7-j]);
          set_level(clock, start + 64 * w + 8 * j + 4, 4, 1);
        end
      end
    endfunction

    function automatic void push_words(lvt_model model, int unsigned first, int unsigned count,
                                       int unsigned spc);
      lvt_word_t word;
      for (int unsigned w = first; w < first + count; w++) begin
        word = '0;
        for (int ch = 0; ch < MaxChannels; ch++) begin
          for (int unsigned k = 0; k < spc; k++) word[ch][k] = wave[ch][w*spc+k];
        end
        model.push_word(word);
      end
    endfunction

    // CONFIGURATIONS
    function automatic void uart_setup();
      regs.delete();
      regs[RegSlotProto]  = PROTO_UART;
      regs[RegSlotLines]  = 0;
      regs[RegSlotPeriod] = UartPeriod;
      regs[RegSlotSample] = UartPeriod / 2;
    endfunction

    function automatic bit [31:0] cmp_ctrl(int unsigned kind, int unsigned field, bit any,
                                           int unsigned occurrence);
      return 32'd1 | (kind << 1) | (field << 8) | (32'(any) << 16) | (occurrence << 20);
    endfunction

    function automatic void condition(int unsigned k, int unsigned slot, int unsigned mask);
      regs[RegCondCtrl+'h10*k]  = 32'h1 | (32'h1 << (4 + slot));
      regs[RegCondSlots+'h10*k] = mask << (8 * slot);
    endfunction

    function automatic bit [31:0] branch(int unsigned kind, int unsigned index, int unsigned action,
                                         int unsigned target);
      return 32'd1 | (kind << 1) | (index << 4) | (action << 16) | (target << 20);
    endfunction

    function automatic void commit_ok(string name, lvt_model model);
      bit [11:0] err_addr;
      check($sformatf("%s: commit accepted", name), model.commit(regs, err_addr));
    endfunction

    // CASES
    // The 0x41 frame starts at sample B0 = start, after the idle wait of 160
    // samples that follows the commit. Bit i is decided at start + 8 + 16 i,
    // and data bit 7 (i = 8) is the last masked bit, so the record carries
    // start + 136 (428 for a start at 292).
    task automatic uart_equal(lvt_build_t build, string name, int unsigned start,
                              int unsigned channel, bit invert);
      lvt_model model = new(build);
      longint unsigned expected = start + 136;
      uart_setup();
      regs[RegSlotLines] = (channel << 8) | (32'(invert) << 12);
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('1);
      uart_frame(channel, start, 'h41);
      if (invert) begin
        for (int n = 0; n < WaveLength; n++) wave[channel][n] = !wave[channel][n];
      end
      push_words(model, 0, 640 / build.spc, build.spc);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, expected, 0, 0, UART_DATA, build.spc);
      check($sformatf("%s: re-armed at %0d", name, expected + 16),
            model.rearm_count() == 1 && model.last_rearm_ts() == expected + 16);
      check($sformatf("%s: armed", name), model.arm_state() == ARM_ARMED);
    endtask

    // 0x41 against 0x40 differs in data bit 0, decided at 316
    task automatic uart_not_equal();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_NE, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h40;
      regs[RegCmpB] = 'hFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA+'h10] = 'h42;
      regs[RegCmpB+'h10] = 'hFF;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 1, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("uart not-equal", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      push_words(model, 0, 40, 16);
      check($sformatf("uart not-equal: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("uart not-equal", model, 0, 316, 0, 0, UART_DATA, 16);
    endtask

    // 0xA5 clocked on rising edges at 44 + 8 j, last bit at 100
    task automatic spi_equal();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi] = SpiByteMsbFirst;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 0, 0);
      regs[RegCmpA] = 'hA5;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("spi equal", model);
      clear_wave(16'h0004);
      spi_word(0, 1, 2, 40, 'hA5);
      push_words(model, 0, 20, 16);
      check($sformatf("spi equal: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("spi equal", model, 0, 100, 0, 0, SPI_WORD, 16);
    endtask

    // 0xA0..0xAF is settled by the four high bits, the fourth at 68
    task automatic spi_range();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi] = SpiByteMsbFirst;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_IN_RANGE, SPI_WORD, 1, 0);
      regs[RegCmpA] = 'hA0;
      regs[RegCmpB] = 'hAF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("spi range", model);
      clear_wave(16'h0004);
      spi_word(0, 1, 2, 40, 'hA5);
      push_words(model, 0, 20, 16);
      check($sformatf("spi range: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("spi range", model, 0, 68, 0, 0, SPI_WORD, 16);
    endtask

    // 0x42, 0x41, 0x42 back to back from 292: only the last frame triggers
    task automatic two_states();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA+'h10] = 'h42;
      regs[RegCmpB+'h10] = 'hFF;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch] = branch(BR_COND, 0, ACT_ADVANCE, 1);
      regs[RegBranch+'h10] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok("two states", model);
      clear_wave('1);
      uart_frame(0, 292, 'h42);
      uart_frame(0, 452, 'h41);
      uart_frame(0, 612, 'h42);
      push_words(model, 0, 60, 16);
      check($sformatf("two states: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("two states", model, 0, 748, 1, 0, UART_DATA, 16);
    endtask

    // Frames at 292 and 452 decide at 428 and 588. A holdoff of 160 re-arms at
    // 588, where the second match must trigger. One sample more misses it.
    task automatic time_holdoff(int unsigned length, bit second);
      string name = $sformatf("time holdoff %0d", length);
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegHoldoffLen] = length;
      commit_ok(name, model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 452, 'h41);
      push_words(model, 0, 45, 16);
      check($sformatf("%s: records (got %0d)", name, model.records.size()),
            model.records.size() == (second ? 2 : 1));
      check_record(name, model, 0, 428, 0, 0, UART_DATA, 16);
      if (second) check_record(name, model, 1, 588, 0, 0, UART_DATA, 16);
      check($sformatf("%s: re-arm at %0d (got %0d)", name, 428 + length, model.last_rearm_ts()),
            model.rearm_count() == 1 && model.last_rearm_ts() == 428 + length);
    endtask

    // With one event of holdoff the second frame is counted, not judged, and
    // re-arms at 589. The third frame triggers at 748.
    task automatic event_holdoff();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegHoldoffCtrl] = 32'h1;
      commit_ok("event holdoff", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 452, 'h41);
      uart_frame(0, 612, 'h41);
      push_words(model, 0, 60, 16);
      check($sformatf("event holdoff: two records (got %0d)", model.records.size()),
            model.records.size() == 2);
      check_record("event holdoff", model, 0, 428, 0, 0, UART_DATA, 16);
      check_record("event holdoff", model, 1, 748, 0, 0, UART_DATA, 16);
      check($sformatf("event holdoff: re-arm at 589 (got %0d)", model.last_rearm_ts()),
            model.rearm_count() == 1 && model.last_rearm_ts() == 589);
      check("event holdoff: in holdoff", model.arm_state() == ARM_HOLDOFF);
    endtask

    // Bits of 17 samples against T = 16. Every bit edge lies 1 after Bn, so
    // with SJW 2 bit k starts at 292 + 17 k and bit 8 is decided at 436. With
    // SJW 0 nothing moves and bit 8 is decided at 428.
    task automatic uart_resync(int unsigned sjw, longint unsigned expected);
      string name = $sformatf("uart resync sjw %0d", sjw);
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegSlotSjw] = sjw;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h55;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('1);
      uart_frame_timed(0, 292, 17, 'h55, 17);
      push_words(model, 0, 40, 16);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, expected, 0, 0, UART_DATA, 16);
    endtask

    // Bits of 18 samples, SJW 1. Each edge is clamped to Bn + 1, so bit k for
    // k = 1..7 starts at 292 + 17 k. The edge at 436 misses the window of bit 8
    // (ends at 435), which samples data bit 6 again and gives 0xD5. The same
    // edge is then early for the stop bit (ph = -7), which starts at 442 and is
    // decided low at 450, a framing error.
    task automatic uart_clamp();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegSlotSjw] = 1;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'hD5;
      regs[RegCmpB] = 'hFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, UART_FRAME_ERR, 1, 0);
      regs[RegCmpA+'h10] = 1;
      regs[RegCmpB+'h10] = 1;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch] = branch(BR_COND, 0, ACT_ADVANCE, 1);
      regs[RegBranch+'h10] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok("uart clamp", model);
      clear_wave('1);
      uart_frame_timed(0, 292, 18, 'h55, 18);
      push_words(model, 0, 40, 16);
      check($sformatf("uart clamp: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("uart clamp", model, 0, 450, 1, 0, UART_FRAME_ERR, 16);
    endtask

    // T = 8, SP = 1. Frame 1 starts at 100 and its stop bit is decided at 173.
    // Frame 2 starts at 174, so its start decision (175) moves to 179 while B0
    // stays 174. Data bit 0 is then decided at max(183, 185) = 185. A B0 moved
    // to 178 would give 187.
    task automatic uart_floor();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_UART;
      regs[RegSlotPeriod] = 8;
      regs[RegSlotSample] = 1;
      regs[RegSlotSjw] = 0;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h01;
      regs[RegCmpB] = 'h01;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("uart floor", model);
      clear_wave('1);
      set_level(0, 100, 8, 0);
      for (int j = 0; j < 8; j++) set_level(0, 108 + 8 * j, 8, j == 0 || j == 6);
      set_level(0, 172, 2, 1);
      set_level(0, 174, 8, 0);
      for (int j = 0; j < 8; j++) set_level(0, 182 + 8 * j, 8, j == 0 || j == 6);
      push_words(model, 0, 30, 16);
      check($sformatf("uart floor: two records (got %0d)", model.records.size()),
            model.records.size() == 2);
      check_record("uart floor", model, 0, 109, 0, 0, UART_DATA, 16);
      check_record("uart floor", model, 1, 185, 0, 0, UART_DATA, 16);
    endtask

    // A 3-sample high pulse over the start-bit sample point (299..301) is a
    // false start unless the channel filter (N = 4) removes it.
    task automatic glitch_filter();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegGlitch] = 4;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("glitch filter", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      set_level(0, 299, 3, 1);
      push_words(model, 0, 40, 16);
      check($sformatf("glitch filter: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("glitch filter", model, 0, 428, 0, 0, UART_DATA, 16);
    endtask

    // Select released at 72 after four bits. The word comparator (low nibble,
    // decided at the last bit) never decides, and the abort event triggers.
    task automatic spi_abort();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi] = SpiByteMsbFirst;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 1, 0);
      regs[RegCmpA] = 'hA5;
      regs[RegCmpB] = 'h0F;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, SPI_CS_ABORT, 1, 0);
      regs[RegCmpA+'h10] = 1;
      regs[RegCmpB+'h10] = 1;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok("spi abort", model);
      clear_wave(16'h0004);
      spi_word(0, 1, 2, 40, 'hA5);
      set_level(2, 72, 100, 1);
      set_level(0, 72, 100, 0);
      push_words(model, 0, 20, 16);
      check($sformatf("spi abort: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("spi abort", model, 0, 72, 0, 0, SPI_CS_ABORT, 16);
    endtask

    // Rising clock edges at 44 and 48: the second is under the floor and
    // gives BITRATE_ERR at 48.
    task automatic spi_rate_error();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi] = SpiByteMsbFirst;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, BITRATE_ERR, 1, 0);
      regs[RegCmpA] = 1;
      regs[RegCmpB] = 1;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("spi rate error", model);
      clear_wave(16'h0004);
      set_level(2, 40, 60, 0);
      set_level(0, 44, 2, 1);
      set_level(0, 48, 2, 1);
      push_words(model, 0, 20, 16);
      check($sformatf("spi rate error: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("spi rate error", model, 0, 48, 0, 0, BITRATE_ERR, 16);
    endtask

    // Word 0 == 0x12 AND word 1 == 0x34 in one slot term. The level of word 0
    // survives the first bit of word 1, so the AND completes at 164.
    task automatic spi_two_words(bit [7:0] first_word, int unsigned expected_records);
      string name = $sformatf("spi words 0x%0h 0x34", first_word);
      lvt_model model = new(large_build);
      bit [7:0] values[] = '{first_word, 8'h34};
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi] = SpiByteMsbFirst;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 0, 0);
      regs[RegCmpA] = 'h12;
      regs[RegCmpB] = 'hFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 0, 1);
      regs[RegCmpA+'h10] = 'h34;
      regs[RegCmpB+'h10] = 'hFF;
      regs[RegCondCtrl] = 32'h11;
      regs[RegCondSlots] = 32'h13;
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave(16'h0004);
      spi_words(0, 1, 2, 40, values);
      push_words(model, 0, 20, 16);
      check($sformatf("%s: records (got %0d)", name, model.records.size()),
            model.records.size() == expected_records);
      if (expected_records != 0) check_record(name, model, 0, 164, 0, 0, SPI_WORD, 16);
    endtask

    // Limit 2 on the 0x41 condition: the second frame (588) triggers.
    task automatic counter_limit();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegCounterLimit] = 2;
      regs[RegBranch] = branch(BR_COUNTER, 0, ACT_TRIGGER, 0);
      commit_ok("counter", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 452, 'h41);
      push_words(model, 0, 45, 16);
      check($sformatf("counter: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("counter", model, 0, 588, 0, 0, UART_DATA, 16);
    endtask

    // State 1 is entered at 429 with timer 0 bound to it. Length 100 times out
    // at 529. Length 200 keeps the frame at 588 within the window.
    task automatic timer_window(bit inside_window);
      string name = inside_window ? "timer within" : "timer timeout";
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegTimerState] = 1;
      regs[RegTimerLength] = inside_window ? 200 : 100;
      regs[RegBranch] = branch(BR_COND, 0, ACT_ADVANCE, 1);
      if (inside_window)
        regs[RegBranch+'h10] = branch(BR_COND, 0, ACT_TRIGGER, 0) | (WIN_WITHIN << 8);
      else regs[RegBranch+'h10] = branch(BR_TIMEOUT, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 452, 'h41);
      push_words(model, 0, 40, 16);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      if (inside_window) check_record(name, model, 0, 588, 1, 0, UART_DATA, 16);
      else check_record(name, model, 0, 529, 1, SrcTimer0, TIMER0, 16);
    endtask

    // BURST OF EVENTS IN ONE WORD
    // Four SPI slots with 4-bit words start a word at 112, 114, 116 and 118,
    // and slot 0 drops a clock edge at 115 (BITRATE_ERR). Condition 0 is the OR
    // of all of them, so it fires five times in word 7.
    function automatic void burst_setup();
      regs.delete();
      for (int s = 0; s < 4; s++) begin
        regs[RegSlotProto+'h40*s] = PROTO_SPI;
        regs[RegSlotLines+'h40*s] = s | (4 << 8) | (5 << 16);
        regs[RegSlotSpi+'h40*s] = 4;
        regs[RegCmpCtrl+'h40*s] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 1, 0);
        regs[RegCmpB+'h40*s] = 0;
      end
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, BITRATE_ERR, 1, 0);
      regs[RegCmpB+'h10] = 0;
      regs[RegCondCtrl] = 32'hF1;
      regs[RegCondSlots] = 32'h0101_0103;
    endfunction

    function automatic void burst_wave();
      clear_wave(16'h0020);
      set_level(5, 100, 40, 0);
      for (int s = 0; s < 4; s++) set_level(s, 112 + 2 * s, 2, 1);
      set_level(0, 115, 2, 1);
    endfunction

    // States 0 to 3 advance on every event and state 4 triggers. The fifth
    // event (118) is not evaluated, so no trigger follows.
    task automatic overrun();
      lvt_model model = new(large_build);
      burst_setup();
      for (int st = 0; st < 4; st++)
        regs[RegBranch+'h10*st] = branch(BR_COND, 0, ACT_ADVANCE, st + 1);
      regs[RegBranch+'h40] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("overrun", model);
      burst_wave();
      push_words(model, 0, 12, 16);
      check($sformatf("overrun: no record (got %0d)", model.records.size()),
            model.records.size() == 0);
      check("overrun: sticky overrun", model.overrun_seen());
      check($sformatf("overrun: state 4 (got %0d)", model.seq_state()), model.seq_state() == 4);
    endtask

    // With state 3 triggering, the fourth step is the trigger at 116 (slot 2)
    task automatic four_steps();
      lvt_model model = new(large_build);
      burst_setup();
      for (int st = 0; st < 3; st++)
        regs[RegBranch+'h10*st] = branch(BR_COND, 0, ACT_ADVANCE, st + 1);
      regs[RegBranch+'h30] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("four steps", model);
      burst_wave();
      push_words(model, 0, 12, 16);
      check($sformatf("four steps: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("four steps", model, 0, 116, 3, 2, SPI_WORD, 16);
      check("four steps: no overrun", !model.overrun_seen());
    endtask

    // Counter limits 1, 2 and 3 reached inside word 7 at 112, 114 and 115
    task automatic counter_burst(int unsigned limit, longint unsigned expected, int unsigned source,
                                 int unsigned field);
      string name = $sformatf("counter burst limit %0d", limit);
      lvt_model model = new(large_build);
      burst_setup();
      regs[RegCounterLimit] = limit;
      regs[RegBranch] = branch(BR_COUNTER, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      burst_wave();
      push_words(model, 0, 12, 16);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, expected, 0, source, field, 16);
    endtask

    // A commit after the word deciding 0x41 (word 26) is pushed drops it. The
    // frame at 608 comes 172 samples after the first stop bit, past the idle
    // wait of the new epoch, and decides at 744.
    task automatic commit_flush();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("commit flush", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 608, 'h41);
      push_words(model, 0, 27, 16);
      commit_ok("commit flush second", model);
      push_words(model, 27, 25, 16);
      check($sformatf("commit flush: one record (got %0d)", model.records.size()),
            model.records.size() == 1);
      check_record("commit flush", model, 0, 744, 0, 0, UART_DATA, 16);
    endtask

    // DISARM after the deciding word, and single shot over two frames
    task automatic disarm_and_single_shot();
      lvt_model model = new(large_build);
      lvt_model single = new(large_build);
      uart_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("disarm", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      uart_frame(0, 452, 'h41);
      push_words(model, 0, 27, 16);
      model.disarm();
      push_words(model, 27, 33, 16);
      check($sformatf("disarm: no record (got %0d)", model.records.size()),
            model.records.size() == 0);
      check("disarm: disarmed", model.arm_state() == ARM_DISARMED);

      regs[RegMode] = 1;
      commit_ok("single shot", single);
      push_words(single, 0, 60, 16);
      check($sformatf("single shot: one record (got %0d)", single.records.size()),
            single.records.size() == 1);
      check_record("single shot", single, 0, 428, 0, 0, UART_DATA, 16);
      check("single shot: done", single.arm_state() == ARM_DONE);
    endtask

    // High pulses on channel 5: 50..57 (width 8) and 100..119 (width 20).
    // LESS than 10 reports at 58, INSIDE 15..25 at 120.
    task automatic pulse_width(int unsigned mode, longint unsigned expected);
      string name = $sformatf("pulse width mode %0d", mode);
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegQualCtrl] = QUAL_PULSE | (5 << 12) | (mode << 20);
      regs[RegQualMin]  = (mode == PULSE_LESS) ? 10 : 15;
      regs[RegQualMax]  = 25;
      regs[RegCondCtrl] = 32'h101;
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('0);
      set_level(5, 50, 8, 1);
      set_level(5, 100, 20, 1);
      push_words(model, 0, 12, 16);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, expected, 0, SrcQual0, QUAL0, 16);
    endtask

    // Clock (channel 0) rises at 40, 80 and 120, and data channels 1 and 2
    // change at 37, 82 and 130. SETUP 4 fails at 40 (40 - 37 = 3). HOLD 3
    // fails at 82 (ETP 81, 81 - 80 = 1). The edge at 120 passes both.
    task automatic setup_hold();
      lvt_model model = new(large_build);
      regs.delete();
      regs[RegQualCtrl+QualStep] = QUAL_SETUP_HOLD;
      regs[RegQualMask+QualStep] = 'b110;
      regs[RegQualMargin+QualStep] = 4 | (3 << 8);
      regs[RegCondCtrl] = 32'h201;
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok("setup hold", model);
      clear_wave('0);
      set_level(0, 40, 4, 1);
      set_level(0, 80, 4, 1);
      set_level(0, 120, 4, 1);
      set_level(1, 37, 200, 1);
      set_level(2, 82, 48, 1);
      push_words(model, 0, 12, 16);
      check($sformatf("setup hold: two records (got %0d)", model.records.size()),
            model.records.size() == 2);
      check_record("setup hold", model, 0, 40, 0, SrcQual0 + 1, QUAL1, 16);
      check_record("setup hold", model, 1, 82, 0, SrcQual0 + 1, QUAL1, 16);
    endtask

    // Random 8N1 frames with the transmitter up to 3% off the nominal period,
    // each after the idle wait of 10 bits. The record must fall inside the
    // transmitted data bit 7.
    task automatic uart_random(int unsigned frames);
      int unsigned errors = 0;
      for (int unsigned i = 0; i < frames; i++) begin
        lvt_model model = new(large_build);
        int unsigned period = $urandom_range(8, 60);
        int unsigned fraction = $urandom_range(0, 255);
        real nominal = period + fraction / 256.0;
        int mismatch = $urandom_range(0, 600);  // 0.01% steps from -3% to +3%
        real actual = nominal * (1.0 + (mismatch - 300) / 10000.0);
        int unsigned start = int'($ceil(nominal * 10)) + $urandom_range(0, 40);
        bit [7:0] data = $urandom();
        int unsigned sjw = $urandom_range(0, (period - 5 < 4) ? period - 5 : 4);
        int unsigned first_sample;
        int unsigned last_sample;

        regs.delete();
        regs[RegSlotProto] = PROTO_UART;
        regs[RegSlotPeriod] = period;
        regs[RegSlotSample] = period / 2;
        regs[RegSlotFrac] = fraction | (fraction << 8);
        regs[RegSlotSjw] = sjw;
        regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
        regs[RegCmpA] = data;
        regs[RegCmpB] = 'hFF;
        condition(0, 0, 'b1);
        regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
        commit_ok("uart random", model);

        clear_wave('1);
        for (int j = 0; j < 10; j++) begin
          first_sample = start + int'($floor(actual * j));
          last_sample  = start + int'($floor(actual * (j + 1)));
          set_level(0, first_sample, last_sample - first_sample,
                    (j == 0) ? 1'b0 : (j == 9) ? 1'b1 : data[j-1]);
        end
        push_words(model, 0, (start + int'(actual * 12)) / 16 + 2, 16);

        first_sample = start + int'($floor(actual * 8));
        last_sample  = start + int'($floor(actual * 9));
        if (model.records.size() != 1 || model.records[0].timestamp < first_sample ||
            model.records[0].timestamp >= last_sample) begin
          errors++;
          $display("uart random: T %0.3f, actual %0.3f, SJW %0d, data 0x%0h, %0d records", nominal,
                   actual, sjw, data, model.records.size());
        end
      end
      check($sformatf("uart random: %0d frames decoded (%0d wrong)", frames, errors), errors == 0);
    endtask

    // Random SPI words in every mode. The last bit is taken at the last
    // sampling edge, which gives the record exactly.
    task automatic spi_random(int unsigned words);
      int unsigned errors = 0;
      for (int unsigned i = 0; i < words; i++) begin
        lvt_model model = new(large_build);
        int unsigned bits = $urandom_range(4, 32);
        int unsigned half = $urandom_range(3, 12);
        bit cpol = $urandom();
        bit cpha = $urandom();
        bit msb_first = $urandom();
        bit cs_high = $urandom();
        int unsigned select_start = $urandom_range(20, 40);
        bit [31:0] value = $urandom();
        bit [31:0] mask = (bits == 32) ? '1 : (32'd1 << bits) - 1;
        longint unsigned expected;
        int unsigned index;
        int unsigned leading;

        value &= mask;
        regs.delete();
        regs[RegSlotProto] = PROTO_SPI;
        regs[RegSlotLines] = 32'h0007_0503;
        regs[RegSlotSpi] = bits | (32'(msb_first) << 8) | (32'(cpol) << 9) | (32'(cpha) << 10) |
            (32'(cs_high) << 11);
        regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, SPI_WORD, 0, 0);
        regs[RegCmpA] = value;
        regs[RegCmpB] = mask;
        condition(0, 0, 'b1);
        regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
        commit_ok("spi random", model);

        clear_wave('0);
        set_level(3, 0, WaveLength, cpol);
        set_level(7, 0, WaveLength, !cs_high);
        set_level(7, select_start, 2 * half * bits + half, cs_high);
        for (int j = 0; j < int'(bits); j++) begin
          leading = select_start + half + 2 * half * j;
          index   = msb_first ? bits - 1 - j : j;
          set_level(5, cpha ? leading : leading - half, 2 * half, value[index]);
          set_level(3, leading, half, !cpol);
        end
        expected = select_start + half + 2 * half * (bits - 1) + (cpha ? half : 0);
        push_words(model, 0, (select_start + 2 * half * bits) / 16 + 4, 16);

        if (model.records.size() != 1 || model.records[0].timestamp != expected) begin
          errors++;
          $display("spi random: %0d bits, half %0d, mode %0d%0d, value 0x%0h, %0d records", bits,
                   half, cpol, cpha, value, model.records.size());
        end
      end
      check($sformatf("spi random: %0d words decoded (%0d wrong)", words, errors), errors == 0);
    endtask

    // 8E1. The 0x41 frame at 292 carries parity 1 where even parity needs 0,
    // decided at 444. A low line from 592 is a break, reported at its stop bit
    // (592 + 8 + 16 * 10 = 760).
    task automatic parity_and_break();
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegSlotUart] = 8 | (PARITY_EVEN << 4);
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_PARITY_ERR, 1, 0);
      regs[RegCmpB] = 0;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, UART_BREAK, 1, 0);
      regs[RegCmpB+'h10] = 0;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok("parity and break", model);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      set_level(0, 436, UartPeriod, 1);
      set_level(0, 452, UartPeriod, 1);
      set_level(0, 592, 200, 0);
      push_words(model, 0, 57, 16);
      check($sformatf("parity and break: two records (got %0d)", model.records.size()),
            model.records.size() == 2);
      check_record("parity and break", model, 0, 444, 0, 0, UART_PARITY_ERR, 16);
      check_record("parity and break", model, 1, 760, 0, 0, UART_BREAK, 16);
    endtask

    function automatic void check_entry(string name, const ref lvt_model_field_t entries[$],
                                        input int unsigned index, input field_id_e field,
                                        input int unsigned occurrence, input bit [31:0] value,
                                        input longint first_sample, input longint last_sample);
      string entry_name = $sformatf("%s: entry %0d", name, index);
      lvt_model_field_t entry;
      if (index >= entries.size()) begin
        check($sformatf("%s present", entry_name), 0);
        return;
      end
      entry = entries[index];
      check($sformatf("%s field %s (got %s)", entry_name, field.name(), entry.field.name()),
            entry.field == field);
      check($sformatf("%s occurrence %0d (got %0d)", entry_name, occurrence, entry.occurrence),
            entry.occurrence == occurrence);
      check($sformatf("%s value 0x%0h (got 0x%0h)", entry_name, value, entry.value),
            entry.value == value);
      check($sformatf("%s first sample %0d (got %0d)", entry_name, first_sample, entry.first_sample),
            entry.first_sample == first_sample);
      check($sformatf("%s last sample %0d (got %0d)", entry_name, last_sample, entry.last_sample),
            entry.last_sample == last_sample);
    endfunction

    // Same streams as parity_and_break, spi_abort and spi_two_words, read
    // back through the field log.
    task automatic field_log();
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] values[] = '{'h12, 'h34};

      uart_setup();
      regs[RegSlotUart] = 8 | (PARITY_EVEN << 4);
      commit_ok("field log uart", model);
      model.log_fields(1);
      clear_wave('1);
      uart_frame(0, 292, 'h41);
      set_level(0, 436, UartPeriod, 1);
      set_level(0, 452, UartPeriod, 1);
      set_level(0, 592, 200, 0);
      push_words(model, 0, 57, 16);
      model.take_field_log(0, entries);
      check($sformatf("field log uart: 6 entries (got %0d)", entries.size()), entries.size() == 6);
      check_entry("field log uart", entries, 0, UART_DATA, 0, 'h41, 316, 428);
      check_entry("field log uart", entries, 1, UART_PARITY, 0, 1, 444, 444);
      check_entry("field log uart", entries, 2, UART_PARITY_ERR, 0, 1, 444, 444);
      check_entry("field log uart", entries, 3, UART_DATA, 0, 0, 616, 728);
      check_entry("field log uart", entries, 4, UART_PARITY, 0, 0, 744, 744);
      check_entry("field log uart", entries, 5, UART_BREAK, 0, 1, 760, 760);
      check("field log uart: no error flag on data", !entries[0].error && entries[2].error);

      model = new(large_build);
      regs.delete();
      regs[RegSlotProto] = PROTO_SPI;
      regs[RegSlotLines] = SpiLines;
      regs[RegSlotSpi]   = SpiByteMsbFirst;
      commit_ok("field log spi", model);
      model.log_fields(1);
      clear_wave(16'h0004);
      spi_word(0, 1, 2, 40, 'hA5);
      set_level(2, 72, 100, 1);
      set_level(0, 72, 100, 0);
      spi_words(0, 1, 2, 200, values);
      push_words(model, 0, 40, 16);
      model.take_field_log(0, entries);
      check($sformatf("field log spi: 3 entries (got %0d)", entries.size()), entries.size() == 3);
      check_entry("field log spi", entries, 0, SPI_CS_ABORT, 0, 1, 72, 72);
      check_entry("field log spi", entries, 1, SPI_WORD, 0, 'h12, 204, 260);
      check_entry("field log spi", entries, 2, SPI_WORD, 1, 'h34, 268, 324);
      model.take_field_log(0, entries);
      check("field log spi: emptied by take", entries.size() == 0);
    endtask

    task automatic refused_commit();
      lvt_model model = new(large_build);
      lvt_model small_model = new(small_build);
      bit [11:0] err_addr;

      regs.delete();
      regs[RegGlitch+4*2] = 17;
      regs[RegCounterLimit] = 0;
      regs[RegSlotPeriod+'h40] = 7;
      check("refused: glitch 17 refused", !model.commit(regs, err_addr));
      check($sformatf("refused: address 0x108 (got 0x%0h)", err_addr), err_addr == 'h108);
      check("refused: still disarmed", model.arm_state() == ARM_DISARMED);

      regs.delete();
      regs[RegSlotSjw] = 3;
      check("refused: SJW 3 at T = 8 accepted", model.commit(regs, err_addr));

      regs.delete();
      regs[RegSlotSjw] = 4;
      regs[RegCounterLimit] = 32'h0100_0001;
      check("refused: period minus SJW refused", !model.commit(regs, err_addr));
      check($sformatf("refused: SJW rule at 0x208 (got 0x%0h)", err_addr), err_addr == 'h208);

      regs.delete();
      regs[RegSlotSample+'h40] = 8;
      regs[RegSlotSample] = 0;
      regs[RegSlotFrac] = 32'h0000_FF00;
      check("refused: sample point below 1.0 refused", !model.commit(regs, err_addr));
      check($sformatf("refused: SP floor at 0x20c (got 0x%0h)", err_addr), err_addr == 'h20C);

      regs.delete();
      regs[RegSlotSample+'h40] = 8;
      check("refused: sample point at T refused", !model.commit(regs, err_addr));
      check($sformatf("refused: SP < T at 0x248 (got 0x%0h)", err_addr), err_addr == 'h248);

      regs.delete();
      regs[RegSlotSample] = 0;
      regs[RegSlotSjw] = 4;
      check("refused: SP and SJW refused", !model.commit(regs, err_addr));
      check($sformatf("refused: SJW before SP at 0x208 (got 0x%0h)", err_addr), err_addr == 'h208);

      regs.delete();
      regs[RegTimerLength+4] = 0;
      regs[RegTimerLength]   = 15;
      check("refused: timer of 15 refused", !model.commit(regs, err_addr));
      check($sformatf("refused: timer at 0x744 (got 0x%0h)", err_addr), err_addr == 'h744);

      regs.delete();
      regs[RegHoldoffLen+4] = 0;
      regs[RegHoldoffLen]   = 7;
      check("refused: holdoff of 7 refused", !model.commit(regs, err_addr));
      check($sformatf("refused: holdoff at 0x784 (got 0x%0h)", err_addr), err_addr == 'h784);

      // window timer 1 is absent from the small build
      regs.delete();
      regs[RegBranch+8] = branch(BR_COND, 0, ACT_TRIGGER, 0) | (1 << 12);
      check("refused: unused window timer accepted", small_model.commit(regs, err_addr));
      regs[RegBranch+8] |= WIN_WITHIN << 8;
      check("refused: window on timer 1 refused", !small_model.commit(regs, err_addr));
      check($sformatf("refused: window at 0x608 (got 0x%0h)", err_addr), err_addr == 'h608);

      regs.delete();
      regs[RegBranch+4] = branch(BR_COND, 0, ACT_ADVANCE, 5);
      check("refused: small build target refused", !small_model.commit(regs, err_addr));
      check($sformatf("refused: address 0x604 (got 0x%0h)", err_addr), err_addr == 'h604);

      regs.delete();
      regs[RegSlotPeriod] = 32'h0100_0000;
      regs[RegSlotSjw] = 32'h00FF_FFFA;
      check("refused: 2^24 period accepted", model.commit(regs, err_addr));
      check("refused: armed after good commit", model.arm_state() == ARM_ARMED);

      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, 7, 0, 0);
      check("refused: undefined field refused", !model.commit(regs, err_addr));
      check($sformatf("refused: address 0x410 (got 0x%0h)", err_addr), err_addr == 'h410);
      check("refused: still armed", model.arm_state() == ARM_ARMED);
    endtask

    // FALSE START AND FLOOR
    // T = 8, SP = 1, SJW 0. A 0xFF frame at 100 passes the idle wait, and its
    // stop bit is decided at 173. A one-sample low pulse at 200 hard-syncs and
    // is sampled high at 201, a false start. The real start edge at 200 + gap
    // is decided at 201 + gap, which is gap samples after the false start and
    // needs no floor. The start bit is high again from 202 + gap, so a start
    // decision moved to 207 would be a second false start and lose the frame.
    // Data bit j is decided at 209 + gap + 8 j, and bit 7 of 0x41 carries the
    // record at 265 + gap.
    task automatic false_start(int unsigned gap);
      string name = $sformatf("false start gap %0d", gap);
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      int unsigned edge_sample = 200 + gap;
      bit [7:0] data = 'h41;

      regs.delete();
      regs[RegSlotProto] = PROTO_UART;
      regs[RegSlotPeriod] = 8;
      regs[RegSlotSample] = 1;
      regs[RegSlotSjw] = 0;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = data;
      regs[RegCmpB] = 'hFF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);

      clear_wave('1);
      set_level(0, 100, 8, 0);
      set_level(0, 200, 1, 0);
      set_level(0, edge_sample, 2, 0);
      for (int j = 0; j < 8; j++) set_level(0, edge_sample + 8 + 8 * j, 8, data[j]);
      push_words(model, 0, 26, 16);

      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, 265 + gap, 0, 0, UART_DATA, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: two fields (got %0d)", name, entries.size()), entries.size() == 2);
      check_entry(name, entries, 0, UART_DATA, 0, 'hFF, 109, 165);
      check_entry(name, entries, 1, UART_DATA, 0, data, 209 + gap, 265 + gap);
    endtask

    // UART GLITCHES BEFORE A START BIT
    // 8N1 at T = 8, glitch filter off. A 0xFF frame puts its stop decision
    // at 176, position 0 of a word in both builds, and one-sample low glitches
    // follow it before a 0x41 frame. Each glitch edge is a start candidate
    // whose start decision is raised to 182 by the floor when needed. With
    // SP = 2 the glitches at 177, 179 and 181 are all sampled high (at 182,
    // 182 and 183), so three false starts come and go in the stop word and
    // the edge at 184 starts the frame at 186. With SP = 4 the real start
    // edge comes before 182, so the first glitch candidate reads low and
    // starts the frame with B0 = 177. The rising edge of data bit 0 then
    // resyncs by at most SJW 2, and the stop word holds three decisions
    // (176, 182 and 191) in the large build, two in the small one. A second
    // glitch before the start decision of the first is a candidate of its
    // own: with glitches at 177 and 181 (SP 2) or 177 and 179 (SP 4) and the
    // start edge at 183, the first is sampled high at 182 and the second
    // reads the start bit at 183, so B0 is the second glitch edge.
    task automatic uart_glitch_start(lvt_build_t build, int unsigned sample_point,
                                     int unsigned sjw, int unsigned lows[$],
                                     int unsigned start_edge, longint unsigned expected[$],
                                     int unsigned false_count);
      string name = $sformatf("uart glitch start spc %0d SP %0d, %0d glitches, start %0d",
                              build.spc, sample_point, lows.size(), start_edge);
      lvt_model model = new(build);
      lvt_model_decision_t all[$];
      int unsigned first_frame = 176 - 72 - sample_point;
      int unsigned false_starts = 0;
      bit [7:0] data = 'h41;
      bit value;

      regs.delete();
      regs[RegSlotProto] = PROTO_UART;
      regs[RegSlotPeriod] = 8;
      regs[RegSlotSample] = sample_point;
      regs[RegSlotSjw] = sjw;
      commit_ok(name, model);

      clear_wave('1);
      set_level(0, first_frame, 8, 0);
      foreach (lows[i]) set_level(0, lows[i], 1, 0);
      set_level(0, start_edge, 8, 0);
      for (int j = 0; j < 8; j++) set_level(0, start_edge + 8 + 8 * j, 8, data[j]);
      for (int unsigned w = 0; w < 320 / build.spc; w++) begin
        push_words(model, w, 1, build.spc);
        foreach (model.slots[0].decisions[i]) all.push_back(model.slots[0].decisions[i]);
        false_starts += model.slots[0].bitrec.false_starts.size();
      end

      for (int k = 0; k < 10; k++) expected.push_front(longint'(first_frame + sample_point + 8 * (9 - k)));
      check($sformatf("%s: %0d decisions (got %0d)", name, expected.size(), all.size()),
            all.size() == expected.size());
      foreach (expected[i]) begin
        if (i >= all.size()) break;
        if (i < 10) value = (i != 0);
        else if (i == 10) value = 0;
        else if (i < 19) value = data[i-11];
        else value = 1;
        check($sformatf("%s: decision %0d at %0d value %0d (got %0d value %0d)", name, i,
                        expected[i], value, all[i].sample, all[i].value),
              all[i].sample == expected[i] && all[i].value == value && all[i].sof == (i % 10 == 0));
      end
      check($sformatf("%s: %0d false starts (got %0d)", name, false_count, false_starts),
            false_starts == false_count);
    endtask

    // Small build, T = 20, SP = 12, so a start decision falls more than a
    // word after its edge. The glitch at 300 is a false start at 312. After
    // it only edges from 304 on are candidates, so the glitch at 302 is
    // skipped and the edge at 313 starts the frame, decided at 325. Taking
    // 302 instead would read the start bit low at 314.
    task automatic uart_skipped_candidate();
      string name = "uart candidate skipped after a false start";
      lvt_model model = new(small_build);
      lvt_model_decision_t all[$];
      bit [7:0] data = 'h41;
      regs.delete();
      regs[RegSlotProto] = PROTO_UART;
      regs[RegSlotPeriod] = 20;
      regs[RegSlotSample] = 12;
      regs[RegSlotSjw] = 0;
      commit_ok(name, model);
      clear_wave('1);
      set_level(0, 300, 1, 0);
      set_level(0, 302, 1, 0);
      set_level(0, 313, 20, 0);
      for (int j = 0; j < 8; j++) set_level(0, 333 + 20 * j, 20, data[j]);
      for (int unsigned w = 0; w < 70; w++) begin
        push_words(model, w, 1, 8);
        foreach (model.slots[0].decisions[i]) all.push_back(model.slots[0].decisions[i]);
      end
      check($sformatf("%s: 10 decisions (got %0d)", name, all.size()), all.size() == 10);
      if (all.size() > 0)
        check($sformatf("%s: start at 325 (got %0d)", name, all[0].sample),
              all[0].sample == 325 && all[0].sof && !all[0].value);
      if (all.size() > 1)
        check($sformatf("%s: data bit 0 at 345 (got %0d)", name, all[1].sample),
              all[1].sample == 345 && all[1].value);
    endtask

    // UART IDLE WAIT AFTER A RESTART
    // 8N1 at T = 16 needs floor(10 T) = 160 high samples before the first
    // start edge. From a commit into a high line the edge at 160 starts a frame
    // and 159 does not. When the line rises at 40, the wait counts from 40.
    // A frame that the wait rejects is lost, and later edges inside it are
    // rejected too, since the line was not high long enough before them.
    task automatic uart_idle_wait(int unsigned rise, int unsigned start, bit decoded);
      string name = $sformatf("uart idle wait rise %0d start %0d", rise, start);
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      uart_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      set_level(0, 0, rise, 0);
      uart_frame(0, start, 'h41);
      push_words(model, 0, (start + 200) / 16, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: %0d fields (got %0d)", name, decoded, entries.size()),
            entries.size() == decoded);
      if (decoded) check_entry(name, entries, 0, UART_DATA, 0, 'h41, start + 24, start + 136);
    endtask

    // The wait ends at sample 160 of the high line after the commit, so the
    // pulse at 200 starts a frame and is sampled high at 208, a false start.
    // The wait does not come back: the frame at 230, 29 samples after the
    // pulse, is decoded, and so is the one at 540.
    task automatic uart_idle_false_start();
      string name = "uart idle wait ended before a false start";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      uart_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      set_level(0, 200, 1, 0);
      uart_frame(0, 230, 'h41);
      uart_frame(0, 540, 'h42);
      push_words(model, 0, 47, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: two fields (got %0d)", name, entries.size()), entries.size() == 2);
      check_entry(name, entries, 0, UART_DATA, 0, 'h41, 254, 366);
      check_entry(name, entries, 1, UART_DATA, 0, 'h42, 564, 676);
    endtask

    // STATUS STATE OUTSIDE ARMED
    // The two_states streams: 0x41 at 452 advances to state 1 at 588, and 0x42
    // at 612 triggers in state 1 at 748 (word 46). STATUS[6:4] reads 1 while
    // armed in state 1 and 0 in HOLDOFF or DONE. The default holdoff of 16
    // re-arms into state 0 at 764 (word 47).
    task automatic status_state(bit single_shot);
      string name = single_shot ? "status in done" : "status in holdoff";
      lvt_model model = new(large_build);
      uart_setup();
      regs[RegMode] = single_shot;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA] = 'h41;
      regs[RegCmpB] = 'hFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCmpA+'h10] = 'h42;
      regs[RegCmpB+'h10] = 'hFF;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch] = branch(BR_COND, 0, ACT_ADVANCE, 1);
      regs[RegBranch+'h10] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('1);
      uart_frame(0, 292, 'h42);
      uart_frame(0, 452, 'h41);
      uart_frame(0, 612, 'h42);

      // words 0 to 45 processed
      push_words(model, 0, 47, 16);
      check($sformatf("%s: armed before the trigger", name), model.arm_state() == ARM_ARMED);
      check($sformatf("%s: state 1 while armed (got %0d)", name, model.seq_state()),
            model.seq_state() == 1);

      // word 46 processed
      push_words(model, 47, 1, 16);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, 748, 1, 0, UART_DATA, 16);
      check($sformatf("%s: arm state (got %0d)", name, model.arm_state()),
            model.arm_state() == (single_shot ? ARM_DONE : ARM_HOLDOFF));
      check($sformatf("%s: state reads 0 (got %0d)", name, model.seq_state()),
            model.seq_state() == 0);

      // word 47 processed
      push_words(model, 48, 4, 16);
      if (single_shot) begin
        check($sformatf("%s: still done", name), model.arm_state() == ARM_DONE);
      end else begin
        check($sformatf("%s: re-armed at 764 (got %0d)", name, model.last_rearm_ts()),
              model.arm_state() == ARM_ARMED && model.last_rearm_ts() == 764);
      end
      check($sformatf("%s: state 0 after (got %0d)", name, model.seq_state()),
            model.seq_state() == 0);
      model.disarm();
      check($sformatf("%s: state 0 when disarmed", name), model.seq_state() == 0);
    endtask

    // CTRL AND ERROR_ADDR
    // ERROR_ADDR keeps the last refused address across a good commit. ARM with
    // DISARM is a DISARM, even over illegal shadows. Without pstrb_i[0] the
    // write does nothing.
    task automatic ctrl_write();
      lvt_model model = new(large_build);
      bit [11:0] err_addr;
      lvt_ctrl_result_e result;
      bit [31:0] good[int unsigned];
      bit [31:0] bad[int unsigned];

      bad[RegGlitch+4*3] = 17;
      result = model.write_ctrl(32'h1, 4'b0001, bad, err_addr);
      check($sformatf("ctrl: ARM refused (got %s)", result.name()), result == CTRL_REFUSED);
      check($sformatf("ctrl: ERROR_ADDR 0x10c (got 0x%0h)", model.last_error_addr()),
            model.last_error_addr() == 'h10C && model.commit_refused_seen());

      result = model.write_ctrl(32'h1, 4'b1110, good, err_addr);
      check($sformatf("ctrl: ARM without byte 0 ignored (got %s)", result.name()),
            result == CTRL_NONE && model.arm_state() == ARM_DISARMED);

      result = model.write_ctrl(32'h1, 4'b0001, good, err_addr);
      check($sformatf("ctrl: ARM accepted (got %s)", result.name()),
            result == CTRL_COMMIT && model.arm_state() == ARM_ARMED);
      check($sformatf("ctrl: ERROR_ADDR kept (got 0x%0h)", model.last_error_addr()),
            model.last_error_addr() == 'h10C && model.commit_refused_seen());

      result = model.write_ctrl(32'h2, 4'b0010, good, err_addr);
      check($sformatf("ctrl: DISARM without byte 0 ignored (got %s)", result.name()),
            result == CTRL_NONE && model.arm_state() == ARM_ARMED);

      model.clear_errors(2'b01);
      result = model.write_ctrl(32'h3, 4'b0001, bad, err_addr);
      check($sformatf("ctrl: ARM with DISARM disarms (got %s)", result.name()),
            result == CTRL_DISARM && model.arm_state() == ARM_DISARMED);
      check("ctrl: ARM with DISARM checks nothing", !model.commit_refused_seen());

      bad.delete();
      bad[RegCounterLimit+'h10] = 0;
      bad[RegBranch+'h14] = branch(BR_COND, 0, ACT_ADVANCE, 1) | (3 << 16);
      result = model.write_ctrl(32'h1, 4'b1111, bad, err_addr);
      check($sformatf("ctrl: second refusal at 0x614 (got 0x%0h)", model.last_error_addr()),
            result == CTRL_REFUSED && model.last_error_addr() == 'h614 && err_addr == 'h614);
    endtask

    // CAN FRAMES
    // T = 16, SP = 12, SJW 2. A dominant bit at 32 starts the decisions, and
    // the frame's start of frame comes at 256, after more than 9.5 T of
    // recessive line. Bus bit k of the frame is decided at 268 + 16 k.
    localparam int unsigned CanStart = 256;

    bit can_bus[$];  // bus bits from the start of frame
    int unsigned can_index[$];  // bus index of each destuffed bit up to the last CRC bit

    function automatic void push_value(ref bit bits[$], input bit [31:0] value,
                                       input int unsigned count);
      for (int i = int'(count) - 1; i >= 0; i--) bits.push_back(value[i]);
    endfunction

    // remainder of M(x) x^15 divided by x^15 + x^14 + x^10 + x^8 + x^7 + x^4 + x^3 + 1
    function automatic bit [14:0] crc_by_division(bit bits[$]);
      bit work[$];
      bit [15:0] divisor = 16'hC599;
      bit [14:0] remainder;
      work = bits;
      repeat (15) work.push_back(0);
      for (int i = 0; i < bits.size(); i++) begin
        if (work[i]) for (int j = 0; j < 16; j++) work[i+j] ^= divisor[15-j];
      end
      for (int j = 0; j < 15; j++) remainder[14-j] = work[bits.size()+j];
      return remainder;
    endfunction

    // Returns the CRC that the frame carries, which is the true one XOR crc_flip.
    function automatic bit [14:0] can_frame(bit extended, bit [28:0] id, bit [3:0] dlc,
                                            bit [7:0] data[], bit [14:0] crc_flip);
      bit bits[$];
      bit [14:0] crc;
      int unsigned run;
      bit last;

      bits.push_back(0);
      if (extended) begin
        push_value(bits, id[28:18], 11);
        push_value(bits, 2'b11, 2);
        push_value(bits, id[17:0], 18);
        push_value(bits, 3'b000, 3);
      end else begin
        push_value(bits, id[10:0], 11);
        push_value(bits, 3'b000, 3);
      end
      push_value(bits, dlc, 4);
      foreach (data[i]) push_value(bits, data[i], 8);
      crc = crc_by_division(bits) ^ crc_flip;
      push_value(bits, crc, 15);

      // stuffing after five equal bus bits
      can_bus.delete();
      can_index.delete();
      run = 0;
      foreach (bits[i]) begin
        if (run == 5) begin
          can_bus.push_back(!last);
          last = !last;
          run  = 1;
        end
        can_index.push_back(can_bus.size());
        can_bus.push_back(bits[i]);
        if (i != 0 && bits[i] == last) run++;
        else run = 1;
        last = bits[i];
      end
      if (run == 5) can_bus.push_back(!last);

      // CRC delimiter, ACK, ACK delimiter, EOF and intermission
      push_value(can_bus, 0, 0);
      can_bus.push_back(1);
      can_bus.push_back(0);
      repeat (11) can_bus.push_back(1);
      return crc;
    endfunction

    function automatic longint can_decision(int unsigned bus_bit);
      return CanStart + 12 + 16 * bus_bit;
    endfunction

    function automatic longint can_field_bit(int unsigned destuffed);
      return can_decision(can_index[destuffed]);
    endfunction

    function automatic void can_setup();
      regs.delete();
      regs[RegSlotProto]  = PROTO_CAN;
      regs[RegSlotLines]  = 0;
      regs[RegSlotPeriod] = 16;
      regs[RegSlotSample] = 12;
      regs[RegSlotSjw]    = 2;
    endfunction

    function automatic void can_wave();
      clear_wave('1);
      set_level(0, 32, 16, 0);
      foreach (can_bus[k]) set_level(0, CanStart + 16 * k, 16, can_bus[k]);
    endfunction

    // The CRC by division must give the values worked out for these frames.
    task automatic can_known_crc();
      bit [7:0] two[] = '{'h11, 'h22};
      bit [7:0] one[] = '{'hA5};
      bit [7:0] stuffed[] = '{'h5A};
      bit [14:0] crc;
      crc = can_frame(0, 'h123, 2, two, 0);
      check($sformatf("can crc 0x123: 0x4b7 (got 0x%0h)", crc), crc == 'h4B7);
      crc = can_frame(1, 'h1ABC_DE12, 1, one, 0);
      check($sformatf("can crc 0x1abcde12: 0x6694 (got 0x%0h)", crc), crc == 'h6694);
      crc = can_frame(0, 'h0E0, 1, stuffed, 0);
      check($sformatf("can crc 0x0e0: 0x479a (got 0x%0h)", crc), crc == 'h479A);
    endtask

    // Standard frame 0x123, DLC 2, 0x11 0x22. Destuffed bits: SOF 0, identifier
    // 1 to 11, RTR 12, IDE 13, r0 14, DLC 15 to 18, data 19 to 34, CRC 35 to 49.
    // The identifier comparator (standard format) is decided at bit 11 and
    // reports at the IDE lane. An extended-format comparator with a mask of 0
    // yields nothing on this frame.
    task automatic can_standard();
      string name = "can standard";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] data[] = '{'h11, 'h22};
      longint ack_bit;
      void'(can_frame(0, 'h123, 2, data, 0));
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA] = 'h123;
      regs[RegCmpB] = 'h7FF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0) | (32'd1 << 24);
      regs[RegCmpB+'h10] = 0;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);

      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, can_field_bit(13), 0, 0, CAN_ID, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 10 entries (got %0d)", name, entries.size()), entries.size() == 10);
      check_entry(name, entries, 0, CAN_SOF, 0, 0, can_field_bit(0), can_field_bit(0));
      check_entry(name, entries, 1, CAN_ID, 0, 'h123, can_field_bit(1), can_field_bit(11));
      check_entry(name, entries, 2, CAN_IDE, 0, 0, can_field_bit(13), can_field_bit(13));
      check_entry(name, entries, 3, CAN_RTR, 0, 0, can_field_bit(14), can_field_bit(14));
      check_entry(name, entries, 4, CAN_DLC, 0, 2, can_field_bit(15), can_field_bit(18));
      check_entry(name, entries, 5, CAN_DATA, 0, 'h11, can_field_bit(19), can_field_bit(26));
      check_entry(name, entries, 6, CAN_DATA, 1, 'h22, can_field_bit(27), can_field_bit(34));
      check_entry(name, entries, 7, CAN_CRC, 0, 'h4B7, can_field_bit(35), can_field_bit(49));
      ack_bit = can_index[49] + 2;
      check_entry(name, entries, 8, CAN_ACK, 0, 0, can_decision(ack_bit), can_decision(ack_bit));
      check_entry(name, entries, 9, CAN_EOF, 0, 'h7F, can_decision(ack_bit + 2),
                  can_decision(ack_bit + 8));
    endtask

    // Extended frame 0x1ABCDE12, DLC 1, 0xA5. Destuffed bits: SOF 0, base
    // identifier 1 to 11, SRR 12, IDE 13, extension 14 to 31, RTR 32, r1 33,
    // r0 34, DLC 35 to 38, data 39 to 46, CRC 47 to 61. The extended comparator
    // decides at bit 31, and the standard one on the same base bits yields
    // nothing.
    task automatic can_extended();
      string name = "can extended";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] data[] = '{'hA5};
      void'(can_frame(1, 'h1ABC_DE12, 1, data, 0));
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0) | (32'd1 << 24);
      regs[RegCmpA] = 'h1ABC_DE12;
      regs[RegCmpB] = 'h1FFF_FFFF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA+'h10] = 'h1ABC_DE12 >> 18;
      regs[RegCmpB+'h10] = 'h7FF;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);

      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, can_field_bit(31), 0, 0, CAN_ID, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 10 entries (got %0d)", name, entries.size()), entries.size() == 10);
      check_entry(name, entries, 1, CAN_IDE, 0, 1, can_field_bit(13), can_field_bit(13));
      check_entry(name, entries, 2, CAN_ID, 0, 'h1ABC_DE12, can_field_bit(1), can_field_bit(31));
      check_entry(name, entries, 3, CAN_RTR, 0, 0, can_field_bit(32), can_field_bit(32));
      check_entry(name, entries, 4, CAN_SRR, 0, 1, can_field_bit(33), can_field_bit(33));
      check_entry(name, entries, 5, CAN_DLC, 0, 1, can_field_bit(35), can_field_bit(38));
      check_entry(name, entries, 6, CAN_DATA, 0, 'hA5, can_field_bit(39), can_field_bit(46));
      check_entry(name, entries, 7, CAN_CRC, 0, 'h6694, can_field_bit(47), can_field_bit(61));
    endtask

    // Identifier 0x0E0 ends in five dominant bits, so a stuff bit follows the
    // last identifier bit and RTR moves to bus bit 13. The comparator reports
    // at the IDE lane on bus bit 14, and no lane sits on the stuff bit.
    task automatic can_stuff_after_id();
      string name = "can stuff after id";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] data[] = '{'h5A};
      void'(can_frame(0, 'h0E0, 1, data, 0));
      check($sformatf("%s: stuff bit at bus bit 12", name),
            can_index[11] == 11 && can_index[12] == 13 && can_bus[12] == 1);
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA] = 'h0E0;
      regs[RegCmpB] = 'h7FF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);

      check_record(name, model, 0, can_decision(14), 0, 0, CAN_ID, 16);
      model.take_field_log(0, entries);
      check_entry(name, entries, 1, CAN_ID, 0, 'h0E0, can_decision(1), can_decision(11));
      check_entry(name, entries, 2, CAN_IDE, 0, 0, can_decision(14), can_decision(14));
      check_entry(name, entries, 3, CAN_RTR, 0, 0, can_decision(15), can_decision(15));
      check_entry(name, entries, 6, CAN_CRC, 0, 'h479A, can_field_bit(27), can_field_bit(41));
    endtask

    // 0x123 with data 0x00 0xFF carries stuff bits in the data. The first one
    // after data bit 0 is sent equal to the five before it, which gives
    // CAN_STUFF_ERR there and an abort. Data byte 0 is never completed.
    task automatic can_stuff_error();
      string name = "can stuff error";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] data[] = '{'h00, 'hFF};
      int unsigned bad = 0;
      void'(can_frame(0, 'h123, 2, data, 0));
      for (int unsigned k = can_index[19]; k < can_index[34]; k++) begin
        if (bad == 0 && !(k inside {can_index})) bad = k;
      end
      can_bus[bad] = !can_bus[bad];
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_STUFF_ERR, 1, 0);
      regs[RegCmpB] = 0;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, CAN_DATA, 0, 0);
      regs[RegCmpA+'h10] = 0;
      regs[RegCmpB+'h10] = 'hFF;
      condition(0, 0, 'b01);
      condition(1, 0, 'b10);
      regs[RegBranch]   = branch(BR_COND, 0, ACT_TRIGGER, 0);
      regs[RegBranch+4] = branch(BR_COND, 1, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);

      check($sformatf("%s: stuff bit inside byte 0 (bus bit %0d)", name, bad),
            bad > can_index[19] && bad < can_index[26]);
      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, can_decision(bad), 0, 0, CAN_STUFF_ERR, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 6 entries (got %0d)", name, entries.size()), entries.size() == 6);
      check_entry(name, entries, 4, CAN_DLC, 0, 2, can_field_bit(15), can_field_bit(18));
      check_entry(name, entries, 5, CAN_STUFF_ERR, 0, 1, can_decision(bad), can_decision(bad));
    endtask

    // A CRC one off in its last bit gives CAN_CRC_ERR on the last CRC lane,
    // and the ACK slot and EOF are not decoded.
    task automatic can_crc_error();
      string name = "can crc error";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] data[] = '{'h11, 'h22};
      void'(can_frame(0, 'h123, 2, data, 1));
      can_setup();
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 9 entries (got %0d)", name, entries.size()), entries.size() == 9);
      check_entry(name, entries, 7, CAN_CRC, 0, 'h4B6, can_field_bit(35), can_field_bit(49));
      check_entry(name, entries, 8, CAN_CRC_ERR, 0, 1, can_field_bit(49), can_field_bit(49));
    endtask

    // The tail of can_bus is CRC delimiter, ACK slot, ACK delimiter, 7 EOF
  // bits and 3 intermission bits.
  function automatic int unsigned can_tail(int unsigned bit_index);
    return can_bus.size() - 13 + bit_index;
  endfunction

  // A dominant CRC delimiter is a form error with an abort, and a recessive
  // ACK slot an ACK error on the ACK lane. Neither frame reaches its EOF.
  task automatic can_form_and_ack(bit form);
    string name = form ? "can form error" : "can ack error";
    lvt_model model = new(large_build);
    lvt_model_field_t entries[$];
    bit [7:0] data[] = '{'h11, 'h22};
    int unsigned bad;
    void'(can_frame(0, 'h123, 2, data, 0));
    bad = can_tail(form ? 0 : 1);
    can_bus[bad] = !can_bus[bad];
    can_setup();
    commit_ok(name, model);
    model.log_fields(1);
    can_wave();
    push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);
    model.take_field_log(0, entries);
    check($sformatf("%s: %0d entries (got %0d)", name, form ? 9 : 10, entries.size()),
          entries.size() == (form ? 9 : 10));
    if (form) begin
      check_entry(name, entries, 8, CAN_FORM_ERR, 0, 1, can_decision(bad), can_decision(bad));
    end else begin
      check_entry(name, entries, 8, CAN_ACK, 0, 1, can_decision(bad), can_decision(bad));
      check_entry(name, entries, 9, CAN_ACK_ERR, 0, 1, can_decision(bad), can_decision(bad));
    end
  endtask

  // Frame 0x123 and then frame 0x456 after its ACK delimiter, EOF and gap
  // intermission bits. H is 152 samples at T = 16. The line is high from the
  // ACK delimiter on, 8 + gap bits, so a start of frame in the third
  // intermission bit (gap 2, 160 samples) counts and one in the second (gap
  // 1, 144 samples) does not. A NACKed frame ends at its ACK slot, which
  // adds the CRC delimiter and the ACK slot to the high run, so gap 0 (10
  // bits) is enough there.
  task automatic can_back_to_back(bit nack_first, int unsigned gap, bit decoded);
    string name = $sformatf("can back to back nack %0d gap %0d", nack_first, gap);
    lvt_model model = new(large_build);
    lvt_model_field_t entries[$];
    bit [7:0] first_data[] = '{'h11, 'h22};
    bit [7:0] second_data[] = '{'h33};
    bit joined[$];
    int unsigned offset;
    void'(can_frame(0, 'h123, 2, first_data, 0));
    if (nack_first) can_bus[can_tail(1)] = 1;
    for (int unsigned k = 0; k < can_tail(10) + gap; k++) joined.push_back(can_bus[k]);
    offset = joined.size();
    void'(can_frame(0, 'h456, 1, second_data, 0));
    foreach (can_bus[k]) joined.push_back(can_bus[k]);
    can_bus = joined;
    can_setup();
    regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
    regs[RegCmpA] = 'h456;
    regs[RegCmpB] = 'h7FF;
    condition(0, 0, 'b1);
    regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
    commit_ok(name, model);
    can_wave();
    push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);
    check($sformatf("%s: %0d records (got %0d)", name, decoded, model.records.size()),
          model.records.size() == decoded);
    if (decoded) check_record(name, model, 0, can_decision(offset + can_index[13]), 0, 0, CAN_ID,
                              16);
  endtask

  // LIN FRAMES
    // T = 16, SP = 8. A break of 14 bits from 100 ends at 324, a one-bit
    // delimiter follows, and byte i starts at 340 + 160 i. Its data bit j is
    // decided at 364 + 160 i + 16 j and its stop bit at 492 + 160 i.
    localparam int unsigned LinByte = 340;

    function automatic longint lin_bit(int unsigned byte_index, int unsigned bit_index);
      return LinByte + 160 * byte_index + 24 + 16 * bit_index;
    endfunction

    function automatic void lin_wave(bit [7:0] bytes[], int unsigned low_stop);
      clear_wave('1);
      set_level(0, 100, 224, 0);
      foreach (bytes[i]) begin
        set_level(0, LinByte + 160 * i, 16, 0);
        for (int j = 0; j < 8; j++) set_level(0, LinByte + 160 * i + 16 + 16 * j, 16, bytes[i][j]);
        if (i == low_stop) set_level(0, LinByte + 160 * i + 144, 16, 0);
      end
    endfunction

    // Identifier 0x10 has P0 1 and P1 0, so the protected identifier is 0x50,
    // with two data bytes. For 0xF0 0x20 the classic sum is 0x110, 0x11 after
    // the carry, checksum 0xEE. The enhanced sum adds 0x50 to give 0x160,
    // 0x61 after the carry, checksum 0x9E.
    task automatic lin_frame(bit enhanced, bit [7:0] checksum, bit [7:0] sync, bit [7:0] pid,
                             int unsigned low_stop, field_id_e error, longint error_sample,
                             int unsigned entry_count);
      string name = $sformatf("lin %s checksum 0x%0h sync 0x%0h pid 0x%0h stop %0d",
                              enhanced ? "enhanced" : "classic", checksum, sync, pid, low_stop);
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] bytes[] = '{sync, pid, 'hF0, 'h20, checksum};
      regs.delete();
      regs[RegSlotProto] = PROTO_LIN;
      regs[RegSlotPeriod] = 16;
      regs[RegSlotSample] = 8;
      regs[RegSlotSjw] = 1;
      regs['h220] = enhanced;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, error, 1, 0);
      regs[RegCmpB] = 0;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      lin_wave(bytes, low_stop);
      push_words(model, 0, 80, 16);

      model.take_field_log(0, entries);
      check($sformatf("%s: %0d entries (got %0d)", name, entry_count, entries.size()),
            entries.size() == entry_count);
      check_entry(name, entries, 0, LIN_BREAK, 0, 1, 324, 324);
      check_entry(name, entries, 1, LIN_SYNC, 0, sync, lin_bit(0, 0), lin_bit(0, 7));
      if (error == FIELD_NONE) begin
        check_entry(name, entries, 2, LIN_PID, 0, pid, lin_bit(1, 0), lin_bit(1, 7));
        check_entry(name, entries, 3, LIN_DATA, 0, 'hF0, lin_bit(2, 0), lin_bit(2, 7));
        check_entry(name, entries, 4, LIN_DATA, 1, 'h20, lin_bit(3, 0), lin_bit(3, 7));
        check_entry(name, entries, 5, LIN_CHECKSUM, 0, checksum, lin_bit(4, 0), lin_bit(4, 7));
        check($sformatf("%s: no record (got %0d)", name, model.records.size()),
              model.records.size() == 0);
      end else begin
        foreach (entries[i]) begin
          if (entries[i].field == error) check_entry(name, entries, i, error, 0, 1, error_sample,
                                                     error_sample);
        end
        check($sformatf("%s: one record (got %0d)", name, model.records.size()),
              model.records.size() == 1);
        check_record(name, model, 0, error_sample, 0, 0, error, 16);
      end
    endtask

    // A low period of exactly 11 T (176 samples) ends in a break, one sample
  // less does not. A low period that began before the commit is not measured.
  task automatic lin_break_length(int unsigned low, bit before_commit, bit expected);
    string name = $sformatf("lin break of %0d samples%s", low,
                            before_commit ? " across the commit" : "");
    lvt_model model = new(large_build);
    lvt_model_field_t entries[$];
    regs.delete();
    regs[RegSlotProto] = PROTO_LIN;
    regs[RegSlotPeriod] = 16;
    regs[RegSlotSample] = 8;
    clear_wave('1);
    set_level(0, 100, low, 0);
    if (before_commit) push_words(model, 0, 7, 16);
    commit_ok(name, model);
    model.log_fields(1);
    push_words(model, before_commit ? 7 : 0, before_commit ? 33 : 40, 16);
    model.take_field_log(0, entries);
    check($sformatf("%s: %0d entries (got %0d)", name, expected, entries.size()),
          entries.size() == expected);
    if (expected) check_entry(name, entries, 0, LIN_BREAK, 0, 1, 100 + low, 100 + low);
  endtask

  // I2C TRANSFERS
    // SCL on channel 0 and SDA on channel 1, both idle high. Both lines rise
    // at sample 0 from the reset level of the filter, in the same sample, so
    // that is a data change and no STOP. A bit takes 40
    // samples from i2c_time: SDA changes at +5, SCL rises at +20 and falls at
    // +40, where the bit is decided. START is SDA falling at i2c_time with SCL
    // high, a repeated START SDA falling at +30, and STOP SDA rising at +30.
    int unsigned i2c_time;

    function automatic void line_from(int unsigned ch, int unsigned first, bit level);
      set_level(ch, first, WaveLength - first, level);
    endfunction

    function automatic void i2c_start(int unsigned at);
      i2c_time = at;
      line_from(1, i2c_time, 0);
      line_from(0, i2c_time + 10, 0);
      i2c_time += 10;
    endfunction

    function automatic void i2c_bit(bit value);
      line_from(1, i2c_time + 5, value);
      line_from(0, i2c_time + 20, 1);
      line_from(0, i2c_time + 40, 0);
      i2c_time += 40;
    endfunction

    function automatic void i2c_byte(bit [7:0] value, bit ack);
      for (int j = 7; j >= 0; j--) i2c_bit(value[j]);
      i2c_bit(ack);
    endfunction

    function automatic void i2c_restart();
      line_from(1, i2c_time + 5, 1);
      line_from(0, i2c_time + 20, 1);
      line_from(1, i2c_time + 30, 0);
      line_from(0, i2c_time + 40, 0);
      i2c_time += 40;
    endfunction

    function automatic void i2c_stop();
      line_from(1, i2c_time + 5, 0);
      line_from(0, i2c_time + 20, 1);
      line_from(1, i2c_time + 30, 1);
      i2c_time += 60;
    endfunction

    function automatic void i2c_setup();
      regs.delete();
      regs[RegSlotProto] = PROTO_I2C;
      regs[RegSlotLines] = 1 << 8;
    endfunction

    // S 0xA0 (0x50 write) ACK 0x3C ACK P from 100. Bits are decided at
    // 150 + 40 k, the STOP is at 860. The 7-bit comparator with a mask of 0
    // reports at the fifth address bit (310), the 10-bit one yields nothing,
    // and the data comparator fires once, so the STOP adds no data bit.
    task automatic i2c_seven_bit();
      string name = "i2c 7-bit write";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, I2C_ADDR, 1, 0);
      regs[RegCmpB] = 0;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, I2C_ADDR, 1, 0) | (32'd1 << 24);
      regs[RegCmpB+'h10] = 0;
      regs[RegCmpCtrl+'h20] = cmp_ctrl(CMP_IN_RANGE, I2C_DATA, 1, 0);
      regs[RegCmpA+'h20] = 0;
      regs[RegCmpB+'h20] = 'hFF;
      regs[RegCondCtrl] = 32'h11;
      regs[RegCondSlots] = 32'h7;
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_byte('hA0, 0);
      i2c_byte('h3C, 0);
      i2c_stop();
      push_words(model, 0, 60, 16);

      check($sformatf("%s: two records (got %0d)", name, model.records.size()),
            model.records.size() == 2);
      check_record(name, model, 0, 310, 0, 0, I2C_ADDR, 16);
      check_record(name, model, 1, 510, 0, 0, I2C_DATA, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 7 entries (got %0d)", name, entries.size()), entries.size() == 7);
      check_entry(name, entries, 0, I2C_START, 0, 1, 100, 100);
      check_entry(name, entries, 1, I2C_ADDR, 0, 'h50, 150, 390);
      check_entry(name, entries, 2, I2C_RW, 0, 0, 430, 430);
      check_entry(name, entries, 3, I2C_ACK, 0, 0, 470, 470);
      check_entry(name, entries, 4, I2C_DATA, 0, 'h3C, 510, 790);
      check_entry(name, entries, 5, I2C_ACK, 1, 0, 830, 830);
      check_entry(name, entries, 6, I2C_STOP, 0, 1, 860, 860);
    endtask

    // 10-bit address 0x2A5: S 0xF4 ACK 0xA5 ACK, then a repeated START, 0xF5
    // (read) ACK, 0x77 NACK, P. Bits from 150 + 40 k, the repeated START at
    // 860, then bits from 910 + 40 k, STOP at 1620. The 10-bit comparator
    // reports at A0 (790), the 7-bit one never. After the repeated START the
    // address has only A9 and A8 (0x200), and the data byte counts from 0.
    task automatic i2c_ten_bit();
      string name = "i2c 10-bit";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, I2C_ADDR, 1, 0) | (32'd1 << 24);
      regs[RegCmpA] = 'h2A5;
      regs[RegCmpB] = 'h3FF;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, I2C_ADDR, 1, 0);
      regs[RegCmpB+'h10] = 0;
      regs[RegCondCtrl] = 32'h11;
      regs[RegCondSlots] = 32'h3;
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_byte('hF4, 0);
      i2c_byte('hA5, 0);
      i2c_restart();
      i2c_byte('hF5, 0);
      i2c_byte('h77, 1);
      i2c_stop();
      push_words(model, 0, 110, 16);

      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, 790, 0, 0, I2C_ADDR, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 12 entries (got %0d)", name, entries.size()), entries.size() == 12);
      check_entry(name, entries, 1, I2C_RW, 0, 0, 430, 430);
      check_entry(name, entries, 3, I2C_ADDR, 0, 'h2A5, 150, 790);
      check_entry(name, entries, 5, I2C_RESTART, 0, 1, 860, 860);
      check_entry(name, entries, 6, I2C_ADDR, 0, 'h200, 910, 1150);
      check_entry(name, entries, 7, I2C_RW, 0, 1, 1190, 1190);
      check_entry(name, entries, 8, I2C_ACK, 0, 0, 1230, 1230);
      check_entry(name, entries, 9, I2C_DATA, 0, 'h77, 1270, 1550);
      check_entry(name, entries, 10, I2C_ACK, 1, 1, 1590, 1590);
      check_entry(name, entries, 11, I2C_STOP, 0, 1, 1620, 1620);
    endtask

    // S, three bits of 0x50, a repeated START at 260, then 0xA0 ACK P with bits
    // from 310 + 40 k. The range 0x40..0x5F is settled by the second address
    // bit, but a 7-bit comparator waits for the fifth. The cut address yields
    // nothing, and the full one reports at 470.
    task automatic i2c_restart_in_address();
      string name = "i2c restart in address";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_IN_RANGE, I2C_ADDR, 1, 0);
      regs[RegCmpA] = 'h40;
      regs[RegCmpB] = 'h5F;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_bit(1);
      i2c_bit(0);
      i2c_bit(1);
      i2c_restart();
      i2c_byte('hA0, 0);
      i2c_stop();
      push_words(model, 0, 50, 16);

      check($sformatf("%s: one record (got %0d)", name, model.records.size()),
            model.records.size() == 1);
      check_record(name, model, 0, 470, 0, 0, I2C_ADDR, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 6 entries (got %0d)", name, entries.size()), entries.size() == 6);
      check_entry(name, entries, 1, I2C_RESTART, 0, 1, 260, 260);
      check_entry(name, entries, 2, I2C_ADDR, 0, 'h50, 310, 550);
    endtask

    // SCL falls at 150 and again at 154, under the floor of 6. The second
    // bit is dropped with BITRATE_ERR, which closes the transfer, so the
    // rest of the address byte is ignored until the next START at 600.
    task automatic i2c_bit_rate();
      string name = "i2c bit-rate error";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_bit(1);
      line_from(0, 152, 1);
      line_from(0, 154, 0);
      i2c_time = 154;
      for (int j = 0; j < 6; j++) i2c_bit(0);
      i2c_stop();
      i2c_start(600);
      i2c_byte('hA0, 0);
      i2c_stop();
      push_words(model, 0, 70, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 8 entries (got %0d)", name, entries.size()), entries.size() == 8);
      check_entry(name, entries, 1, BITRATE_ERR, 0, 1, 154, 154);
      check_entry(name, entries, 2, I2C_STOP, 0, 1, 424, 424);
      check_entry(name, entries, 3, I2C_START, 0, 1, 600, 600);
      check_entry(name, entries, 4, I2C_ADDR, 0, 'h50, 650, 890);
    endtask

    // CAN AFTER A RESTART
    // The commit comes after pre_words idle words, so bit 0 starts at
    // 16 pre_words and decisions fall at 16 pre_words + 12 + 16 k. The start
    // edge at 256 needs H = 152 high samples from the restart word on, which
    // 6 lead words leave (160) and 7 do not (144).
    task automatic can_first_frame(int unsigned pre_words, bit decoded);
      string name = $sformatf("can first frame after %0d idle words", pre_words);
      lvt_model model = new(large_build);
      bit [7:0] data[] = '{'h11, 'h22};
      void'(can_frame(0, 'h123, 2, data, 0));
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA] = 'h123;
      regs[RegCmpB] = 'h7FF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      clear_wave('1);
      foreach (can_bus[k]) set_level(0, CanStart + 16 * k, 16, can_bus[k]);
      push_words(model, 0, pre_words, 16);
      commit_ok(name, model);
      push_words(model, pre_words, (CanStart + 16 * can_bus.size()) / 16 + 2 - pre_words, 16);
      check($sformatf("%s: %0d records (got %0d)", name, decoded, model.records.size()),
            model.records.size() == decoded);
      if (decoded) check_record(name, model, 0, can_field_bit(13), 0, 0, CAN_ID, 16);
    endtask

    function automatic void collect_decisions(lvt_model model, int unsigned first,
                                              int unsigned count,
                                              ref lvt_model_decision_t all[$]);
      for (int unsigned w = first; w < first + count; w++) begin
        push_words(model, w, 1, 16);
        foreach (model.slots[0].decisions[i]) all.push_back(model.slots[0].decisions[i]);
      end
    endfunction

    // Restart at sample 0 into a high line, SP = 6.0 and SJW 2. H is
    // ceil(9.5 T): 152 at T = 16 and 79 at T = 8.25. A falling edge after
    // H - 1 high samples only resyncs, clamped to 2 samples, and the same
    // edge after H high samples is a hard sync, decided 6 samples later with
    // the frame-start flag. No recessive decision carries the flag.
    task automatic can_restart_sync(longint period_fixed, longint edge_sample);
      string name = $sformatf("can sync at %0d, period %0d/256", edge_sample, period_fixed);
      lvt_model model = new(large_build);
      lvt_model_decision_t all[$];
      longint threshold = (period_fixed * 19 + 511) / 512;
      longint nominal;
      longint expected;
      bit hard = edge_sample >= threshold;
      int unsigned index;
      regs.delete();
      regs[RegSlotProto] = PROTO_CAN;
      regs[RegSlotLines] = 0;
      regs[RegSlotPeriod] = period_fixed >> 8;
      regs[RegSlotFrac] = period_fixed & 'hFF;
      regs[RegSlotSample] = 6;
      regs[RegSlotSjw] = 2;
      commit_ok(name, model);
      clear_wave('1);
      set_level(0, edge_sample, 16, 0);
      collect_decisions(model, 0, 20, all);

      // bit k starts at k T until the edge
      index = 0;
      while ((index * period_fixed + 6 * 256) / 256 < edge_sample) index++;
      nominal = index * period_fixed;
      if (hard) expected = edge_sample + 6;
      else if ((edge_sample << 8) - nominal > 2 * 256) expected = (nominal + 8 * 256) >> 8;
      else if (nominal - (edge_sample << 8) > 2 * 256) expected = (nominal + 4 * 256) >> 8;
      else expected = edge_sample + 6;
      for (int unsigned i = 0; i < index; i++) begin
        check($sformatf("%s: decision %0d recessive, no flag", name, i),
              all[i].value && !all[i].sof);
      end
      check($sformatf("%s: dominant decision at %0d (got %0d)", name, expected, all[index].sample),
            all[index].sample == expected && !all[index].value);
      check($sformatf("%s: frame-start flag %0d", name, hard), all[index].sof == hard);
    endtask

    // A stuff error on a recessive bit (0x3E0 sends five recessive identifier
    // bits, and the stuff bit at bus bit 7 is sent recessive too). The line
    // is high from bus bit 2, so the start of frame of 0x456 follows 6 + gap
    // high bits and needs gap 4 for H = 152 samples.
    task automatic can_count_after_error(int unsigned gap, bit decoded);
      string name = $sformatf("can count after a stuff error, gap %0d", gap);
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] none[];
      bit [7:0] data[] = '{'h33};
      bit joined[$];
      int unsigned offset;
      void'(can_frame(0, 'h3E0, 0, none, 0));
      check($sformatf("%s: stuff bit at bus bit 7", name),
            can_index[6] == 6 && can_index[7] == 8 && can_bus[7] == 0);
      for (int unsigned k = 0; k < 7; k++) joined.push_back(can_bus[k]);
      repeat (gap + 1) joined.push_back(1);
      offset = joined.size();
      void'(can_frame(0, 'h456, 1, data, 0));
      foreach (can_bus[k]) joined.push_back(can_bus[k]);
      can_bus = joined;
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA] = 'h456;
      regs[RegCmpB] = 'h7FF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);
      model.take_field_log(0, entries);
      check_entry(name, entries, 1, CAN_STUFF_ERR, 0, 1, can_decision(7), can_decision(7));
      check($sformatf("%s: %0d records (got %0d)", name, decoded, model.records.size()),
            model.records.size() == decoded);
      if (decoded) check_record(name, model, 0, can_decision(offset + can_index[13]), 0, 0, CAN_ID,
                                16);
    endtask

    // Frame 0x123 with a dominant seventh EOF bit (an overload, value 0x7E)
    // ends cleanly, and the start of frame of 0x456 needs 10 recessive bits
    // after it (H = 152 samples), 9 being too few.
    task automatic can_dominant_last_eof(int unsigned gap, bit decoded);
      string name = $sformatf("can dominant seventh eof, gap %0d", gap);
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      bit [7:0] first_data[] = '{'h11, 'h22};
      bit [7:0] second_data[] = '{'h33};
      bit joined[$];
      int unsigned offset;
      longint last_eof;
      void'(can_frame(0, 'h123, 2, first_data, 0));
      for (int unsigned k = 0; k < can_tail(9); k++) joined.push_back(can_bus[k]);
      joined.push_back(0);
      last_eof = can_decision(can_tail(9));
      repeat (gap) joined.push_back(1);
      offset = joined.size();
      void'(can_frame(0, 'h456, 1, second_data, 0));
      foreach (can_bus[k]) joined.push_back(can_bus[k]);
      can_bus = joined;
      can_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, CAN_ID, 1, 0);
      regs[RegCmpA] = 'h456;
      regs[RegCmpB] = 'h7FF;
      condition(0, 0, 'b1);
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      model.log_fields(1);
      can_wave();
      push_words(model, 0, (CanStart + 16 * can_bus.size()) / 16 + 2, 16);
      model.take_field_log(0, entries);
      check_entry(name, entries, 9, CAN_EOF, 0, 'h7E, last_eof - 16 * 6, last_eof);
      check($sformatf("%s: %0d records (got %0d)", name, decoded, model.records.size()),
            model.records.size() == decoded);
      if (decoded) check_record(name, model, 0, can_decision(offset + can_index[13]), 0, 0, CAN_ID,
                                16);
    endtask

    // I2C CONDITIONS AND MARKERS
    // Address 0xA0 from a START at 100. Bit 1 drops SDA and bit 2 raises it in
    // the sample where SCL rises (170 and 210), which is data and no START or
    // STOP, so the address is 0x50 as usual. In the second transfer (START at
    // 600) SDA falls at 631, one sample after SCL rises, which is a repeated
    // START. Its captured bit is dropped, so the SCL fall at 650 gives
    // nothing, and 0xA0 follows with bits at 690 + 40 k and a STOP at 1040.
    task automatic i2c_same_sample();
      string name = "i2c sda edge with scl edge";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_bit(1);
      line_from(0, i2c_time + 20, 1);
      line_from(1, i2c_time + 20, 0);
      line_from(0, i2c_time + 40, 0);
      i2c_time += 40;
      line_from(0, i2c_time + 20, 1);
      line_from(1, i2c_time + 20, 1);
      line_from(0, i2c_time + 40, 0);
      i2c_time += 40;
      for (int j = 0; j < 5; j++) i2c_bit(0);
      i2c_bit(0);
      i2c_stop();
      i2c_start(600);
      line_from(1, i2c_time + 5, 1);
      line_from(0, i2c_time + 20, 1);
      line_from(1, i2c_time + 21, 0);
      line_from(0, i2c_time + 40, 0);
      i2c_time += 40;
      i2c_byte('hA0, 0);
      i2c_stop();
      push_words(model, 0, 70, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 11 entries (got %0d)", name, entries.size()), entries.size() == 11);
      check_entry(name, entries, 0, I2C_START, 0, 1, 100, 100);
      check_entry(name, entries, 1, I2C_ADDR, 0, 'h50, 150, 390);
      check_entry(name, entries, 2, I2C_RW, 0, 0, 430, 430);
      check_entry(name, entries, 3, I2C_ACK, 0, 0, 470, 470);
      check_entry(name, entries, 4, I2C_STOP, 0, 1, 500, 500);
      check_entry(name, entries, 5, I2C_START, 0, 1, 600, 600);
      check_entry(name, entries, 6, I2C_RESTART, 0, 1, 631, 631);
      check_entry(name, entries, 7, I2C_ADDR, 0, 'h50, 690, 930);
      check_entry(name, entries, 10, I2C_STOP, 0, 1, 1040, 1040);
    endtask

    // After the restart the bus is mid-transfer. SCL falls at 20 (a captured
    // bit), SCL pulses again under the floor (a bit-rate error at 24), and a
    // STOP at 50 follows. All of them come before any START and are ignored,
    // and the START at 100 is I2C_START.
    task automatic i2c_before_start();
      string name = "i2c markers before the first start";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      line_from(0, 20, 0);
      line_from(0, 22, 1);
      line_from(0, 24, 0);
      line_from(1, 30, 0);
      line_from(0, 40, 1);
      line_from(1, 50, 1);
      i2c_start(100);
      i2c_byte('hA0, 0);
      i2c_stop();
      push_words(model, 0, 40, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 5 entries (got %0d)", name, entries.size()), entries.size() == 5);
      check_entry(name, entries, 0, I2C_START, 0, 1, 100, 100);
      check_entry(name, entries, 1, I2C_ADDR, 0, 'h50, 150, 390);
      check_entry(name, entries, 4, I2C_STOP, 0, 1, 500, 500);
    endtask

    // Condition: ACK 0 received (comparator 0, a level) AND I2C_STOP (comparator
    // 1). The STOP fires it unless it aborts, because an abort clears the ACK
    // level first. Transfers from 100, each ending in a STOP:
    // - 0: 7-bit 0x50 write, ACK, STOP at 500. No abort.
    // - 1: 10-bit write prefix 0xF4, ACK, STOP at 500. The address has not
    //   reached A0, so the STOP aborts.
    // - 2: 10-bit read prefix 0xF5, ACK, STOP at 500. The read bit of 1 ends
    //   the address. No abort.
    // - 3: 0xA0, ACK, three data bits, STOP at 620. The data byte aborts.
    task automatic i2c_stop_abort(int unsigned shape, bit fires);
      string name = $sformatf("i2c stop abort, transfer %0d", shape);
      lvt_model model = new(large_build);
      bit [7:0] first_byte[4] = '{'hA0, 'hF4, 'hF5, 'hA0};
      longint stop_sample;
      i2c_setup();
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, I2C_ACK, 0, 0);
      regs[RegCmpB] = 1;
      regs[RegCmpCtrl+'h10] = cmp_ctrl(CMP_MASK_EQ, I2C_STOP, 1, 0);
      regs[RegCmpB+'h10] = 0;
      regs[RegCondCtrl] = 32'h11;
      regs[RegCondSlots] = 32'h13;
      regs[RegBranch] = branch(BR_COND, 0, ACT_TRIGGER, 0);
      commit_ok(name, model);
      clear_wave('1);
      i2c_start(100);
      i2c_byte(first_byte[shape], 0);
      if (shape == 3) begin
        i2c_bit(1);
        i2c_bit(0);
        i2c_bit(1);
      end
      stop_sample = i2c_time + 30;
      i2c_stop();
      push_words(model, 0, 50, 16);
      check($sformatf("%s: %0d records (got %0d)", name, fires, model.records.size()),
            model.records.size() == fires);
      if (fires) check_record(name, model, 0, stop_sample, 0, 0, I2C_STOP, 16);
    endtask

    // START at 100, a bit at 150, then SCL rises at 152 and falls at 154,
    // under the floor, which gives BITRATE_ERR and closes the transfer. The
    // START at 184 that follows without a STOP is therefore I2C_START, and
    // 0xA0 is decoded from 234.
    task automatic i2c_start_after_rate_error();
      string name = "i2c start after a bit-rate error";
      lvt_model model = new(large_build);
      lvt_model_field_t entries[$];
      i2c_setup();
      commit_ok(name, model);
      model.log_fields(1);
      clear_wave('1);
      i2c_start(100);
      i2c_bit(1);
      line_from(0, 152, 1);
      line_from(0, 154, 0);
      i2c_time = 154;
      i2c_restart();
      i2c_byte('hA0, 0);
      i2c_stop();
      push_words(model, 0, 45, 16);
      model.take_field_log(0, entries);
      check($sformatf("%s: 7 entries (got %0d)", name, entries.size()), entries.size() == 7);
      check_entry(name, entries, 0, I2C_START, 0, 1, 100, 100);
      check_entry(name, entries, 1, BITRATE_ERR, 0, 1, 154, 154);
      check_entry(name, entries, 2, I2C_START, 0, 1, 184, 184);
      check_entry(name, entries, 3, I2C_ADDR, 0, 'h50, 234, 474);
      check_entry(name, entries, 6, I2C_STOP, 0, 1, 584, 584);
    endtask

    // SLOT RUN BITS
    // Slot 0 UART with a comparator in condition 0, slot 1 SPI named in the
    // slot mask of condition 0 but with no comparator of its own, so only
    // slot 0 is active. The commit lands after word 2 is pushed, so word 2 is
    // of the old epoch, word 3 is the RESYNC word and word 4 the first in RUN.
    // A refused commit changes nothing. A second commit with the same set
    // restarts slot 0 (RESYNC at word 8), and a third one that moves the
    // comparator to slot 1 runs slot 1 alone from word 12. Two more commits
    // make word 16 a RESYNC word and word 17, the next one, a word of the
    // old epoch, which finds slot 1 in RUN.
    task automatic slot_run_bits();
      string name = "slot run bits";
      lvt_model model = new(large_build);
      bit [11:0] err_addr;
      bit [3:0] seen[int unsigned];
      bit [3:0] expected[int unsigned];
      uart_setup();
      regs[RegSlotProto+'h40] = PROTO_SPI;
      regs[RegCmpCtrl] = cmp_ctrl(CMP_MASK_EQ, UART_DATA, 1, 0);
      regs[RegCondCtrl] = 32'h31;
      regs[RegCondSlots] = 32'h1;
      clear_wave('1);
      push_words(model, 0, 3, 16);
      check($sformatf("%s: idle after reset", name), model.slot_run() == 0);
      commit_ok(name, model);
      for (int unsigned w = 3; w < 20; w++) begin
        if (w == 6) begin
          regs[RegSlotPeriod] = 4;
          check($sformatf("%s: refused commit", name), !model.commit(regs, err_addr));
          regs[RegSlotPeriod] = UartPeriod;
        end
        if (w == 8) commit_ok(name, model);
        if (w == 12) begin
          regs[RegCmpCtrl+'h40] = regs[RegCmpCtrl];
          regs[RegCmpCtrl] = 0;
          regs[RegCondSlots] = 32'h100;
          commit_ok(name, model);
        end
        if (w == 16 || w == 18) commit_ok(name, model);
        push_words(model, w, 1, 16);
        seen[w-1] = model.slot_run();
      end
      expected = '{
          2: 0, 3: 0, 4: 1, 5: 1, 6: 1, 7: 1, 8: 0, 9: 1, 10: 1, 11: 1, 12: 0, 13: 2, 14: 2, 15: 2,
          16: 0, 17: 2, 18: 0
      };
      foreach (expected[w]) begin
        check($sformatf("%s: word %0d run 0x%0h (got 0x%0h)", name, w, expected[w], seen[w]),
              seen[w] == expected[w]);
        check($sformatf("%s: word %0d run 0x%0h by index (got 0x%0h)", name, w, expected[w],
                        model.slot_run_for(w)), model.slot_run_for(w) == expected[w]);
      end
    endtask

    task automatic run();
      uart_equal(large_build, "uart equal large", 292, 0, 0);
      uart_equal(small_build, "uart equal small", 292, 0, 0);
      uart_equal(large_build, "uart edges at position 0", 288, 0, 0);
      uart_equal(large_build, "uart edges at position 15", 303, 0, 0);
      uart_equal(small_build, "uart small edges at position 7", 295, 2, 0);
      uart_equal(large_build, "uart inverted channel 9", 292, 9, 1);
      uart_equal(small_build, "uart small inverted channel 3", 292, 3, 1);
      uart_not_equal();
      spi_equal();
      spi_range();
      two_states();
      time_holdoff(160, 1);
      time_holdoff(161, 0);
      event_holdoff();
      uart_resync(2, 436);
      uart_resync(0, 428);
      uart_clamp();
      uart_floor();
      glitch_filter();
      spi_abort();
      spi_rate_error();
      spi_two_words('h12, 1);
      spi_two_words('h13, 0);
      counter_limit();
      timer_window(0);
      timer_window(1);
      overrun();
      four_steps();
      counter_burst(1, 112, 0, SPI_WORD);
      counter_burst(2, 114, 1, SPI_WORD);
      counter_burst(3, 115, 0, BITRATE_ERR);
      commit_flush();
      disarm_and_single_shot();
      parity_and_break();
      pulse_width(PULSE_LESS, 58);
      pulse_width(PULSE_INSIDE, 120);
      setup_hold();
      refused_commit();
      field_log();
      for (int unsigned gap = 2; gap <= 5; gap++) false_start(gap);
      uart_glitch_start(large_build, 2, 0, '{177, 179, 181}, 184,
                        '{186, 194, 202, 210, 218, 226, 234, 242, 250, 258}, 3);
      uart_glitch_start(small_build, 2, 0, '{177, 179, 181}, 184,
                        '{186, 194, 202, 210, 218, 226, 234, 242, 250, 258}, 3);
      uart_glitch_start(large_build, 2, 0, '{177}, 184,
                        '{186, 194, 202, 210, 218, 226, 234, 242, 250, 258}, 1);
      uart_glitch_start(large_build, 4, 2, '{177}, 179,
                        '{182, 191, 199, 207, 215, 223, 231, 239, 247, 255}, 0);
      uart_glitch_start(small_build, 4, 2, '{177}, 179,
                        '{182, 191, 199, 207, 215, 223, 231, 239, 247, 255}, 0);
      uart_glitch_start(large_build, 4, 2, '{177, 179}, 181,
                        '{182, 191, 201, 209, 217, 225, 233, 241, 249, 257}, 0);
      uart_glitch_start(large_build, 2, 2, '{177, 181}, 183,
                        '{183, 193, 201, 209, 217, 225, 233, 241, 249, 257}, 1);
      uart_glitch_start(small_build, 4, 2, '{177, 179}, 183,
                        '{183, 193, 203, 211, 219, 227, 235, 243, 251, 259}, 1);
      uart_skipped_candidate();
      uart_idle_wait(0, 160, 1);
      uart_idle_wait(0, 159, 0);
      uart_idle_wait(40, 200, 1);
      uart_idle_wait(40, 199, 0);
      uart_idle_false_start();
      status_state(0);
      status_state(1);
      ctrl_write();
      can_known_crc();
      can_standard();
      can_extended();
      can_stuff_after_id();
      can_stuff_error();
      can_crc_error();
      can_form_and_ack(1);
      can_form_and_ack(0);
      can_back_to_back(0, 2, 1);
      can_back_to_back(0, 1, 0);
      can_back_to_back(0, 0, 0);
      can_back_to_back(1, 0, 1);
      lin_frame(0, 'hEE, 'h55, 'h50, 9, FIELD_NONE, 0, 6);
      lin_frame(1, 'h9E, 'h55, 'h50, 9, FIELD_NONE, 0, 6);
      lin_frame(0, 'h9E, 'h55, 'h50, 9, LIN_CHECKSUM_ERR, lin_bit(4, 7), 7);
      lin_frame(1, 'hEE, 'h55, 'h50, 9, LIN_CHECKSUM_ERR, lin_bit(4, 7), 7);
      lin_frame(0, 'hEE, 'h54, 'h50, 9, LIN_SYNC_ERR, lin_bit(0, 7), 3);
      lin_frame(0, 'hEE, 'h55, 'h10, 9, LIN_PARITY_ERR, lin_bit(1, 7), 7);
      lin_frame(0, 'hEE, 'h55, 'h50, 2, LIN_FRAME_ERR, lin_bit(2, 7) + 16, 5);
      lin_break_length(176, 0, 1);
      lin_break_length(175, 0, 0);
      lin_break_length(300, 1, 0);
      i2c_seven_bit();
      i2c_ten_bit();
      i2c_restart_in_address();
      i2c_bit_rate();
      can_first_frame(0, 1);
      can_first_frame(6, 1);
      can_first_frame(7, 0);
      can_restart_sync(16 * 256, 151);
      can_restart_sync(16 * 256, 152);
      can_restart_sync(8 * 256 + 64, 78);
      can_restart_sync(8 * 256 + 64, 79);
      can_count_after_error(3, 0);
      can_count_after_error(4, 1);
      can_dominant_last_eof(10, 1);
      can_dominant_last_eof(9, 0);
      i2c_same_sample();
      i2c_before_start();
      i2c_stop_abort(0, 1);
      i2c_stop_abort(1, 0);
      i2c_stop_abort(2, 1);
      i2c_stop_abort(3, 0);
      i2c_start_after_rate_error();
      slot_run_bits();
      uart_random(300);
      spi_random(300);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "model self-test failed");
      $finish;
    endtask

  endclass

  initial begin
    lvt_model_cases cases = new();
    cases.run();
  end

endmodule
