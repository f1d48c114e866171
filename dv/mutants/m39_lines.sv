// I2C sampler with its edges derived from the levels, for the m39 equivalence proof.
module m39_lines
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 8,
    parameter int unsigned DECISION_LANES = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic                           restart_i,
    input  logic      [           SPC-1:0] scl_level_i,
    input  logic      [           SPC-1:0] sda_level_i,
    output decision_t [DECISION_LANES-1:0] decision_o,
    output marker_t   [    NumMarkers-1:0] marker_o
);

  logic scl_last_q, sda_last_q;
  logic [SPC-1:0] scl_edge, sda_edge;

  // An edge at position 0 compares with the last sample of the previous valid word
  always_comb begin
    for (int pos = 0; pos < SPC; pos++) begin
      scl_edge[pos] = scl_level_i[pos] ^ (pos == 0 ? scl_last_q : scl_level_i[(pos+SPC-1)%SPC]);
      sda_edge[pos] = sda_level_i[pos] ^ (pos == 0 ? sda_last_q : sda_level_i[(pos+SPC-1)%SPC]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scl_last_q <= 1'b1;
      sda_last_q <= 1'b1;
    end else if (valid_i) begin
      scl_last_q <= scl_level_i[SPC-1];
      sda_last_q <= sda_level_i[SPC-1];
    end
  end

  lvt_bitrec_i2c #(
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES)
  ) u_i2c (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(1'b1),
      .valid_i(valid_i),
      .restart_i(restart_i),
      .scl_level_i(scl_level_i),
      .scl_edge_i(scl_edge),
      .sda_level_i(sda_level_i),
      .sda_edge_i(sda_edge),
      .scl_last_i(scl_last_q),
      .sda_last_i(sda_last_q),
      .decision_o(decision_o),
      .marker_o(marker_o)
  );

endmodule
