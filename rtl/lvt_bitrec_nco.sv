// Bit-timing loop of the asynchronous modes, one tabulated step per decision lane.
`include "lvt_assert.svh"

module lvt_bitrec_nco
  import lvt_pkg::*;
  import lvt_bitrec_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
`ifndef SYNTHESIS
    input  logic                               stale_i,      // old-epoch word in the new mode
`endif
    input  logic                               enable_i,
    input  logic                               valid_i,
    input  logic                               restart_i,    // the next word restarts the slot
    input  logic                               can_i,        // CAN synchronization rules
    input  logic          [         SPC-1:0]   level_i,
    input  search_entry_t [         2*SPC:0]   search_i,
    input  hunt_entry_t   [         2*SPC:0]   hunt_word_i,
    input  hunt_entry_t   [       2*SPC-1:0]   hunt_i,
    input  timing_t                            timing_i,
    input  far_t                               far_i,        // far state of this word
    output origin_t                            origin_o,     // latest bit start of the last word
    output decision_t     [DECISION_LANES-1:0] decision_o    // registered, zero unless enabled
);

  // A select of a bpos_t value is widened by concatenation, never by a cast or
  // an assignment, because the read_slang front end sign-extends such a select.
  localparam int unsigned PosBits = $clog2(SPC);
  localparam bpos_t Word = bpos_t'(SPC);
  localparam bpos_t View = bpos_t'(2 * SPC);
  localparam bpos_t Old = bpos_t'(SatLow);

  function automatic bpos_t add(bpos_t left, bpos_t right);
    logic signed [BposW:0] sum;
    sum = {left[BposW-1], left} + {right[BposW-1], right};
    if (sum > (BposW + 1)'(SatHigh)) return bpos_t'(SatHigh);
    return bpos_t'(sum);
  endfunction

  function automatic bpos_t plus(bpos_t left, bpos_t right);
    return left + right;
  endfunction

  // One-hot of a position in this word
  function automatic logic [SPC-1:0] hot_of(bpos_t pos);
    logic [SPC-1:0] hot;
    for (int index = 0; index < SPC; index++) hot[index] = pos == bpos_t'(index);
    return hot;
  endfunction

  // Table entries picked by a one-hot position. The AND-OR form keeps the
  // load on each select line to one entry, where a binary index would drive
  // every entry of the table through the mux tree.
  function automatic search_entry_t pick_search(logic [SPC-1:0] hot,
                                                search_entry_t [SPC-1:0] entries);
    search_entry_t entry;
    entry = '0;
    for (int index = 0; index < SPC; index++) if (hot[index]) entry = entry | entries[index];
    return entry;
  endfunction

  function automatic hunt_entry_t pick_hunt(logic [SPC-1:0] hot, hunt_entry_t [SPC-1:0] entries);
    hunt_entry_t entry;
    entry = '0;
    for (int index = 0; index < SPC; index++) if (hot[index]) entry = entry | entries[index];
    return entry;
  endfunction

  // Hunt table index of an anchor, saturated to the start of the view
  function automatic logic [PosBits+1:0] anchor_index(bpos_t anchor);
    if (anchor < -Word - 8'sd1) return '0;
    return (PosBits + 2)'(anchor + Word + 8'sd1);
  endfunction

  // BOUNDS OF A STEP
  // The resync window and floor of the step after a sample point, each a sum
  // of that point (or the last decision) and a constant.
  typedef struct packed {
    bpos_t [1:0] nominal;
    bpos_t [1:0] early;
    bpos_t [1:0] late;
    bpos_t [3:0] low;
    bpos_t [2:0] high;
    bpos_t       floor_pos;
  } bounds_t;

  function automatic bounds_t moved(bpos_t base, bounds_t offset);
    bounds_t bounds;
    for (int carry = 0; carry < 2; carry++) begin
      bounds.nominal[carry] = plus(base, offset.nominal[carry]);
      bounds.early[carry] = plus(base, offset.early[carry]);
      bounds.late[carry] = plus(base, offset.late[carry]);
    end
    for (int index = 0; index < 4; index++) bounds.low[index] = plus(base, offset.low[index]);
    for (int index = 0; index < 3; index++) bounds.high[index] = plus(base, offset.high[index]);
    bounds.floor_pos = plus(base, offset.floor_pos);
    return bounds;
  endfunction

  // STATE
  nco_mode_e mode_q;
  logic far_q;  // this word takes its positions from the wide count
  logic far_ready_q;  // the wide count holds the far pending decision
  bpos_t last_q;  // last decision, or the hunt anchor
  bpos_t point_q;  // sample point of the latest bit before the floor
  bpos_t pending_q;  // next decision
  bpos_t resume_q;  // hunt anchor when a pending start reads recessive
  logic start_q;  // pending decision is a UART start still to be checked
  logic sof_q;  // pending decision carries the frame-start flag
  logic [3:0] left_q;  // decisions left in the UART frame
  logic [FracW-1:0] frac_q;  // fraction of the latest bit start
  bit_case_t case_q;
  logic fresh_q;  // latest bit starts at the first sample of this word
  logic [SPC-1:0] last_hot_q;  // last decision or hunt anchor in the last word
  logic [SPC-1:0] pending_hot_q;
  origin_t origin_q;

  // PHASE OF THE WORD ORIGIN
  // The carry cases of the bits after the latest bit start of the last word.
  // The first is registered because the first step needs it at once.
  logic [PhaseSteps-1:0][FracW-1:0] word_frac;
  bit_case_t [PhaseSteps-1:0] word_case;

  always_comb begin
    for (int step = 0; step < PhaseSteps; step++) begin
      word_frac[step] = frac_q + timing_i.edge_frac[step];
      word_case[step] = (step == 0) ? case_q :
          case_of(word_frac[step], timing_i.period_frac, timing_i.point_frac);
    end
  end

  // BOUND CONSTANTS
  // The bounds after a point moved by a nominal, early or late step are the
  // point plus a constant, so later steps add no chain of two sums.
  bounds_t unit_bounds;
  bounds_t [2:0][1:0] shift;  // early, late, nominal by carry
  bounds_t far_bounds;

  always_comb begin
    for (int carry = 0; carry < 2; carry++) begin
      unit_bounds.nominal[carry] = timing_i.nominal[carry];
      unit_bounds.early[carry] = timing_i.early[carry];
      unit_bounds.late[carry] = timing_i.late[carry];
    end
    unit_bounds.low = timing_i.low;
    unit_bounds.high = timing_i.high;
    unit_bounds.floor_pos = 8'sd6;
    for (int carry = 0; carry < 2; carry++) begin
      shift[0][carry] = moved(timing_i.early[carry], unit_bounds);
      shift[1][carry] = moved(timing_i.late[carry], unit_bounds);
      shift[2][carry] = moved(timing_i.nominal[carry], unit_bounds);
    end
    far_bounds.nominal = {2{far_i.nominal}};
    far_bounds.early = {2{far_i.early}};
    far_bounds.late = {2{far_i.late}};
    far_bounds.low = {4{far_i.low}};
    far_bounds.high = {3{far_i.high}};
    far_bounds.floor_pos = Old;
  end

  // STEPS
  // Old-epoch words that follow a commit meet the new constants with the old
  // state, which can place a point before the word. Such a step ends the word
  // without a decision, and the restart that follows sets a new state.
  // Every step starts from a decision (or the word start) and is a lookup of
  // its tabulated edge, three compares against the resync bounds and a
  // select. The bounds follow the sample point of the last bit through
  // constants, so a floor that moved the decision never moves them.
  logic running, far_now, start, sof, from_edge, pending_far, far_carried;
  logic [SPC-1:0] last_hot, pending_hot;
  search_entry_t [SPC-1:0] search_last, search_this;
  hunt_entry_t [SPC-1:0] hunt_last, hunt_this;
  nco_mode_e kind;
  bpos_t last, point, pending, resume, edge_origin;
  logic [1:0] steps;
  logic [2:0] clamps;
  logic [3:0] left;
  decision_t [DECISION_LANES-1:0] decision;
  search_entry_t ahead_search;  // entry of the next step, picked by the outcome
  hunt_entry_t ahead_hunt;
  bounds_t ahead_bounds;

  always_comb begin
    for (int index = 0; index < SPC; index++) begin
      search_last[index] = search_i[index+1];
      search_this[index] = search_i[SPC+1+index];
      hunt_last[index] = hunt_i[index];
      hunt_this[index] = hunt_i[SPC+index];
    end
  end

  always_comb begin
    kind = mode_q;
    far_now = far_q;
    last = last_q;
    point = point_q;
    pending = pending_q;
    resume = resume_q;
    start = start_q;
    sof = sof_q;
    left = left_q;
    last_hot = last_hot_q;
    pending_hot = pending_hot_q;
    from_edge = fresh_q;
    edge_origin = '0;
    steps = '0;
    clamps = '0;
    pending_far = 1'b0;
    far_carried = 1'b0;
    decision = '0;
    ahead_search = '0;
    ahead_hunt = '0;
    ahead_bounds = '0;

    if (kind == MODE_LOCK && far_now) begin
      pending = far_ready_q ? far_i.point : bpos_t'(SatHigh);
      pending_hot = far_ready_q ? hot_of(far_i.point) : '0;
      point = far_i.point;
      resume = far_i.resume;
    end

    running = 1'b1;
    for (int step = 0; step < DECISION_LANES; step++) begin
      search_entry_t entry;
      hunt_entry_t hunt;
      bit_case_t bits;
      logic decide, use_hunt, value, mark, edge_event;
      bpos_t next_last, next_point, nominal, early, late, floor_pos;
      bpos_t nominal_floor, early_floor, late_floor;
      bpos_t [1:0] nominal_case, early_case, late_case;
      bpos_t [3:0] low_case;
      bpos_t [2:0] high_case;
      logic [1:0] window_case;
      logic [3:0] below_case;
      logic [2:0] above_case;
      logic in_window, below, above;
      logic [1:0] move;
      logic [SPC-1:0] next_hot, nominal_hot, early_hot, late_hot;
      // Outcomes of a search step: edge, early clamp, late clamp, nominal
      bpos_t [3:0] out_last, out_point;
      logic [3:0][SPC-1:0] out_hot;
      logic [3:0] out_value, out_low, out_here, out_out;
      search_entry_t [3:0] out_search;
      hunt_entry_t [3:0] out_hunt;
      logic [3:0] outcome;
      search_entry_t next_search;
      hunt_entry_t next_hunt;
      bounds_t here, next_bounds, direct, general;
      bounds_t [3:0] out_bounds;

      decide = 1'b0;
      use_hunt = 1'b0;
      value = 1'b0;
      mark = 1'b0;
      edge_event = 1'b0;
      move = 2'd0;
      nominal_case = '0;
      early_case = '0;
      late_case = '0;
      low_case = '0;
      high_case = '0;
      window_case = '0;
      below_case = '0;
      above_case = '0;
      in_window = 1'b0;
      below = 1'b0;
      above = 1'b0;
      nominal = '0;
      early = '0;
      late = '0;
      floor_pos = '0;
      nominal_floor = '0;
      early_floor = '0;
      late_floor = '0;
      next_hot = '0;
      nominal_hot = '0;
      early_hot = '0;
      late_hot = '0;
      next_last = '0;
      next_point = '0;
      out_last = '0;
      out_point = '0;
      out_hot = '0;
      out_value = '0;
      out_low = '0;
      out_here = '0;
      out_out = '0;
      out_search = '0;
      out_hunt = '0;
      outcome = '0;
      next_search = '0;
      next_hunt = '0;
      here = '0;
      next_bounds = '0;
      direct = '0;
      general = '0;
      out_bounds = '0;
      hunt = hunt_word_i[SPC];
      entry = search_i[0];
      bits = from_edge ? timing_i.edge_case[steps] : word_case[steps];

      if (running) begin
        unique case (kind)
          MODE_LOCK: begin
            if (pending < 0) begin
              running = 1'b0;
            end else if (pending < Word) begin
              if (start && |(pending_hot & level_i)) begin
                // false start: hunt on after its edge
                use_hunt = 1'b1;
                hunt = hunt_word_i[anchor_index(resume)];
              end else begin
                decide = 1'b1;
                next_last = pending;
                next_hot = pending_hot;
                next_point = point;
                if (step + 1 < DECISION_LANES) begin
                  next_search = pick_search(pending_hot, search_this);
                  next_hunt = pick_hunt(pending_hot, hunt_this);
                  next_bounds = moved(point, unit_bounds);
                  next_bounds.floor_pos = plus(pending, 8'sd6);
                end
                value = |(pending_hot & level_i);
                mark = sof;
                if (start) left = timing_i.frame_bits;
              end
            end else begin
              running = 1'b0;
              pending_far = far_now || pending >= View;
              far_carried = far_now;
              pending_hot = hot_of(pending - Word);
            end
          end
          MODE_HUNT_WORD: begin
            use_hunt = 1'b1;
            hunt = hunt_word_i[SPC];
          end
          MODE_HUNT: begin
            use_hunt = 1'b1;
            hunt = (step == 0) ? pick_hunt(last_hot, hunt_last) : ahead_hunt;
          end
          default: begin
            // search the window after the last decision
            if (step != 0) entry = ahead_search;
            else if (!far_now) entry = pick_search(last_hot, search_last);
            // Every carry case is summed and compared at once, and the case of
            // the bit only picks among the results. A point used here lies in
            // this or the last word, so the sums need no saturation.
            if (step != 0) here = ahead_bounds;
            else if (far_now) here = far_bounds;
            else begin
              here = moved(point, unit_bounds);
              here.floor_pos = plus(last, 8'sd6);
            end
            for (int carry = 0; carry < 2; carry++) begin
              nominal_case[carry] = here.nominal[carry];
              early_case[carry] = here.early[carry];
              late_case[carry] = here.late[carry];
              window_case[carry] = entry.edge_pos <= nominal_case[carry];
            end
            for (int index = 0; index < 4; index++) begin
              low_case[index] = here.low[index];
              below_case[index] = entry.edge_pos < low_case[index];
            end
            for (int index = 0; index < 3; index++) begin
              high_case[index] = here.high[index];
              above_case[index] = entry.edge_pos > high_case[index];
            end
            nominal = nominal_case[bits.next];
            early = early_case[bits.next];
            late = late_case[bits.next];
            in_window = window_case[bits.next];
            below = below_case[bits.start+2'(bits.frac)];
            above = above_case[bits.start];
            floor_pos = here.floor_pos;
            // Each point is set against the floor before the edge is classified
            nominal_floor = (nominal < floor_pos) ? floor_pos : nominal;
            early_floor = (early < floor_pos) ? floor_pos : early;
            late_floor = (late < floor_pos) ? floor_pos : late;
            nominal_hot = hot_of(nominal_floor);
            early_hot = hot_of(early_floor);
            late_hot = hot_of(late_floor);
            next_hot = nominal_hot;

            // Every outcome is worked out before the edge is classified, and
            // the classification only selects, which keeps the compares and
            // the next table picks off the chain of steps.
            out_last[0] = entry.decision;
            out_point[0] = entry.point;
            out_hot[0] = hot_of(entry.decision);
            out_value[0] = entry.value;
            out_last[1] = early_floor;
            out_point[1] = early;
            out_hot[1] = early_hot;
            out_last[2] = late_floor;
            out_point[2] = late;
            out_hot[2] = late_hot;
            out_last[3] = nominal_floor;
            out_point[3] = nominal;
            out_hot[3] = nominal_hot;
            for (int index = 0; index < 4; index++) begin
              if (index != 0) out_value[index] = |(out_hot[index] & level_i);
              out_low[index] = out_last[index] < 0;
              out_here[index] = out_last[index] < Word;
              out_out[index] = out_last[index] >= View;
              if (step + 1 < DECISION_LANES) begin
                out_search[index] = pick_search(out_hot[index], search_this);
                out_hunt[index] = pick_hunt(out_hot[index], hunt_this);
                if (index == 0) begin
                  out_bounds[index] = moved(entry.point, unit_bounds);
                  out_bounds[index].floor_pos = plus(entry.decision, 8'sd6);
                end else begin
                  direct = moved(point, shift[index-1][bits.next]);
                  general = moved(out_point[index], unit_bounds);
                  out_bounds[index] = far_now ? general : direct;
                  if (out_point[index] < floor_pos) out_bounds[index].floor_pos = plus(floor_pos, 8'sd6);
                end
              end
            end

            if (in_window && !entry.found) begin
              // window reaches past the view
              running = 1'b0;
            end else if (in_window && (can_i && entry.hard || (!below && !above))) begin
              edge_event = 1'b1;
              mark = can_i && entry.hard;
              outcome = 4'b0001;
            end else if (in_window && below) begin
              move = 2'd1;
              outcome = 4'b0010;
            end else if (in_window) begin
              move = 2'd2;
              outcome = 4'b0100;
            end else begin
              move = 2'd3;
              outcome = 4'b1000;
            end

            if (running) begin
              next_last = '0;
              next_point = '0;
              next_hot = '0;
              value = 1'b0;
              next_search = '0;
              next_hunt = '0;
              for (int index = 0; index < 4; index++) begin
                if (outcome[index]) begin
                  next_last = next_last | out_last[index];
                  next_point = next_point | out_point[index];
                  next_hot = next_hot | out_hot[index];
                  value = value | out_value[index];
                  next_search = next_search | out_search[index];
                  next_hunt = next_hunt | out_hunt[index];
                  next_bounds = next_bounds | out_bounds[index];
                end
              end
              if (edge_event) begin
                from_edge = 1'b1;
                edge_origin = entry.edge_pos;
                steps = '0;
                clamps = '0;
              end else begin
                steps = steps + 2'd1;
                if (move == 2'd1) clamps = clamps - 3'd1;
                if (move == 2'd2) clamps = clamps + 3'd1;
              end
              if (|(outcome & out_low)) begin
                running = 1'b0;
              end else if (|(outcome & out_here)) begin
                decide = 1'b1;
              end else begin
                // decision in a later word
                running = 1'b0;
                kind = MODE_LOCK;
                pending = next_last;
                pending_hot = hot_of(next_last - Word);
                point = next_point;
                sof = mark;
                start = 1'b0;
                pending_far = |(outcome & out_out);
              end
            end
          end
        endcase

        if (use_hunt) begin
          unique case (hunt.kind)
            HUNT_FOUND: begin
              decide = hunt.decision >= 0;
              running = hunt.decision >= 0;
              next_last = hunt.decision;
              next_hot = hot_of(hunt.decision);
              next_point = hunt.point;
              if (step + 1 < DECISION_LANES) begin
                next_search = pick_search(next_hot, search_this);
                next_hunt = pick_hunt(next_hot, hunt_this);
                next_bounds = moved(hunt.point, unit_bounds);
                next_bounds.floor_pos = plus(hunt.decision, 8'sd6);
              end
              value = 1'b0;
              mark = 1'b1;
              left = timing_i.frame_bits;
              from_edge = 1'b1;
              edge_origin = hunt.edge_pos;
              steps = '0;
              clamps = '0;
            end
            HUNT_LATER: begin
              running = 1'b0;
              kind = MODE_LOCK;
              pending = hunt.decision;
              pending_hot = hot_of(hunt.decision - Word);
              point = hunt.point;
              resume = hunt.resume;
              sof = 1'b1;
              start = 1'b1;
              from_edge = 1'b1;
              edge_origin = hunt.edge_pos;
              steps = '0;
              clamps = '0;
              pending_far = hunt.decision >= View;
            end
            default: begin
              // A floor that reaches into the next word keeps its anchor
              running = 1'b0;
              kind = (kind == MODE_HUNT && last >= Word - 8'sd6) ? MODE_HUNT : MODE_HUNT_WORD;
            end
          endcase
        end

        if (decide) begin
          decision[step].valid = 1'b1;
          decision[step].value = value;
          decision[step].sof = mark;
          decision[step].pos = {{(PosW - PosBits) {1'b0}}, next_last[PosBits-1:0]};
          last = next_last;
          last_hot = next_hot;
          ahead_search = next_search;
          ahead_hunt = next_hunt;
          ahead_bounds = next_bounds;
          point = next_point;
          far_now = 1'b0;
          sof = 1'b0;
          start = 1'b0;
          left = left - 4'd1;
          kind = (!can_i && left == '0) ? MODE_HUNT : MODE_SEARCH;
        end
      end
    end
  end

  // NEXT WORD
  nco_mode_e mode_d;
  logic far_d, far_ready_d;
  bpos_t last_d, point_d, pending_d, resume_d;
  origin_t origin_d;

  always_comb begin
    mode_d = kind;
    far_d = 1'b0;
    far_ready_d = 1'b0;
    last_d = Old;
    point_d = point - Word;
    // A carried decision lies in this word and a carried binary pending one in
    // the next, so moving them by a word only clears the upper bits.
    pending_d = {{(BposW - PosBits) {1'b0}}, pending[PosBits-1:0]};
    resume_d = (resume < Old + Word) ? Old : resume - Word;
    unique case (kind)
      MODE_SEARCH: begin
        far_d = far_now || last < 0;
        if (!far_d) last_d = {{(BposW - PosBits) {1'b1}}, last[PosBits-1:0]};
      end
      MODE_HUNT: last_d = {{(BposW - PosBits) {1'b1}}, last[PosBits-1:0]};
      MODE_LOCK: begin
        // A far pending decision is only known to the wide count a word later
        far_d = pending_far;
        far_ready_d = far_carried;
      end
      default: ;
    endcase
    origin_d = '{from_edge: from_edge, edge_pos: edge_origin, steps: steps, clamps: clamps};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_HUNT_WORD;
      far_q <= 1'b0;
      far_ready_q <= 1'b0;
      last_q <= Old;
      point_q <= '0;
      pending_q <= '0;
      resume_q <= '0;
      start_q <= 1'b0;
      sof_q <= 1'b0;
      left_q <= '0;
      frac_q <= '0;
      case_q <= '0;
      fresh_q <= 1'b0;
      last_hot_q <= '0;
      pending_hot_q <= '0;
      origin_q <= '0;
    end else if (restart_i) begin
      // A restarted CAN slot starts a bit at the first sample of the next
      // word, and the other modes hunt from there without a floor.
      mode_q <= can_i ? MODE_LOCK : MODE_HUNT_WORD;
      far_q <= 1'b0;
      far_ready_q <= 1'b0;
      last_q <= Old;
      point_q <= timing_i.point;
      pending_q <= timing_i.point;
      start_q <= 1'b0;
      sof_q <= 1'b0;
      left_q <= '0;
      frac_q <= '0;
      case_q <= timing_i.edge_case[0];
      fresh_q <= can_i;
      last_hot_q <= '0;
      pending_hot_q <= hot_of(timing_i.point);
      if (enable_i && valid_i) origin_q <= origin_d;
    end else if (enable_i) begin
      if (valid_i) begin
        mode_q <= mode_d;
        far_q <= far_d;
        far_ready_q <= far_ready_d;
        last_q <= last_d;
        point_q <= point_d;
        pending_q <= pending_d;
        resume_q <= resume_d;
        start_q <= start;
        sof_q <= sof;
        left_q <= left;
        frac_q <= from_edge ? timing_i.edge_frac[steps] : word_frac[steps];
        case_q <= from_edge ? timing_i.edge_case[steps] : word_case[steps];
        fresh_q <= 1'b0;
        last_hot_q <= last_hot;
        pending_hot_q <= pending_hot;
        origin_q <= origin_d;
      end
    end
  end

  // DECISION REGISTER
  // The stage 6 register of the asynchronous modes sits here, at the end of
  // the loop, and holds zero in a word that is not this mode's.
  decision_t [DECISION_LANES-1:0] decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) decision_q <= '0;
    else decision_q <= (enable_i && valid_i) ? decision : '0;
  end

  assign origin_o   = origin_q;
  assign decision_o = decision_q;

  // ASSERTIONS
  `LVT_ASSERT(NcoFarSearchOld, enable_i && valid_i && !stale_i && far_q && mode_q == MODE_SEARCH |-> last_q == Old)
  `LVT_ASSERT(NcoPendingAhead, enable_i && valid_i && !stale_i && !far_q && mode_q == MODE_LOCK |-> pending_q >= 0)

endmodule
