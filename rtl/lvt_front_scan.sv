// Last-hit prefix scan across the positions of a word.
module lvt_front_scan #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DATA_W = 1
) (
    input  logic                          clk_i,        // assertions only
    input  logic                          rst_ni,       // assertions only
    input  logic                          init_hit_i,
    input  logic [DATA_W-1:0]             init_data_i,
    input  logic [ WIDTH-1:0]             hit_i,
    input  logic [ WIDTH-1:0][DATA_W-1:0] data_i,
    output logic [ WIDTH-1:0]             hit_o,        // a hit at or before the position
    output logic [ WIDTH-1:0][DATA_W-1:0] data_o        // data of the latest such hit
);

  `include "lvt_assert.svh"

  localparam int unsigned Nodes = WIDTH + 1;
  localparam int unsigned Levels = $clog2(Nodes);

  logic [Nodes-1:0]             hit;
  logic [Nodes-1:0][DATA_W-1:0] data;

  // KOGGE-STONE NETWORK
  // Node 0 carries the value from before the word. Nodes are updated from the
  // top down so that each level reads the previous level's values.
  always_comb begin
    hit  = {hit_i, init_hit_i};
    data = {data_i, init_data_i};
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int node = Nodes - 1; node >= (1 << level); node--) begin
        if (!hit[node]) begin
          data[node] = data[node-(1<<level)];
        end
        hit[node] = hit[node] | hit[node-(1<<level)];
      end
    end
  end

  assign hit_o  = hit[Nodes-1:1];
  assign data_o = data[Nodes-1:1];

  // ASSERTIONS
  if (WIDTH > 1) begin : g_monotone
    `LVT_ASSERT(HitMonotone, (hit_o[WIDTH-2:0] & ~hit_o[WIDTH-1:1]) == '0)
  end

  for (genvar pos = 0; pos < WIDTH; pos++) begin : g_check
    `LVT_ASSERT(OwnHitWins, hit_i[pos] |-> (hit_o[pos] && data_o[pos] == data_i[pos]))
  end

endmodule
