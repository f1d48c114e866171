// Glitch filter of one channel with its filtered-word register.
module lvt_glitch #(
    parameter int unsigned SPC = 16
) (
    input  logic                        clk_i,
    // The assertions sample rst_ni in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        load_i,    // held word leaves the filter
    input  logic [             SPC-1:0] word_i,    // held word, bit 0 oldest
    input  logic [             SPC-1:0] next_i,    // next accepted word
    input  logic [lvt_pkg::GlitchW-1:0] length_i,
    output logic [             SPC-1:0] filt_o
);

  `include "lvt_assert.svh"

  localparam int unsigned Span = SPC - 1;  // longest look-ahead

  logic [2*SPC-1:0] raw;
  logic [2*SPC-2:0] same;  // sample equals the one after it
  logic [ Span-1:0] need;  // pairs a run must hold
  logic [  SPC-1:0] good;
  logic [  SPC-1:0] scan_hit;
  logic [  SPC-1:0] filt_d;
  logic [  SPC-1:0] filt_q;

  // RUN CHECK
  assign raw  = {next_i, word_i};
  assign same = ~(raw[2*SPC-2:0] ^ raw[2*SPC-1:1]);

  always_comb begin
    for (int unsigned pair = 0; pair < Span; pair++) begin
      need[pair] = 32'(length_i) >= pair + 2;
    end
  end

  always_comb begin
    for (int unsigned pos = 0; pos < SPC; pos++) begin
      good[pos] = &(same[pos+:Span] | ~need);
    end
  end

  // LAST GOOD SAMPLE
  // A sample without a full run repeats the filtered sample before it, so each
  // position takes the raw value of the latest good position at or before it.
  lvt_front_scan #(
      .WIDTH (SPC),
      .DATA_W(1)
  ) u_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_hit_i (1'b1),
      .init_data_i(filt_q[SPC-1]),
      .hit_i      (good),
      .data_i     (word_i),
      .hit_o      (scan_hit),
      .data_o     (filt_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_q <= '0;
    end else if (load_i) begin
      filt_q <= filt_d;
    end
  end

  assign filt_o = filt_q;

  // ASSERTIONS
  `LVT_ASSERT(ScanAlwaysHits, &scan_hit)
  `LVT_ASSERT(ShortLengthPasses, (load_i && length_i <= 1) |=> filt_q == $past(word_i))
  `LVT_ASSERT(FirstSampleRawOrHeld, filt_d[0] == word_i[0] || filt_d[0] == filt_q[SPC-1])
  `LVT_ASSERT(SampleRawOrHeld,
              ((filt_d[SPC-1:1] ^ word_i[SPC-1:1]) & (filt_d[SPC-1:1] ^ filt_d[SPC-2:0])) == '0)

endmodule
