// Data-line timing outside the bit loop: idle wait of a restarted UART and LIN break length.
`include "lvt_assert.svh"

module lvt_bitrec_line
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input  logic                clk_i,
    input  logic                rst_ni,
`ifndef SYNTHESIS
    input  logic                stale_i,         // old-epoch word in the new mode
`endif
    input  logic                enable_i,
    input  logic                valid_i,
    input  logic                restart_i,
    input  logic                idle_wait_i,     // hunting waits for an idle line
    input  logic [     SPC-1:0] level_i,
    input  logic [     SPC-1:0] edge_i,
    input  logic [ PeriodW-1:0] period_i,
    input  logic [         3:0] frame_bits_i,
    output logic [     SPC-1:0] hunt_ok_o,       // falling edges that may start a frame
    output logic                break_valid_o,
    output logic [PosW-1:0]     break_pos_o
);

  localparam int unsigned CountW = PeriodW + 4 - FracW + 1;
  localparam int unsigned PosBits = $clog2(SPC);

  typedef logic [CountW-1:0] count_t;

  function automatic logic [SPC-1:0] first_one(logic [SPC-1:0] mask);
    logic [SPC-1:0] seen;
    seen = mask << 1;
    for (int span = 1; span < SPC; span = span * 2) seen = seen | (seen << span);
    return mask & ~seen;
  endfunction

  function automatic logic [PosBits-1:0] encode(logic [SPC-1:0] onehot);
    logic [PosBits-1:0] index;
    index = '0;
    for (int pos = 0; pos < SPC; pos++) if (onehot[pos]) index = index | PosBits'(pos);
    return index;
  endfunction

  // Positions at or after a count, which may lie far beyond the word
  function automatic logic [SPC-1:0] reached(count_t need);
    logic [SPC-1:0] mask;
    for (int pos = 0; pos < SPC; pos++) mask[pos] = count_t'(pos) >= need;
    return mask;
  endfunction

  function automatic count_t plus_word(count_t count);
    return (count > ~count_t'(SPC)) ? '1 : count + count_t'(SPC);
  endfunction

  function automatic count_t missing(count_t need, count_t count);
    return (need > count) ? need - count : '0;
  endfunction

  // THRESHOLDS
  // Whole samples, rounded up: 11 T for a break and F x T for the idle wait.
  // Both follow the active configuration only. The counts below run up and
  // meet the thresholds where they are used, because the thresholds settle
  // two clocks after a commit, before a count can reach them.
  logic [PeriodW+4-1:0] break_fixed, idle_fixed;
  count_t break_need_q, idle_need_q;

  always_comb begin
    break_fixed = ((PeriodW + 4)'(period_i) << 3) + ((PeriodW + 4)'(period_i) << 1)
        + (PeriodW + 4)'(period_i);
    idle_fixed = '0;
    for (int bit_index = 0; bit_index < 4; bit_index++)
    if (frame_bits_i[bit_index]) idle_fixed = idle_fixed + ((PeriodW + 4)'(period_i) << bit_index);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      break_need_q <= '0;
      idle_need_q  <= '0;
    end else begin
      break_need_q <= count_t'((break_fixed + (PeriodW + 4)'(255)) >> FracW);
      idle_need_q  <= count_t'((idle_fixed + (PeriodW + 4)'(255)) >> FracW);
    end
  end

  // STATE
  // Counts are in samples up to the start of the next word, saturating.
  logic fresh_q;  // no word seen since reset, which restarts like a commit
  logic low_q, low_d;  // line low since a falling edge seen after the restart
  count_t low_count_q, low_count_d;  // since that falling edge
  logic idle_done_q, idle_done_d;
  count_t idle_count_q, idle_count_d;  // since the restart or the last edge

  logic restart;
  logic low_now, idle_now, any_edge, end_level;
  count_t idle_count;
  logic [SPC-1:0] first_edge, last_edge, hunt_run, hunt_fresh;
  logic [PosBits-1:0] first_pos, last_pos;

  always_comb begin
    restart = restart_i || fresh_q;
    low_now = low_q && !restart;
    idle_now = idle_done_q && !restart;
    idle_count = restart ? '0 : idle_count_q;

    any_edge = |edge_i;
    end_level = level_i[SPC-1];
    first_edge = first_one(edge_i);
    for (int pos = 0; pos < SPC - 1; pos++) last_edge[pos] = edge_i[pos] && !(|(edge_i >> (pos + 1)));
    last_edge[SPC-1] = edge_i[SPC-1];
    first_pos = encode(first_edge);
    last_pos = encode(last_edge);

    // break end: the first edge of a word that starts low is a rising edge
    break_valid_o = low_now && any_edge
        && (count_t'(first_pos) >= missing(break_need_q, low_count_q));
    break_pos_o = PosW'(first_pos);

    // idle wait: only the first edge of a word can follow a long enough high run.
    // The restart comes late in the clock and only selects between its two cases.
    hunt_run = (idle_done_q || !idle_wait_i) ? '1 :
        first_edge & reached(missing(idle_need_q, idle_count_q));
    hunt_fresh = !idle_wait_i ? '1 : first_edge & reached(missing(idle_need_q, '0));
    hunt_ok_o = restart ? hunt_fresh : hunt_run;

    // next word
    if (any_edge) begin
      low_d = !end_level;
      low_count_d = count_t'(SPC) - count_t'(last_pos);
      idle_count_d = count_t'(SPC) - count_t'(last_pos);
      idle_done_d = idle_now || |(hunt_ok_o & edge_i & ~level_i);
    end else begin
      low_d = low_now;
      low_count_d = plus_word(low_count_q);
      idle_count_d = plus_word(idle_count);
      idle_done_d = idle_now || (end_level && plus_word(idle_count) >= idle_need_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      low_q <= 1'b0;
      low_count_q <= '0;
      idle_done_q <= 1'b0;
      idle_count_q <= '0;
    end else if (enable_i) begin
      if (valid_i) begin
        fresh_q <= 1'b0;
        low_q <= low_d;
        low_count_q <= low_count_d;
        idle_done_q <= idle_done_d;
        idle_count_q <= idle_count_d;
      end else if (restart) begin
        low_q <= 1'b0;
        idle_done_q <= 1'b0;
        idle_count_q <= '0;
      end
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(LineBreakOnRise, enable_i && valid_i && !stale_i && break_valid_o |-> level_i[first_pos])
  `LVT_ASSERT(LineIdleOneEdge, enable_i && valid_i && !stale_i && !idle_now && idle_wait_i |-> $onehot0(
              hunt_ok_o))

endmodule
