// Small build: 4 channels at 8 samples per clock, 2 slots.
module lvt_top_small
  import lvt_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 4,
    localparam int unsigned SPC          = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic    [NUM_CHANNELS-1:0][SPC-1:0] sample_i,
    input  logic                                sample_valid_i,
    output logic                                sample_ready_o,
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic    [            11:0]          paddr_i,
    input  logic    [            31:0]          pwdata_i,
    input  logic    [             3:0]          pstrb_i,
    input  logic    [             2:0]          pprot_i,
    output logic    [            31:0]          prdata_o,
    output logic                                pready_o,
    output logic                                pslverr_o,
    output logic                                trigger_o,
    output record_t                             record_o,
    output logic                                irq_o
);

  lvt_top #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (2),
      .NUM_STATES    (4),
      .NUM_COUNTERS  (2),
      .NUM_TIMERS    (1),
      .NUM_CONDITIONS(4),
      .DECISION_LANES(2)
  ) u_top (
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

endmodule
