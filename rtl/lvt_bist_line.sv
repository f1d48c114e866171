// Line generator of one slot for the slot self-test.
module lvt_bist_line
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input  logic                         clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         seed_load_i,  // also sets every line to 1
    input  logic [    GenW-1:0]          seed_i,
    input  logic                         step_i,       // session word one clock before the lines
    output logic [NumLines-1:0][SPC-1:0] level_o,      // cycle 4
    output logic [NumLines-1:0][SPC-1:0] edge_o
);

  `include "lvt_assert.svh"

  localparam int unsigned SpcW = $clog2(SPC);

  logic [    GenW-1:0]          gen_q;
  logic [NumLines-1:0]          last_q;  // level at the last position
  logic [NumLines-1:0][SPC-1:0] level_d;
  logic [NumLines-1:0][SPC-1:0] edge_d;
  logic [NumLines-1:0][SPC-1:0] level_q;
  logic [NumLines-1:0][SPC-1:0] edge_q;

  // LEVELS AND EDGES
  always_comb begin
    logic            toggle;
    logic [SpcW-1:0] at;
    for (int unsigned line = 0; line < NumLines; line++) begin
      toggle = gen_q[2*line] && gen_q[2*line+1];
      at = gen_q[4+4*line+:SpcW];
      for (int unsigned pos = 0; pos < SPC; pos++) begin
        level_d[line][pos] = last_q[line] ^ (toggle && pos >= 32'(at));
        edge_d[line][pos]  = toggle && pos == 32'(at);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q   <= '0;
      last_q  <= '1;
      level_q <= '1;
      edge_q  <= '0;
    end else if (seed_load_i) begin
      gen_q   <= seed_i;
      last_q  <= '1;
      level_q <= '1;
      edge_q  <= '0;
    end else if (step_i) begin
      gen_q <= gen_jump(gen_q);
      for (int unsigned line = 0; line < NumLines; line++) begin
        last_q[line] <= level_d[line][SPC-1];
      end
      level_q <= level_d;
      edge_q  <= edge_d;
    end
  end

  assign level_o = level_q;
  assign edge_o  = edge_q;

  // ASSERTIONS
  `LVT_ASSERT(SeededNonZero, step_i |-> gen_q != '0)
  for (genvar line = 0; line < NumLines; line++) begin : g_check
    `LVT_ASSERT(OneEdgePerWord, $onehot0(edge_q[line]))
    `LVT_ASSERT(LastLevelKept, level_q[line][SPC-1] == last_q[line])
  end

endmodule
