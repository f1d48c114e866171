// Word-granular count of the bit timing: the latest bit start in fixed point, one word behind the loop.
`include "lvt_assert.svh"

module lvt_bitrec_wide
  import lvt_pkg::*;
  import lvt_bitrec_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
`ifndef SYNTHESIS
    input  logic    stale_i,   // old-epoch word in the new mode
`endif
    input  logic    enable_i,
    input  logic    valid_i,
    input  origin_t origin_i,  // latest bit start of the last word
    input  span_t   span_i,
    output far_t    far_o      // sample points of the next word, if this word has no event
);

  // The loop reports where the latest bit start of a word came from, and this
  // count adds the periods and SJW moves one clock later, so no wide adder
  // follows the loop. A state whose points are all beyond the view has no
  // event in the word, which makes the far points of the next word exact.
  wide_t base_q;  // latest bit start, from the start of the last word
  wide_t base, now;
  far_t far;

  function automatic bpos_t whole(wide_t value);
    return saturate(value >>> FracW);
  endfunction

  always_comb begin
    base = origin_i.from_edge ? (wide_t'(origin_i.edge_pos) <<< FracW) : base_q;
    now = base + span_i.step[origin_i.steps] + span_i.clamp[3'd3+origin_i.clamps];
    far.nominal = whole(now + span_i.nominal);
    far.early = whole(now + span_i.early);
    far.late = whole(now + span_i.late);
    far.low = whole(now + span_i.low);
    far.high = whole(now + span_i.high);
    far.point = whole(now + span_i.point);
    far.resume = whole(now + span_i.resume);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      far_o  <= '0;
    end else if (enable_i && valid_i) begin
      base_q <= now;
      far_o  <= far;
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(WideClampInRange, enable_i && valid_i && !stale_i |-> origin_i.clamps != 3'b100)

endmodule
