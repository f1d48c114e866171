interface lvt_tb_if (
    input logic clk_i
);
  import lvt_pkg::*;

  logic rst_ni;

  // SAMPLE PORT (sized for the large build)
  logic [MaxChannels-1:0][MaxSpc-1:0] sample;
  logic sample_valid;
  logic sample_ready;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // TRIGGER
  logic trigger;
  record_t record;
  logic irq;
endinterface
