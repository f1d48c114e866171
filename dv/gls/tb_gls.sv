// Directed netlist test of the small build: UART on slot 0, one mask-equal comparator, trigger in state 0.
`timescale 1ns / 1ps

module tb_gls;

  // BUILD
  localparam int NumChannels = 4;
  localparam int Spc = 8;
  localparam int RecordW = 60;
  localparam int Latency = 11;  // record clock after the clock that accepts the next word

  // UART SETTINGS
  localparam int BitPeriod = 16;
  localparam int SamplePoint = 8;
  localparam int FrameBits = 10;  // start, 8 data, stop
  localparam int FieldUartData = 1;
  localparam logic [7:0] Pattern = 8'h41;

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild0 = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h00C;
  localparam logic [11:0] AddrStatus = 12'h014;
  localparam logic [11:0] AddrError = 12'h018;
  localparam logic [11:0] AddrTrigCount = 12'h028;
  localparam logic [11:0] AddrLastTsLo = 12'h030;
  localparam logic [11:0] AddrLastTsHi = 12'h034;
  localparam logic [11:0] AddrLastInfo = 12'h038;
  localparam logic [11:0] AddrRearmTsLo = 12'h040;
  localparam logic [11:0] AddrRearmTsHi = 12'h044;
  localparam logic [11:0] AddrSlotProto = 12'h200;
  localparam logic [11:0] AddrSlotLines = 12'h204;
  localparam logic [11:0] AddrSlotPeriod = 12'h208;
  localparam logic [11:0] AddrSlotSample = 12'h20C;
  localparam logic [11:0] AddrSlotSjw = 12'h214;
  localparam logic [11:0] AddrSlotUart = 12'h218;
  localparam logic [11:0] AddrCmpCtrl = 12'h400;
  localparam logic [11:0] AddrCmpA = 12'h404;
  localparam logic [11:0] AddrCmpB = 12'h408;
  localparam logic [11:0] AddrCondCtrl = 12'h500;
  localparam logic [11:0] AddrCondSlots = 12'h504;
  localparam logic [11:0] AddrBranch = 12'h600;
  localparam logic [11:0] AddrHoldoffLenLo = 12'h784;
  localparam logic [11:0] AddrUnmapped = 12'hFFC;

  // FRAMES
  // Start samples are placed after each arm, so they are set at run time. Frames 0 to 2
  // follow the first arm and frames 3 to 11 the second.
  localparam int NumFrames = 12;
  localparam int FirstCarried = 3;
  longint frame_start[NumFrames];

  function automatic logic [7:0] frame_data(input int frame);
    case (frame)
      1: return 8'h5A;
      9: return 8'h96;
      default: return 8'h41;
    endcase
  endfunction
  int frames_placed = 0;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [NumChannels*Spc-1:0] sample_i = '0;
  logic sample_valid_i = 1'b0;
  wire sample_ready_o;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  wire [31:0] prdata_o;
  wire pready_o;
  wire pslverr_o;
  wire trigger_o;
  wire [RecordW-1:0] record_o;
  wire irq_o;

  lvt_top_small u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_i      (sample_i),
      .sample_valid_i(sample_valid_i),
      .sample_ready_o(sample_ready_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .trigger_o     (trigger_o),
      .record_o      (record_o),
      .irq_o         (irq_o)
  );

  always #7.8125 clk_i = ~clk_i;

  int errors = 0;
  longint clock = 0;
  bit out_of_reset = 1'b0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR clock %0d: %s", clock, text);
  endtask

  // LINE OF CHANNEL 0
  // UART 8N1, idle high. Bit b of a frame covers samples start + b*T to start + (b+1)*T - 1.
  function automatic logic line_level(input longint sample);
    longint offset;
    int bit_index;
    logic [7:0] data;
    for (int frame = 0; frame < frames_placed; frame++) begin
      offset = sample - frame_start[frame];
      if (offset >= 0 && offset < FrameBits * BitPeriod) begin
        bit_index = int'(offset / BitPeriod);
        if (bit_index == 0) return 1'b0;
        data = frame_data(frame);
        if (bit_index <= 8) return data[bit_index-1];
        return 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // SAMPLE STREAM
  // Every accepted word advances sample time by one word. A bubble is offered every 29th
  // clock, so the timestamps and record clocks also cover words that are not accepted.
  longint accepted = 0;
  localparam int MaxWords = 4096;
  longint accept_clock[MaxWords];

  function automatic logic [NumChannels*Spc-1:0] word_of(input longint word);
    logic [NumChannels*Spc-1:0] value = '0;
    for (int k = 0; k < Spc; k++) value[k] = line_level(word * Spc + k);
    return value;
  endfunction

  always @(posedge clk_i) begin
    clock <= clock + 1;
    if (sample_valid_i === 1'b1 && sample_ready_o === 1'b1) begin
      if (accepted < MaxWords) accept_clock[accepted] = clock + 1;
      accepted = accepted + 1;
    end
  end

  always @(negedge clk_i) begin
    sample_valid_i <= out_of_reset && (clock % 29 != 0);
    sample_i <= word_of(accepted);
  end

  // CONTROL OUTPUTS KNOWN
  always @(posedge clk_i) begin
    if (^{sample_ready_o, pready_o, pslverr_o, trigger_o, irq_o, record_o, prdata_o} === 1'bx)
      fail($sformatf(
           "unknown control output: ready %b pready %b pslverr %b trigger %b irq %b record %h prdata %h",
           sample_ready_o,
           pready_o,
           pslverr_o,
           trigger_o,
           irq_o,
           record_o,
           prdata_o
           ));
  end

  // RECORD MONITOR
  longint seen_clock[$];
  logic [RecordW-1:0] seen_record[$];

  always @(posedge clk_i) begin
    if (trigger_o === 1'b1) begin
      seen_clock.push_back(clock + 1);
      seen_record.push_back(record_o);
    end
  end

  // APB
  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     input logic expect_error, output logic [31:0] read_data);
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = address;
    pwdata_i = data;
    pstrb_i = write ? 4'hF : 4'h0;
    @(negedge clk_i);
    penable_i = 1'b1;
    do @(posedge clk_i); while (pready_o !== 1'b1);
    read_data = prdata_o;
    if (pslverr_o !== expect_error)
      fail($sformatf(
           "%s 0x%03h: pslverr %b, expected %b",
           write ? "write" : "read",
           address,
           pslverr_o,
           expect_error
           ));
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, address, data, 1'b0, unused);
  endtask

  task automatic check_reg(input logic [11:0] address, input logic [31:0] expected,
                           input string name);
    logic [31:0] value;
    apb(1'b0, address, '0, 1'b0, value);
    if (value !== expected)
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  // Arm state and sequencer state only, because the RUN bits follow the pipeline
  task automatic check_reg_masked(input logic [11:0] address, input logic [31:0] expected,
                                  input logic [31:0] mask, input string name);
    logic [31:0] value;
    apb(1'b0, address, '0, 1'b0, value);
    if ((value & mask) !== expected)
      fail($sformatf(
           "%s reads 0x%08h under mask 0x%08h, expected 0x%08h", name, value, mask, expected));
  endtask

  // EXPECTED RECORDS
  // Mask-equal on UART_DATA with mask 0xFF decides at the first differing bit or at the
  // last data bit. Data bit j is decision j + 1, at start + (j + 1)*T + SP, since every
  // edge falls on its nominal bit start and no resync moves the bits.
  function automatic longint deciding_sample(input int frame);
    logic [7:0] data = frame_data(frame);
    for (int j = 0; j < 8; j++)
    if (data[j] != Pattern[j] || j == 7)
      return frame_start[frame] + (j + 1) * BitPeriod + SamplePoint;
    return -1;
  endfunction

  int records = 0;

  task automatic check_records(input int first_frame, input int end_frame);
    longint expected_ts;
    longint word;
    longint due;
    logic [RecordW-1:0] expected;
    logic [RecordW-1:0] seen;
    for (int frame = first_frame; frame < end_frame; frame++) begin
      if (frame_data(frame) != Pattern) continue;
      expected_ts = deciding_sample(frame);
      word = expected_ts / Spc;
      due = accept_clock[word+1] + Latency;
      expected = {48'(expected_ts), 3'd0, 3'd0, 6'(FieldUartData)};
      if (records >= seen_clock.size()) begin
        fail($sformatf("frame %0d: no record, expected ts %0d in clock %0d", frame, expected_ts, due
             ));
      end else begin
        seen = seen_record[records];
        if (seen_clock[records] != due)
          fail($sformatf(
               "frame %0d: record in clock %0d, expected %0d", frame, seen_clock[records], due));
        if (seen !== expected)
          fail($sformatf(
               "frame %0d: record %h (ts %0d), expected %h (ts %0d)",
               frame,
               seen,
               seen[59:12],
               expected,
               expected_ts
               ));
        $display("frame %0d: record ts %0d state %0d source %0d field %0d in clock %0d", frame,
                 seen[59:12], seen[11:9], seen[8:6], seen[5:0], seen_clock[records]);
      end
      records++;
    end
  endtask

  // SEQUENCE
  longint arm_sample;
  longint last_ts;
  longint rearm_ts;

  initial begin
    // Reset from an unknown state
    repeat (4) @(posedge clk_i);
    #1;
    if ({sample_ready_o, pready_o, trigger_o, irq_o} !== 4'b0000)
      fail($sformatf(
           "in reset: sample_ready %b pready %b trigger %b irq %b",
           sample_ready_o,
           pready_o,
           trigger_o,
           irq_o
           ));
    @(negedge clk_i);
    rst_ni = 1'b1;
    out_of_reset = 1'b1;
    while (pready_o !== 1'b1) @(posedge clk_i);

    // Identity and build
    check_reg(AddrId, 32'h4C56_5401, "ID");
    check_reg(AddrBuild0, {8'd4, 8'd2, 8'(Spc), 8'(NumChannels)}, "BUILD0");
    begin
      logic [31:0] unused;
      apb(1'b0, AddrUnmapped, '0, 1'b1, unused);
    end

    // Slot 0: UART on channel 0, 8N1
    write_reg(AddrSlotProto, 32'd1);
    write_reg(AddrSlotLines, 32'h0000_0000);
    write_reg(AddrSlotPeriod, 32'(BitPeriod));
    write_reg(AddrSlotSample, 32'(SamplePoint));
    write_reg(AddrSlotSjw, 32'd1);
    write_reg(AddrSlotUart, 32'h0000_0008);

    // Comparator 0: UART_DATA of any occurrence equal to the pattern
    write_reg(AddrCmpCtrl,
              32'h0001_0001 | (FieldUartData << 8));  // enable, MASK_EQ, any occurrence
    write_reg(AddrCmpA, 32'(Pattern));
    write_reg(AddrCmpB, 32'h0000_00FF);

    // Condition 0 is slot 0 comparator 0, and state 0 triggers on it
    write_reg(AddrCondCtrl, 32'h0000_0011);
    write_reg(AddrCondSlots, 32'h0000_0001);
    write_reg(AddrBranch, 32'h0001_0001);  // enable, condition 0, no window, trigger

    // Arm. The first word accepted after the write is sample 0 of the arming.
    write_reg(AddrCtrl, 32'd1);
    arm_sample = accepted * Spc;
    check_reg(AddrError, 32'd0, "ERROR");
    check_reg_masked(AddrStatus, 32'h0000_0001, 32'h0000_1073, "STATUS after ARM");

    // Frames after the restart idle wait of one frame length
    frame_start[0] = arm_sample + 2 * FrameBits * BitPeriod + 3;
    frame_start[1] = frame_start[0] + FrameBits * BitPeriod + 37;
    frame_start[2] = frame_start[1] + FrameBits * BitPeriod + 21;
    frames_placed  = FirstCarried;
    while (accepted * Spc < frame_start[FirstCarried-1] + (FrameBits + 2) * BitPeriod)
    @(posedge clk_i);
    repeat (2 * Latency) @(posedge clk_i);

    // Records and the trigger history
    check_records(0, FirstCarried);
    last_ts = deciding_sample(2);
    check_reg(AddrTrigCount, 32'd2, "TRIG_COUNT");
    check_reg(AddrLastTsLo, last_ts[31:0], "LAST_TS_LO");
    check_reg(AddrLastTsHi, {16'd0, last_ts[47:32]}, "LAST_TS_HI");
    check_reg(AddrLastInfo, {1'b1, 17'd0, 6'(FieldUartData), 1'b0, 3'd0, 1'b0, 3'd0}, "LAST_INFO");
    check_reg(AddrStatus, 32'h0000_0101, "STATUS after the frames");
    if (irq_o !== 1'b0) fail("irq_o set with every interrupt disabled");

    // CARRIED DECISIONS
    // At 16 samples per bit and sample point 8 every decision of a frame falls one word after
    // its bit start, at the position of the start edge. Start edges at positions 4 to 7 put
    // every decision in the upper half of the word it is carried into.
    write_reg(AddrHoldoffLenLo, 32'(Spc));
    write_reg(AddrCtrl, 32'd1);
    arm_sample = accepted * Spc;
    check_reg(AddrError, 32'd0, "ERROR after the second ARM");
    check_reg_masked(AddrStatus, 32'h0000_0001, 32'h0000_1073, "STATUS after the second ARM");

    // Spaced frames at positions 4, 5, 6 and 7
    frame_start[3] = arm_sample + FrameBits * BitPeriod + 12;
    frame_start[4] = frame_start[3] + FrameBits * BitPeriod + 17;
    frame_start[5] = frame_start[4] + FrameBits * BitPeriod + 25;
    frame_start[6] = frame_start[5] + FrameBits * BitPeriod + 41;

    // Minimum gap at position 6
    frame_start[7] = frame_start[6] + FrameBits * BitPeriod + 23;
    for (int frame = 8; frame < NumFrames; frame++)
    frame_start[frame] = frame_start[frame-1] + FrameBits * BitPeriod;
    frames_placed = NumFrames;
    while (accepted * Spc < frame_start[NumFrames-1] + (FrameBits + 2) * BitPeriod)
    @(posedge clk_i);
    repeat (2 * Latency) @(posedge clk_i);

    // Records, history and re-arm
    check_records(FirstCarried, NumFrames);
    last_ts  = deciding_sample(NumFrames - 1);
    rearm_ts = last_ts + Spc;
    check_reg(AddrTrigCount, 32'(records), "TRIG_COUNT after the carried frames");
    check_reg(AddrLastTsLo, last_ts[31:0], "LAST_TS_LO after the carried frames");
    check_reg(AddrLastTsHi, {16'd0, last_ts[47:32]}, "LAST_TS_HI after the carried frames");
    check_reg(AddrLastInfo, {1'b1, 17'd0, 6'(FieldUartData), 1'b0, 3'd0, 1'b0, 3'd0},
              "LAST_INFO after the carried frames");
    check_reg(AddrRearmTsLo, rearm_ts[31:0], "REARM_TS_LO");
    check_reg(AddrRearmTsHi, {1'b1, 15'd0, rearm_ts[47:32]}, "REARM_TS_HI");
    check_reg(AddrStatus, 32'h0000_0101, "STATUS after the carried frames");
    if (irq_o !== 1'b0) fail("irq_o set with every interrupt disabled");

    // Record count
    if (seen_clock.size() != records)
      fail($sformatf("%0d records, expected %0d", seen_clock.size(), records));

    if (errors == 0) $display("PASS: %0d records checked, %0d clocks", seen_clock.size(), clock);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // Time-out
  initial begin
    #2_000_000;
    $display("FAIL: time-out at clock %0d", clock);
    $finish;
  end

endmodule
