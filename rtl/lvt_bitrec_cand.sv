// Edge-candidate stage: one tabulated bit step for every start position of the two-word view.
`include "lvt_assert.svh"

module lvt_bitrec_cand
  import lvt_pkg::*;
  import lvt_bitrec_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
`ifndef SYNTHESIS
    input  logic                           stale_i,       // old-epoch word in the new mode
`endif
    input  logic                           enable_i,
    input  logic                           valid_i,
    input  logic                           restart_i,
    input  logic                           can_i,
    input  logic          [     SPC-1:0]   level_i,
    input  logic          [     SPC-1:0]   edge_i,
    input  logic          [     SPC-1:0]   sync_edge_i,   // edges that may resynchronize
    input  logic          [     SPC-1:0]   hunt_edge_i,   // edges that may start a frame
    input  bpos_t                          point_i,       // whole samples of the sample point
    input  logic          [   IdleW-1:0]   idle_need_i,
    output search_entry_t [   2*SPC:0]     search_o,      // by last decision + SPC + 1
    output hunt_entry_t   [   2*SPC:0]     hunt_word_o,   // by hunt anchor + SPC + 1, no floor
    output hunt_entry_t   [ 2*SPC-1:0]     hunt_o         // by last decision + SPC, with its floor
);

  localparam int unsigned ViewN = 2 * SPC;

  typedef hit_t [ViewN:0] hits_t;

  // First marked index at or after each index, by doubling spans
  function automatic hits_t first_hits(logic [ViewN-1:0] mask, logic [ViewN-1:0] hard,
                                       logic [ViewN-1:0] value);
    hits_t hits, next;
    for (int index = 0; index <= ViewN; index++) begin
      hits[index].found = (index < ViewN) && mask[index%ViewN];
      hits[index].index = 6'(index);
      hits[index].hard  = hard[index%ViewN];
      hits[index].value = value[index%ViewN];
    end
    for (int span = 1; span < ViewN; span = span * 2) begin
      next = hits;
      for (int index = 0; index + span <= ViewN; index++)
      if (!hits[index].found) next[index] = hits[index+span];
      hits = next;
    end
    return hits;
  endfunction

  function automatic bpos_t position(logic [5:0] index);
    return bpos_t'(index) - bpos_t'(SPC);
  endfunction

  function automatic bpos_t add(bpos_t left, bpos_t right);
    logic signed [BposW:0] sum;
    sum = {left[BposW-1], left} + {right[BposW-1], right};
    if (sum > (BposW + 1)'(SatHigh)) return bpos_t'(SatHigh);
    return bpos_t'(sum);
  endfunction

  // CAN RECESSIVE TIME
  // Samples of recessive line before the start of the word, counted from the
  // restart word on and saturated at the hard-sync threshold.
  logic fresh_q;
  logic [IdleW-1:0] recessive_q, recessive_d, recessive_now, need;
  logic [SPC-1:0] rise, fall, hard_now, hard_run, hard_fresh, rise_before;
  logic [$clog2(SPC)-1:0] last_rise;

  // The restart comes late in the clock, so both cases of the recessive time
  // are worked out and the restart only selects the hard-sync edges.
  always_comb begin
    recessive_now = (restart_i || fresh_q) ? '0 : recessive_q;
    need = (idle_need_i > recessive_q) ? idle_need_i - recessive_q : '0;
    rise = edge_i & level_i;
    fall = edge_i & ~level_i;
    last_rise = '0;
    for (int pos = 0; pos < SPC; pos++) begin
      rise_before[pos] = (pos == 0) ? 1'b0 : |(rise & SPC'((1 << pos) - 1));
      hard_run[pos] = can_i && fall[pos] && !rise_before[pos] && (IdleW'(pos) >= need);
      hard_fresh[pos] = can_i && fall[pos] && !rise_before[pos] && (IdleW'(pos) >= idle_need_i);
      if (rise[pos]) last_rise = ($clog2(SPC))'(pos);
    end
    hard_now = (restart_i || fresh_q) ? hard_fresh : hard_run;
    if (!level_i[SPC-1]) recessive_d = '0;
    else if (|rise) recessive_d = IdleW'(SPC) - IdleW'(last_rise);
    else if (recessive_now + IdleW'(SPC) >= idle_need_i) recessive_d = idle_need_i;
    else recessive_d = recessive_now + IdleW'(SPC);
  end

  // VIEW OF THE LAST AND THIS WORD
  logic [SPC-1:0] level_q, sync_q, hunt_q, hard_q;
  logic [ViewN-1:0] level, sync, hunt, hard, point_level, point_inside, start_ok;
  logic [6:0] shift;

  always_comb begin
    level = {level_i, level_q};
    sync  = {sync_edge_i, sync_q};
    hunt  = {hunt_edge_i, hunt_q};
    hard  = {hard_now, hard_q};
    shift = (point_i > bpos_t'(ViewN)) ? 7'(ViewN) : 7'(point_i);
    point_level = ViewN'({{ViewN{1'b1}}, level} >> shift);
    point_inside = ViewN'({ViewN{1'b1}} >> shift);
    start_ok = hunt & point_inside & ~point_level;
  end

  // TABLES
  hits_t sync_hits, hunt_hits, start_hits;
  search_entry_t [ViewN:0] search;
  hunt_entry_t [ViewN:0] hunt_word;
  hunt_entry_t [ViewN-1:0] hunt_floor;
  hit_t late_from;
  logic [6:0] late_index, resume_shift;

  always_comb begin
    sync_hits  = first_hits(sync, hard, point_level);
    hunt_hits  = first_hits(hunt, '0, '0);
    start_hits = first_hits(start_ok, '0, '0);

    // Hunt edges whose start sample falls beyond the view
    late_index = (point_i >= bpos_t'(ViewN)) ? '0 : 7'(ViewN) - 7'(point_i);
    late_from = hunt_hits[late_index];

    // search entries
    for (int index = 0; index <= ViewN; index++) begin
      bpos_t floor_pos;
      floor_pos = bpos_t'(index) - bpos_t'(SPC) + 8'sd5;
      search[index].found = sync_hits[index].found;
      search[index].edge_pos = sync_hits[index].found ? position(sync_hits[index].index) :
          bpos_t'(SPC);
      search[index].hard = sync_hits[index].found && sync_hits[index].hard;
      search[index].point = add(search[index].edge_pos, point_i);
      if (index == 0 || search[index].point >= floor_pos) begin
        search[index].decision = search[index].point;
        search[index].value = sync_hits[index].value;
      end else begin
        search[index].decision = floor_pos;
        search[index].value = level[(index+5)%ViewN];
      end
    end

    // hunt entries without a floor
    for (int index = 0; index <= ViewN; index++) begin
      // Only the position of a hunt hit is used
      /* verilator lint_off UNUSEDSIGNAL */
      hit_t start, later;
      /* verilator lint_on UNUSEDSIGNAL */
      start = start_hits[index];
      later = (7'(index) >= late_index) ? hunt_hits[index] : late_from;
      hunt_word[index].kind = start.found ? HUNT_FOUND : (later.found ? HUNT_LATER : HUNT_NONE);
      hunt_word[index].edge_pos = start.found ? position(start.index) : position(later.index);
      hunt_word[index].point = add(hunt_word[index].edge_pos, point_i);
      hunt_word[index].decision = hunt_word[index].point;
      hunt_word[index].resume = hunt_word[index].edge_pos - 8'sd1;
    end

    // Hunt entries after a decision. Edges that come so soon after it that
    // their start decision sits on the floor all read the floor sample, so
    // when that sample is recessive the hunt goes on from the first edge
    // whose own sample point clears the floor.
    resume_shift = (point_i > 8'sd4) ? 7'd1 : 7'd5 - 7'(point_i);
    for (int index = 0; index < ViewN; index++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      hit_t first;
      /* verilator lint_on UNUSEDSIGNAL */
      bpos_t floor_pos, first_point;
      floor_pos = bpos_t'(index) - bpos_t'(SPC) + 8'sd6;
      first = hunt_hits[index+1];
      first_point = add(position(first.index), point_i);
      hunt_floor[index] = hunt_word[index+1];
      if (first.found && first_point < floor_pos) begin
        hunt_floor[index].edge_pos = position(first.index);
        hunt_floor[index].point = first_point;
        hunt_floor[index].decision = floor_pos;
        hunt_floor[index].resume = floor_pos - point_i - 8'sd1;
        if (floor_pos >= bpos_t'(SPC)) hunt_floor[index].kind = HUNT_LATER;
        else if (!level[(index+6)%ViewN]) hunt_floor[index].kind = HUNT_FOUND;
        else if (index + 1 + int'(resume_shift) <= int'(ViewN))
          hunt_floor[index] = hunt_word[index+1+int'(resume_shift)];
        else hunt_floor[index] = hunt_word[ViewN];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      recessive_q <= '0;
      level_q <= '0;
      sync_q <= '0;
      hunt_q <= '0;
      hard_q <= '0;
    end else if (enable_i) begin
      if (valid_i) begin
        fresh_q <= 1'b0;
        recessive_q <= recessive_d;
        level_q <= level_i;
        sync_q <= sync_edge_i;
        hunt_q <= hunt_edge_i;
        hard_q <= hard_now;
      end else if (restart_i) begin
        fresh_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_o <= '0;
      hunt_word_o <= '0;
      hunt_o <= '0;
    end else if (enable_i) begin
      search_o <= search;
      hunt_word_o <= hunt_word;
      hunt_o <= hunt_floor;
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(CandHardIsFall, enable_i && valid_i && !stale_i |-> (hard_now & ~fall) == '0)

endmodule
