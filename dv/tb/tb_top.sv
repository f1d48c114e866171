`timescale 1ns / 1ps

module tb_top;
  import lvt_pkg::*;
  import lvt_tb_pkg::*;
  import lvt_tests_pkg::*;

`ifdef LVT_BUILD_SMALL
  localparam bit BuildSmall = 1'b1;
  localparam int unsigned NumChannels = 4;
  localparam int unsigned Spc = 8;
`else
  localparam bit BuildSmall = 1'b0;
  localparam int unsigned NumChannels = 16;
  localparam int unsigned Spc = 16;
`endif
  localparam realtime HalfPeriod = 7.8125ns;  // 64 MHz

  logic clk;
  logic [NumChannels-1:0][Spc-1:0] sample;

  lvt_tb_if bus (.clk_i(clk));

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // SAMPLE WORD OF THE BUILD
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int k = 0; k < Spc; k++) begin
        sample[ch][k] = bus.sample[ch][k];
      end
    end
  end

  // DUT
`ifdef LVT_BUILD_SMALL
  lvt_top_small dut (
      .clk_i         (clk),
      .rst_ni        (bus.rst_ni),
      .sample_i      (sample),
      .sample_valid_i(bus.sample_valid),
      .sample_ready_o(bus.sample_ready),
      .psel_i        (bus.psel),
      .penable_i     (bus.penable),
      .pwrite_i      (bus.pwrite),
      .paddr_i       (bus.paddr),
      .pwdata_i      (bus.pwdata),
      .pstrb_i       (bus.pstrb),
      .pprot_i       (bus.pprot),
      .prdata_o      (bus.prdata),
      .pready_o      (bus.pready),
      .pslverr_o     (bus.pslverr),
      .trigger_o     (bus.trigger),
      .record_o      (bus.record),
      .irq_o         (bus.irq)
  );
`else
  lvt_top_large dut (
      .clk_i         (clk),
      .rst_ni        (bus.rst_ni),
      .sample_i      (sample),
      .sample_valid_i(bus.sample_valid),
      .sample_ready_o(bus.sample_ready),
      .psel_i        (bus.psel),
      .penable_i     (bus.penable),
      .pwrite_i      (bus.pwrite),
      .paddr_i       (bus.paddr),
      .pwdata_i      (bus.pwdata),
      .pstrb_i       (bus.pstrb),
      .pprot_i       (bus.pprot),
      .prdata_o      (bus.prdata),
      .pready_o      (bus.pready),
      .pslverr_o     (bus.pslverr),
      .trigger_o     (bus.trigger),
      .record_o      (bus.record),
      .irq_o         (bus.irq)
  );
`endif

  // TEST
  string name;

  initial begin
    int unsigned seed;
    longint unsigned max_clocks;
    lvt_tests tests;

    // Reset falls after time 0 so that the asynchronous reset sees an edge
    bus.rst_ni = 1'b1;
    bus.sample = '0;
    bus.sample_valid = 1'b0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;

    if (!$value$plusargs("TEST=%s", name)) name = "uart_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CLOCKS=%d", max_clocks)) max_clocks = 64'd20_000_000;
    void'($urandom(seed));
    #1 bus.rst_ni = 1'b0;
    $display("test %s, seed %0d, %s build", name, seed, BuildSmall ? "small" : "large");

    tests = new(bus, build_params(BuildSmall), max_clocks, seed);
    tests.run(name);
  end
  // An assertion in the design stops the run before the test reports
  final begin
    if (!test_ended) $display("FAIL %s (stopped before the end of the test)", name);
  end
endmodule
