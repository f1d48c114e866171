// Fractional bit-timing loop of the asynchronous modes with hard and soft resynchronization.
`include "lvt_assert.svh"

module lvt_bitrec_nco
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           valid_i,
    input  logic                           restart_i,
    input  logic                           can_i,           // CAN synchronization rules
    input  logic      [           SPC-1:0] level_i,
    input  logic      [           SPC-1:0] hunt_edge_i,     // edges that may start a frame
    input  logic      [           SPC-1:0] sync_edge_i,     // edges that may resynchronize
    input  logic      [       PeriodW-1:0] period_i,
    input  logic      [       PeriodW-1:0] sample_point_i,
    input  logic      [          SjwW-1:0] sjw_i,
    input  logic      [               3:0] frame_bits_i,
    output decision_t [DECISION_LANES-1:0] decision_o
);

  // One step per decision lane. The window left open by the last decision of
  // a word is searched by the first step of the next word, which also sees
  // the unsearched tail of the previous word.
  localparam int unsigned Steps = DECISION_LANES;
  localparam int unsigned Phases = 2 * Steps + 1;
  localparam int unsigned ExtN = 2 * SPC;
  localparam int unsigned WideW = 36;
  localparam int unsigned IntW = 8;
  localparam int unsigned NearW = IntW + FracW;
  localparam int signed Sat = 48;
  localparam int unsigned DeltaN = 4 * SPC - 1;
  localparam int unsigned PosBits = $clog2(SPC);
  localparam int unsigned ExtBits = PosBits + 1;
  localparam int unsigned StepW = $clog2(Phases);
  localparam int unsigned NearStepW = $clog2(Steps + 1);
  localparam int unsigned VecW = 4 * SPC + Sat + 16;
  localparam int unsigned RecessiveW = 4;
  localparam int unsigned HardSyncRun = 9;  // recessive decisions before a CAN hard sync

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [IntW-1:0] int_t;
  typedef logic [SPC-1:0] mask_t;
  typedef logic [ExtN-1:0] ext_t;
  typedef logic [FracW-1:0] frac_t;
  typedef logic [DeltaN-1:0] delta_t;
  typedef logic signed [ExtBits-1:0] edge_pos_t;

  typedef enum logic [1:0] {
    MODE_HUNT,
    MODE_SEARCH,
    MODE_LOCK
  } mode_e;

  // Origin of the pending sample point at the end of the word
  typedef enum logic [2:0] {
    END_HELD,
    END_DECIDED,
    END_EDGE,
    END_EARLY,
    END_LATE
  } end_e;

  // An integer sample position and the mask of positions at or after it
  typedef struct packed {
    int_t  value;
    mask_t at_or_after;
  } point_t;

  // Resync window of the next bit: nominal point, the two clamped points, the
  // early and late edge bounds, and the masks of in-window, early and late
  // edge positions over this and the next word. The first step of the next
  // word takes these masks from registers.
  typedef struct packed {
    point_t nominal;
    point_t early;
    point_t late;
    int_t   low;
    int_t   high;
    ext_t   window;
    ext_t   early_edges;
    ext_t   late_edges;
  } search_t;

  // Decision of a pending point: positions at or after it, its one-hot
  // position, whether it falls in this word and the level there
  typedef struct packed {
    mask_t set;
    mask_t onehot;
    logic  found;
    logic  value;
  } verdict_t;

  typedef enum logic [1:0] {
    SOURCE_HELD,
    SOURCE_EARLY,
    SOURCE_LATE,
    SOURCE_EDGE
  } source_e;

  // Fraction of a sample point: origin (0 state, 1 edge) and bits since then
  typedef struct packed {
    logic             from_edge;
    logic [StepW-1:0] steps;
  } phase_t;

  // HELPERS
  function automatic int_t saturate(wide_t value);
    wide_t whole;
    whole = value >>> FracW;
    if (whole > wide_t'(Sat)) return int_t'(Sat);
    if (whole < -wide_t'(Sat)) return -int_t'(Sat);
    return int_t'(whole);
  endfunction

  function automatic mask_t at_or_after(int_t value);
    mask_t mask;
    for (int pos = 0; pos < SPC; pos++) mask[pos] = int_t'(pos) >= value;
    return mask;
  endfunction

  // Positions of this word at or after a value counted from the last word
  function automatic mask_t carried(int_t value);
    mask_t mask;
    for (int pos = 0; pos < SPC; pos++) mask[pos] = int_t'(pos + SPC) >= value;
    return mask;
  endfunction

  // Positions of two words at or after a value counted from the first
  function automatic ext_t ahead(int_t value);
    ext_t mask;
    for (int index = 0; index < ExtN; index++) mask[index] = int_t'(index) >= value;
    return mask;
  endfunction

  // Lowest set bit through a log-depth prefix OR
  function automatic ext_t first_one(ext_t mask);
    ext_t seen;
    seen = mask << 1;
    for (int span = 1; span < ExtN; span = span * 2) seen = seen | (seen << span);
    return mask & ~seen;
  endfunction

  // Lowest set bit of a mask that is set from some position upwards. Every
  // sample point, floor and realigned point mask has this form, which saves
  // the prefix OR in each step.
  function automatic mask_t first_of_run(mask_t mask);
    return mask & ~(mask << 1);
  endfunction

  function automatic logic [PosBits-1:0] encode(mask_t onehot);
    logic [PosBits-1:0] index;
    index = '0;
    for (int pos = 0; pos < SPC; pos++) if (onehot[pos]) index = index | PosBits'(pos);
    return index;
  endfunction

  // Position of a one-hot edge over both words, counted from this word
  function automatic edge_pos_t encode_edge(ext_t onehot);
    logic [ExtBits-1:0] index;
    index = '0;
    for (int pos = 0; pos < ExtN; pos++) if (onehot[pos]) index = index | ExtBits'(pos);
    return edge_pos_t'(index - ExtBits'(SPC));
  endfunction

  function automatic verdict_t verdict_of(mask_t allowed, mask_t reached, mask_t level);
    verdict_t verdict;
    verdict.set = allowed & reached;
    verdict.onehot = first_of_run(verdict.set);
    verdict.found = |verdict.set;
    verdict.value = |(verdict.onehot & level);
    return verdict;
  endfunction

  // Mask of positions q of this and the next word with bounds[q - p] for the
  // one-hot edge p
  function automatic ext_t shifted_ahead(ext_t onehot, delta_t bounds);
    ext_t mask;
    mask = '0;
    for (int index = 0; index < ExtN; index++)
    mask = mask | ({ExtN{onehot[index]}} & bounds[2*SPC-1-index+:ExtN]);
    return mask;
  endfunction

  function automatic mask_t shifted(ext_t onehot, delta_t bounds);
    return mask_t'(shifted_ahead(onehot, bounds));
  endfunction

  function automatic int_t pick(ext_t onehot, int_t [ExtN-1:0] table_values);
    int_t value;
    value = '0;
    for (int index = 0; index < ExtN; index++)
    if (onehot[index]) value = value | table_values[index];
    return value;
  endfunction

  // TIMING CONSTANTS
  // All of these follow the active configuration, which only changes with a
  // new epoch, so one register stage keeps their arithmetic out of the loop.
  wide_t period, sample_point, sjw, low_offset, high_offset;
  wide_t word;

  assign period = wide_t'(period_i);
  assign sample_point = wide_t'(sample_point_i);
  assign sjw = wide_t'({sjw_i, 8'h00});
  assign word = wide_t'(SPC * 256);
  // Early and late edge bounds relative to the decided point. The low bound is
  // rounded up by adding 255/256 so that both reduce to a floor.
  assign low_offset = period - sjw - sample_point + wide_t'(255);
  assign high_offset = period + sjw - sample_point;

  wide_t next_nominal_q, edge_point_q, held_low_q, held_high_q;
  int_t period_int_q, point_int_q, minus_int_q, plus_int_q, low_int_q, high_int_q;
  frac_t period_frac_q, low_frac_q, high_frac_q;
  frac_t [Phases-1:0] period_multiple_q, edge_fraction_q;
  logic [Phases-1:0] edge_carry_q, edge_low_q, edge_high_q;
  int_t edge_nominal_int_q, edge_early_int_q, edge_late_int_q, edge_low_int_q, edge_high_int_q;

  // Offsets q - p from -(SPC-1) to 3*SPC-1 at or after a whole-sample distance
  function automatic delta_t at_least(int_t distance);
    delta_t bounds;
    for (int index = 0; index < DeltaN; index++)
    bounds[index] = int_t'(index - int'(SPC) + 1) >= distance;
    return bounds;
  endfunction

  frac_t [Phases-1:0] period_multiple, edge_fraction;
  logic [Phases-1:0] edge_carry, edge_low, edge_high;

  always_comb begin
    for (int step = 0; step < Phases; step++) begin
      period_multiple[step] = FracW'(step) * period[FracW-1:0];
      edge_fraction[step] = sample_point[FracW-1:0] + period_multiple[step];
      edge_carry[step] = ({1'b0, edge_fraction[step]} + {1'b0, period[FracW-1:0]}) > 9'd255;
      edge_low[step] = ({1'b0, edge_fraction[step]} + {1'b0, low_offset[FracW-1:0]}) > 9'd255;
      edge_high[step] = ({1'b0, edge_fraction[step]} + {1'b0, high_offset[FracW-1:0]}) > 9'd255;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_nominal_q <= '0;
      edge_point_q <= '0;
      held_low_q <= '0;
      held_high_q <= '0;
      period_int_q <= '0;
      point_int_q <= '0;
      minus_int_q <= '0;
      plus_int_q <= '0;
      low_int_q <= '0;
      high_int_q <= '0;
      period_frac_q <= '0;
      low_frac_q <= '0;
      high_frac_q <= '0;
      period_multiple_q <= '0;
      edge_fraction_q <= '0;
      edge_carry_q <= '0;
      edge_low_q <= '0;
      edge_high_q <= '0;
      edge_nominal_int_q <= '0;
      edge_early_int_q <= '0;
      edge_late_int_q <= '0;
      edge_low_int_q <= '0;
      edge_high_int_q <= '0;
    end else begin
      // wide offsets for the register update, one word already taken off
      next_nominal_q <= period - word;
      edge_point_q <= sample_point - word;

      // offsets of the window bounds from a held nominal point
      held_low_q <= low_offset - period;
      held_high_q <= high_offset - period;

      // saturated whole samples for the in-word steps
      period_int_q <= saturate(period);
      point_int_q <= saturate(sample_point);
      minus_int_q <= saturate(period - sjw);
      plus_int_q <= saturate(period + sjw);
      low_int_q <= saturate(low_offset);
      high_int_q <= saturate(high_offset);
      period_frac_q <= period[FracW-1:0];
      low_frac_q <= low_offset[FracW-1:0];
      high_frac_q <= high_offset[FracW-1:0];

      period_multiple_q <= period_multiple;
      edge_fraction_q <= edge_fraction;
      edge_carry_q <= edge_carry;
      edge_low_q <= edge_low;
      edge_high_q <= edge_high;

      edge_nominal_int_q <= saturate(sample_point + period);
      edge_early_int_q <= saturate(sample_point + period - sjw);
      edge_late_int_q <= saturate(sample_point + period + sjw);
      edge_low_int_q <= saturate(sample_point + low_offset);
      edge_high_int_q <= saturate(sample_point + high_offset);
    end
  end

  // STATE
  logic run_q, run_d;  // frame in progress, otherwise hunting
  logic lock_q, lock_d;  // pending point fixed, no window open
  logic start_q, start_d;  // pending decision follows a hard sync
  logic [3:0] left_q, left_d;  // decisions left in the frame
  logic [2:0] floor_q, floor_d;  // first allowed position in the next word
  logic [RecessiveW-1:0] recessive_q, recessive_d;  // run of recessive CAN decisions
  mask_t tail_hunt_q, tail_hunt_d;  // unsearched edges of the last word
  mask_t tail_sync_q, tail_sync_d;

  // Narrow copies of the pending point and the resync window, in whole
  // samples from the start of the last valid word and saturated. A saturated
  // value is a bound, which is exact for the masks of the next word, and the
  // quiet set refreshes it from the wide point before it can matter.
  int_t near_point;  // pending or nominal sample point
  int_t near_early;  // nominal point - SJW
  int_t near_late;  // nominal point + SJW
  int_t near_low;  // edges below this position are early
  int_t near_high;  // edges above this position are late

  // Both sets are registered and the choice between them is made at the start
  // of the next word, which keeps the late ending select off the narrow
  // registers.
  end_e ending_q;  // origin of the pending point after the last valid word
  logic from_word_q;  // its window came from a decision in that word
  int_t event_point_q, event_early_q, event_late_q, event_low_q, event_high_q;
  int_t quiet_point_q, quiet_early_q, quiet_late_q, quiet_low_q, quiet_high_q;
  int_t quiet_point_d, quiet_early_d, quiet_late_d, quiet_low_d, quiet_high_d;
  logic quiet_q;  // last valid word had no event

  ext_t near_window, near_early_edges, near_late_edges;
  ext_t event_window_q, event_early_edges_q, event_late_edges_q;
  ext_t quiet_window_q, quiet_early_edges_q, quiet_late_edges_q;
  ext_t quiet_window_d, quiet_early_edges_d, quiet_late_edges_d;

  always_comb begin
    near_window = quiet_q ? quiet_window_q : event_window_q;
    near_early_edges = quiet_q ? quiet_early_edges_q : event_early_edges_q;
    near_late_edges = quiet_q ? quiet_late_edges_q : event_late_edges_q;
    near_point = quiet_q ? quiet_point_q : event_point_q;
    near_early = quiet_q ? quiet_early_q : event_early_q;
    near_late  = quiet_q ? quiet_late_q : event_late_q;
    near_low   = quiet_q ? quiet_low_q : event_low_q;
    near_high  = quiet_q ? quiet_high_q : event_high_q;
  end

  // STATE PHASE TABLES
  // The fraction of the pending point and its carries for the next bits are
  // registered, so the steps only select. The longer table is formed off the
  // loop for the registers of the next word.
  frac_t near_frac_q, near_frac_d;
  logic [Steps:0] state_carry_q, state_low_q, state_high_q;
  logic [Steps:0] state_carry_d, state_low_d, state_high_d;
  frac_t [Phases-1:0] state_fraction;
  logic [Phases-1:0] state_carry, state_low, state_high;

  always_comb begin
    for (int step = 0; step < Phases; step++) begin
      state_fraction[step] = near_frac_q + period_multiple_q[step];
      state_carry[step] = ({1'b0, state_fraction[step]} + {1'b0, period_frac_q}) > 9'd255;
      state_low[step] = ({1'b0, state_fraction[step]} + {1'b0, low_frac_q}) > 9'd255;
      state_high[step] = ({1'b0, state_fraction[step]} + {1'b0, high_frac_q}) > 9'd255;
    end
  end

  // REALIGNED POINT TABLES
  // Per edge position over both words: whether the realigned point falls in
  // this word, before it, and the level there. Position j - SPC of a vector
  // below sits at bit j.
  logic [6:0] point_shift;
  ext_t edge_inside, edge_before, level_shift;

  assign point_shift = point_int_q[6:0];
  assign edge_inside = ExtN'({{VecW - ExtN{1'b0}}, {SPC{1'b1}}, {SPC{1'b0}}} >> point_shift);
  assign edge_before = ~ExtN'({{VecW - SPC{1'b1}}, {SPC{1'b0}}} >> point_shift);
  assign level_shift = ExtN'({{VecW - ExtN{1'b0}}, level_i, {SPC{1'b0}}} >> point_shift);

  // Whole samples of the points and bounds realigned to an edge at each
  // position, so that no adder follows the edge pick
  int_t [ExtN-1:0] edge_point_table, edge_nominal_table, edge_early_table, edge_late_table;
  int_t [ExtN-1:0] edge_low_table, edge_high_table;

  always_comb begin
    for (int index = 0; index < ExtN; index++) begin
      edge_point_table[index] = int_t'(index - int'(SPC)) + point_int_q;
      edge_nominal_table[index] = int_t'(index - int'(SPC)) + edge_nominal_int_q;
      edge_early_table[index] = int_t'(index - int'(SPC)) + edge_early_int_q;
      edge_late_table[index] = int_t'(index - int'(SPC)) + edge_late_int_q;
      edge_low_table[index] = int_t'(index - int'(SPC)) + edge_low_int_q;
      edge_high_table[index] = int_t'(index - int'(SPC)) + edge_high_int_q;
    end
  end

  // Position tables of a point realigned to an edge at position 0. They follow
  // registered constants only, so they are not registered themselves.
  delta_t edge_at, edge_exact, edge_window, edge_early_edges, edge_late_edges;
  delta_t edge_nominal, edge_early, edge_late;

  always_comb begin
    edge_at = at_least(point_int_q);
    edge_exact = at_least(point_int_q) & ~at_least(point_int_q + int_t'(1));
    edge_nominal = at_least(edge_nominal_int_q);
    edge_early = at_least(edge_early_int_q);
    edge_late = at_least(edge_late_int_q);
    edge_window = ~at_least(edge_nominal_int_q + int_t'(1));
    edge_early_edges = ~at_least(edge_low_int_q);
    edge_late_edges = at_least(edge_high_int_q + int_t'(1));
  end

  // Window tables of a point at position 0, for a fraction carry of 0 and 1
  delta_t [1:0] point_nominal, point_early, point_late;
  delta_t [1:0] point_window, point_early_edges, point_late_edges;

  always_comb begin
    for (int carry = 0; carry < 2; carry++) begin
      point_nominal[carry] = at_least(period_int_q + int_t'(carry));
      point_early[carry] = at_least(minus_int_q + int_t'(carry));
      point_late[carry] = at_least(plus_int_q + int_t'(carry));
      point_window[carry] = ~at_least(period_int_q + int_t'(carry) + int_t'(1));
      point_early_edges[carry] = ~at_least(low_int_q + int_t'(carry));
      point_late_edges[carry] = at_least(high_int_q + int_t'(carry) + int_t'(1));
    end
  end

  // Window of the bit after a point, given the point as a value and as a
  // one-hot anchor. The masks come from the anchor through the tables, so no
  // adder sits in front of them, and the carries only pick a table.
  function automatic search_t search_from(int_t value, ext_t anchor, logic carry, logic low,
                                          logic high);
    search_t search;
    search.nominal.value = value + period_int_q + int_t'(carry);
    search.early.value = value + minus_int_q + int_t'(carry);
    search.late.value = value + plus_int_q + int_t'(carry);
    search.low = value + low_int_q + int_t'(low);
    search.high = value + high_int_q + int_t'(high);
    search.nominal.at_or_after = carry ? shifted(anchor, point_nominal[1]) :
        shifted(anchor, point_nominal[0]);
    search.early.at_or_after = carry ? shifted(anchor, point_early[1]) :
        shifted(anchor, point_early[0]);
    search.late.at_or_after = carry ? shifted(anchor, point_late[1]) :
        shifted(anchor, point_late[0]);
    search.window = carry ? shifted_ahead(anchor, point_window[1]) :
        shifted_ahead(anchor, point_window[0]);
    search.early_edges = low ? shifted_ahead(anchor, point_early_edges[1]) :
        shifted_ahead(anchor, point_early_edges[0]);
    search.late_edges = high ? shifted_ahead(anchor, point_late_edges[1]) :
        shifted_ahead(anchor, point_late_edges[0]);
    return search;
  endfunction

  function automatic ext_t ext_first_of_run(ext_t mask);
    return mask & ~(mask << 1);
  endfunction

  // IN-WORD STEPS
  // Every step is an optional edge event (hard sync or resync) followed by an
  // optional decision. Per step the pending point comes from one of four
  // sources whose masks are all ready before the edge search ends.
  mode_e mode;
  logic start, from_word, open_tail, hard_sync, point_before;
  logic [3:0] left;
  logic [RecessiveW-1:0] recessive;
  mask_t after, allowed, tail_hunt, tail_sync, decided_set, decided_onehot;
  ext_t hunt_set, sync_set, search_set, edge_onehot;
  ext_t held_anchor, early_anchor, late_anchor, point_anchor;
  int_t point_value, held_value, early_value, late_value;
  logic clamp_early, clamp_late;
  point_t pending, edge_point;
  search_t search, edge_search, next_search;
  phase_t phase, decided_phase;
  int_t decided_value;
  logic found, is_early, is_late, has_decision, value, on_floor;
  verdict_t verdict, held_verdict, early_verdict, late_verdict, edge_verdict;
  logic floor_found, floor_value;
  mask_t floor_onehot;
  source_e source;
  ext_t allowed_shift;
  edge_pos_t edge_pos;
  logic [PosBits-1:0] decided_pos;
  logic [2:0] floor_next;
  logic [$clog2(DECISION_LANES+1)-1:0] lanes_used;
  end_e ending;
  decision_t [DECISION_LANES-1:0] decision;

  always_comb begin
    mode = !run_q ? MODE_HUNT : (lock_q ? MODE_LOCK : MODE_SEARCH);
    start = start_q;
    left = left_q;
    recessive = recessive_q;
    allowed = at_or_after(int_t'(floor_q));
    tail_hunt = tail_hunt_q;
    tail_sync = tail_sync_q;
    if (restart_i) begin
      mode = MODE_HUNT;
      start = 1'b0;
      left = '0;
      recessive = '0;
      allowed = '1;
      tail_hunt = '0;
      tail_sync = '0;
    end
    after = '1;
    pending = '{value: near_point - int_t'(SPC), at_or_after: carried(near_point)};
    search.nominal = pending;
    search.early = '{value: near_early - int_t'(SPC), at_or_after: carried(near_early)};
    search.late = '{value: near_late - int_t'(SPC), at_or_after: carried(near_late)};
    search.low = near_low - int_t'(SPC);
    search.high = near_high - int_t'(SPC);
    search.window = near_window;
    search.early_edges = near_early_edges;
    search.late_edges = near_late_edges;
    phase = '0;
    decided_phase = '0;
    decided_value = '0;
    from_word = 1'b0;
    edge_pos = '0;
    ending = END_HELD;
    floor_next = '0;
    lanes_used = '0;
    open_tail = 1'b0;
    point_before = 1'b0;
    decision = '0;

    for (int step = 0; step < Steps; step++) begin
      logic carry, low, high;
      logic [NearStepW-1:0] near_step;
      near_step = NearStepW'(phase.steps);
      carry = phase.from_edge ? edge_carry_q[phase.steps] : state_carry_q[near_step];
      low = phase.from_edge ? edge_low_q[phase.steps] : state_low_q[near_step];
      high = phase.from_edge ? edge_high_q[phase.steps] : state_high_q[near_step];

      // edge event
      // Both searches run before the mode of this step is known, because the
      // mode depends on the value decided in the previous step. The first
      // step also covers the tail of the last word.
      // The early bound is a run from position 0 and the late bound a run up
      // to the top, so the first edge is classified by reductions over all
      // candidates without waiting for the priority pick.
      // The first step counts positions from the last word, the later ones
      // from this word.
      // A CAN restart starts a bit at the first sample of the restart word,
      // with no frame-start flag, so the decoder can count an idle bus.
      if (step == 0 && restart_i && can_i) begin
        hunt_set = {{(SPC - 1) {1'b0}}, 1'b1, {SPC{1'b0}}};
        sync_set = {sync_edge_i, tail_sync};
      end else if (step == 0) begin
        hunt_set = {hunt_edge_i, tail_hunt};
        sync_set = {sync_edge_i, tail_sync};
      end else begin
        hunt_set = {{SPC{1'b0}}, hunt_edge_i & after};
        sync_set = {{SPC{1'b0}}, sync_edge_i & after};
      end
      search_set = sync_set & search.window;
      hard_sync = can_i && recessive >= RecessiveW'(HardSyncRun);
      is_early = !hard_sync && |(search_set & search.early_edges);
      is_late = !hard_sync && |(search_set & search.late_edges)
          && !(|(search_set & ~search.late_edges));
      unique case (mode)
        MODE_HUNT: begin
          edge_onehot = first_one(hunt_set);
          found = |hunt_set;
        end
        MODE_SEARCH: begin
          edge_onehot = first_one(search_set);
          found = |search_set;
        end
        default: begin
          edge_onehot = '0;
          found = 1'b0;
        end
      endcase
      if (step != 0) edge_onehot = {mask_t'(edge_onehot), {SPC{1'b0}}};
      edge_point.value = pick(edge_onehot, edge_point_table);
      edge_point.at_or_after = shifted(edge_onehot, edge_at);
      edge_search.nominal.value = pick(edge_onehot, edge_nominal_table);
      edge_search.nominal.at_or_after = shifted(edge_onehot, edge_nominal);
      edge_search.early.value = pick(edge_onehot, edge_early_table);
      edge_search.early.at_or_after = shifted(edge_onehot, edge_early);
      edge_search.late.value = pick(edge_onehot, edge_late_table);
      edge_search.late.at_or_after = shifted(edge_onehot, edge_late);
      edge_search.low = pick(edge_onehot, edge_low_table);
      edge_search.high = pick(edge_onehot, edge_high_table);
      edge_search.window = shifted_ahead(edge_onehot, edge_window);
      edge_search.early_edges = shifted_ahead(edge_onehot, edge_early_edges);
      edge_search.late_edges = shifted_ahead(edge_onehot, edge_late_edges);

      // Decisions of every source are formed next to the edge search, so that
      // only a select follows it. A realigned point decides at the edge
      // position plus the whole sample point, or on the floor.
      held_verdict = verdict_of(allowed, pending.at_or_after, level_i);
      early_verdict = verdict_of(allowed, search.early.at_or_after, level_i);
      late_verdict = verdict_of(allowed, search.late.at_or_after, level_i);
      floor_onehot = first_of_run(allowed);
      floor_found = |allowed;
      floor_value = |(floor_onehot & level_i);
      allowed_shift = ExtN'({{VecW - ExtN{1'b1}}, allowed, {SPC{1'b0}}} >> point_shift);
      on_floor = ~|(edge_onehot & allowed_shift);
      edge_verdict.set = on_floor ? allowed : edge_point.at_or_after;
      edge_verdict.onehot = on_floor ? floor_onehot : shifted(edge_onehot, edge_exact);
      edge_verdict.found = on_floor ? floor_found : |(edge_onehot & edge_inside);
      edge_verdict.value = on_floor ? floor_value : |(edge_onehot & level_shift);
      source = SOURCE_HELD;

      // anchors of the held and clamped points
      if (step == 0) begin
        held_anchor  = ext_first_of_run(ahead(near_point));
        early_anchor = ext_first_of_run(ahead(near_early));
        late_anchor  = ext_first_of_run(ahead(near_late));
      end else begin
        held_anchor  = {first_of_run(pending.at_or_after), {SPC{1'b0}}};
        early_anchor = {first_of_run(search.early.at_or_after), {SPC{1'b0}}};
        late_anchor  = {first_of_run(search.late.at_or_after), {SPC{1'b0}}};
      end

      // One window of the next bit serves the held and both clamped points.
      // The edge classes pick its anchor before the first edge is known.
      // Later steps take the point values from their anchors instead of adding
      // onto the previous step, which keeps one adder per step on the path.
      // The anchor only differs from the value when the point lies outside
      // this word, and then the step makes no decision and the window is unused.
      if (step == 0) begin
        held_value  = pending.value;
        early_value = search.early.value;
        late_value  = search.late.value;
      end else begin
        held_value  = int_t'(encode_edge(held_anchor));
        early_value = int_t'(encode_edge(early_anchor));
        late_value  = int_t'(encode_edge(late_anchor));
      end
      clamp_early = (mode == MODE_SEARCH) && found && is_early;
      clamp_late = (mode == MODE_SEARCH) && found && is_late;
      if (clamp_early) begin
        point_value  = early_value;
        point_anchor = early_anchor;
      end else if (clamp_late) begin
        point_value  = late_value;
        point_anchor = late_anchor;
      end else begin
        point_value  = held_value;
        point_anchor = held_anchor;
      end
      next_search = search_from(point_value, point_anchor, carry, low, high);

      if (found) begin
        edge_pos = encode_edge(edge_onehot);
        if (mode == MODE_HUNT || hard_sync) begin
          start = !(step == 0 && restart_i && can_i);
          left  = frame_bits_i;
        end
        if (clamp_early) begin
          pending = search.early;
          source  = SOURCE_EARLY;
          ending  = END_EARLY;
        end else if (clamp_late) begin
          pending = search.late;
          source  = SOURCE_LATE;
          ending  = END_LATE;
        end else begin
          pending = edge_point;
          source = SOURCE_EDGE;
          next_search = edge_search;
          phase = '{from_edge: 1'b1, steps: '0};
          ending = END_EDGE;
          point_before = point_before || |(edge_onehot & edge_before);
        end
        mode = MODE_LOCK;
      end else if (mode == MODE_SEARCH) begin
        pending = search.nominal;
      end

      // decision
      unique case (source)
        SOURCE_EARLY: verdict = early_verdict;
        SOURCE_LATE: verdict = late_verdict;
        SOURCE_EDGE: verdict = edge_verdict;
        default: verdict = held_verdict;
      endcase
      decided_set = verdict.set;
      decided_onehot = verdict.onehot;
      value = verdict.value;
      has_decision = (mode != MODE_HUNT) && verdict.found;
      decided_pos = encode(decided_onehot);
      open_tail = has_decision;
      if (has_decision) begin
        after = decided_set << 1;
        if (start && value && !can_i) begin
          // false start
          mode   = MODE_HUNT;
          start  = 1'b0;
          ending = END_HELD;
        end else begin
          if (lanes_used < ($clog2(DECISION_LANES + 1))'(DECISION_LANES)) begin
            decision[lanes_used].valid = 1'b1;
            decision[lanes_used].value = value;
            decision[lanes_used].sof   = start;
            decision[lanes_used].pos   = PosW'(decided_pos);
          end
          lanes_used = lanes_used + 1'b1;
          allowed = decided_set << DecisionFloor;
          floor_next = (int'(decided_pos) + DecisionFloor > SPC) ?
              3'(int'(decided_pos) + DecisionFloor - SPC) : '0;
          start = 1'b0;
          left = left - 1'b1;
          if (!value) recessive = '0;
          else if (recessive < RecessiveW'(HardSyncRun)) recessive = recessive + 1'b1;
          if (left == '0 && !can_i) begin
            mode   = MODE_HUNT;
            ending = END_HELD;
          end else begin
            decided_value = pending.value;
            decided_phase = phase;
            from_word = 1'b1;
            search = next_search;
            pending = next_search.nominal;
            phase.steps = phase.steps + 1'b1;
            mode = MODE_SEARCH;
            ending = END_DECIDED;
          end
        end
      end
    end
  end

  // WIDE POINT
  // The wide point is rebuilt one word late from the registered origin of the
  // last event, so no wide adder follows the steps. It only feeds the narrow
  // copies of a word without events. A narrow origin only moves the upper bits
  // of a constant by one, so those are selected rather than added.
  typedef logic signed [NearW-1:0] near_t;

  function automatic wide_t add_near(near_t near, wide_t constant);
    logic [NearW:0] low;
    wide_t upper, upper_plus, upper_minus;
    low = {1'b0, near} + {1'b0, constant[NearW-1:0]};
    upper = constant >>> NearW;
    upper_plus = upper + wide_t'(1);
    upper_minus = upper - wide_t'(1);
    if (low[NearW] && !near[NearW-1]) upper = upper_plus;
    else if (!low[NearW] && near[NearW-1]) upper = upper_minus;
    return (upper <<< NearW) | wide_t'(low[NearW-1:0]);
  endfunction

  near_t decided_point_q;  // last decided point in that word
  edge_pos_t edge_pos_q;  // last edge event of that word, counted from that word
  wide_t base_q;  // pending point from the start of that word
  wide_t point_now;  // pending point from the start of this word

  wide_t origin_now, clamp_now;

  always_comb begin
    if (ending_q == END_DECIDED || (from_word_q && (ending_q == END_EARLY || ending_q == END_LATE)))
      origin_now = add_near(decided_point_q, next_nominal_q);
    else if (ending_q == END_EDGE)
      origin_now = add_near(near_t'(signed'({edge_pos_q, 8'h00})), edge_point_q);
    else origin_now = base_q - word;
    unique case (ending_q)
      END_EARLY: clamp_now = -sjw;
      END_LATE:  clamp_now = sjw;
      default:   clamp_now = '0;
    endcase
    point_now = origin_now + clamp_now;
  end

  // NARROW UPDATE
  // A word with events takes its narrow values from the steps, a word without
  // from the wide point. The phase tables of the next word are the tables of
  // the final phase moved on by the bits since its origin.
  near_t decided_point;
  frac_t decided_frac;

  always_comb begin
    decided_frac = decided_phase.from_edge ? edge_fraction_q[decided_phase.steps] :
        state_fraction[decided_phase.steps];
    decided_point = {decided_value, decided_frac};

    near_frac_d = phase.from_edge ? edge_fraction_q[phase.steps] : state_fraction[phase.steps];
    for (int step = 0; step <= Steps; step++) begin
      state_carry_d[step] = phase.from_edge ? edge_carry_q[int'(phase.steps) + step] :
          state_carry[int'(phase.steps) + step];
      state_low_d[step] = phase.from_edge ? edge_low_q[int'(phase.steps) + step] :
          state_low[int'(phase.steps) + step];
      state_high_d[step] = phase.from_edge ? edge_high_q[int'(phase.steps) + step] :
          state_high[int'(phase.steps) + step];
    end

    quiet_point_d = saturate(point_now);
    quiet_early_d = saturate(point_now - sjw);
    quiet_late_d = saturate(point_now + sjw);
    quiet_low_d = saturate(point_now + held_low_q);
    quiet_high_d = saturate(point_now + held_high_q);
    quiet_window_d = ~ahead(quiet_point_d + int_t'(1));
    quiet_early_edges_d = ~ahead(quiet_low_d);
    quiet_late_edges_d = ahead(quiet_high_d + int_t'(1));

    run_d = (mode != MODE_HUNT);
    lock_d = (mode == MODE_LOCK);
    start_d = start;
    left_d = left;
    floor_d = floor_next;
    recessive_d = recessive;
    tail_hunt_d = open_tail ? hunt_edge_i & after : '0;
    tail_sync_d = open_tail ? sync_edge_i & after : '0;
    if (!valid_i) begin
      run_d = restart_i ? 1'b0 : run_q;
      lock_d = restart_i ? 1'b0 : lock_q;
      start_d = restart_i ? 1'b0 : start_q;
      left_d = restart_i ? '0 : left_q;
      floor_d = restart_i ? '0 : floor_q;
      recessive_d = restart_i ? '0 : recessive_q;
      tail_hunt_d = restart_i ? '0 : tail_hunt_q;
      tail_sync_d = restart_i ? '0 : tail_sync_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      lock_q <= 1'b0;
      start_q <= 1'b0;
      left_q <= '0;
      floor_q <= '0;
      recessive_q <= '0;
      tail_hunt_q <= '0;
      tail_sync_q <= '0;
    end else if (enable_i) begin
      run_q <= run_d;
      lock_q <= lock_d;
      start_q <= start_d;
      left_q <= left_d;
      floor_q <= floor_d;
      recessive_q <= recessive_d;
      tail_hunt_q <= tail_hunt_d;
      tail_sync_q <= tail_sync_d;
    end
  end

  // Bubbles hold the point and its narrow copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ending_q <= END_HELD;
      quiet_q <= 1'b1;
      from_word_q <= 1'b0;
      decided_point_q <= '0;
      edge_pos_q <= '0;
      base_q <= '0;
      event_point_q <= '0;
      event_early_q <= '0;
      event_late_q <= '0;
      event_low_q <= '0;
      event_high_q <= '0;
      quiet_point_q <= '0;
      quiet_early_q <= '0;
      quiet_late_q <= '0;
      quiet_low_q <= '0;
      quiet_high_q <= '0;
      event_window_q <= '0;
      event_early_edges_q <= '0;
      event_late_edges_q <= '0;
      quiet_window_q <= '0;
      quiet_early_edges_q <= '0;
      quiet_late_edges_q <= '0;
      near_frac_q <= '0;
      state_carry_q <= '0;
      state_low_q <= '0;
      state_high_q <= '0;
    end else if (enable_i && valid_i) begin
      ending_q <= ending;
      quiet_q <= (ending == END_HELD);
      from_word_q <= from_word;
      decided_point_q <= decided_point;
      edge_pos_q <= edge_pos;
      base_q <= point_now;
      event_point_q <= pending.value;
      event_early_q <= search.early.value;
      event_late_q <= search.late.value;
      event_low_q <= search.low;
      event_high_q <= search.high;
      quiet_point_q <= quiet_point_d;
      quiet_early_q <= quiet_early_d;
      quiet_late_q <= quiet_late_d;
      quiet_low_q <= quiet_low_d;
      quiet_high_q <= quiet_high_d;
      event_window_q <= search.window;
      event_early_edges_q <= search.early_edges;
      event_late_edges_q <= search.late_edges;
      quiet_window_q <= quiet_window_d;
      quiet_early_edges_q <= quiet_early_edges_d;
      quiet_late_edges_q <= quiet_late_edges_d;
      near_frac_q <= near_frac_d;
      state_carry_q <= state_carry_d;
      state_low_q <= state_low_d;
      state_high_q <= state_high_d;
    end
  end

  assign decision_o = valid_i ? decision : '0;

  // ASSERTIONS
  // A point realigned to an edge of the last word can only fall before this
  // word when that word used every lane, and then the floor of its last
  // decision reaches past its end.
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) full_q <= 1'b0;
    else if (enable_i && valid_i) full_q <= (lanes_used == ($clog2(DECISION_LANES + 1))'(DECISION_LANES));
  end

  `LVT_ASSERT(NcoPointInWord, enable_i && valid_i && !restart_i && point_before |-> full_q)
  `LVT_ASSERT(NcoWindowOrdered, enable_i && run_q && !lock_q |-> near_early <= near_late)

endmodule
