// TREE session of the large build with the tree and sequencer inputs written per word.
module tb_stream;
  import lvt_pkg::*;

  localparam int unsigned NumChannels = 16;
  localparam int unsigned Spc = 16;
  localparam logic [11:0] BistCtrl = 12'h060;
  localparam logic [11:0] BistCfg = 12'h064;
  localparam logic [11:0] BistStatus = 12'h070;
  localparam logic [11:0] BistSigRec = 12'h090;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic trigger;
  record_t record;
  logic irq;
  logic sample_ready;

  always #5 clk_i = ~clk_i;

  lvt_top #(
      .NUM_CHANNELS(NumChannels),
      .SPC(Spc)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_i('0),
      .sample_valid_i(1'b0),
      .sample_ready_o(sample_ready),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(4'hF),
      .pprot_i(3'b000),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .trigger_o(trigger),
      .record_o(record),
      .irq_o(irq)
  );

  // APB
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] read);
    @(posedge clk_i);
    psel <= 1'b1;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    @(posedge clk_i);
    penable <= 1'b1;
    do @(posedge clk_i); while (!pready);
    read = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // WORDS AT THE TREE
  int fd;
  logic [$bits(dut.u_tree.cmp_cfg_i)-1:0] cmp_last;
  logic [$bits(dut.u_seq.branch_cfg_i)-1:0] branch_last;

  always @(posedge clk_i) begin
    if (rst_ni && dut.u_tree.tag_i.valid) begin
      if (dut.u_tree.cmp_cfg_i != cmp_last || dut.u_seq.branch_cfg_i != branch_last) begin
        $fwrite(fd, "C %h %h %h %h %h %h\n", dut.u_tree.cmp_cfg_i, dut.u_tree.cond_cfg_i,
                dut.u_seq.branch_cfg_i, dut.u_seq.counter_cfg_i, dut.u_seq.timer_cfg_i,
                dut.u_seq.holdoff_cfg_i);
        cmp_last <= dut.u_tree.cmp_cfg_i;
        branch_last <= dut.u_seq.branch_cfg_i;
      end
      $fwrite(fd, "W %h %h %h %h %h\n", dut.u_tree.fe_lane_i, dut.u_tree.fe_marker_i,
              dut.u_tree.qual_valid_i, dut.u_tree.qual_pos_i, dut.u_seq.test_i);
    end
  end

  initial begin
    logic [31:0] read;
    string path;
    if (!$value$plusargs("out=%s", path)) path = "stream_rtl.txt";
    fd = $fopen(path, "w");
    cmp_last = '0;
    branch_last = '0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (4) @(posedge clk_i);

    // Session of the reset length and seed
    apb(1'b1, BistCfg, 32'd1, read);
    apb(1'b1, BistCtrl, 32'd1, read);
    do apb(1'b0, BistStatus, '0, read); while (!read[1]);
    apb(1'b0, BistSigRec, '0, read);
    $fwrite(fd, "S %h\n", read);
    $fclose(fd);
    $display("BIST_SIG_REC %h", read);
    $finish;
  end

endmodule
