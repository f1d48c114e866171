// Positions, table entries and timing constants of the asynchronous bit-timing loop.
package lvt_bitrec_pkg;
  import lvt_pkg::*;

  // LOOP POSITIONS
  // Whole samples from the start of the word in the loop. Constants are
  // saturated to the range below, which keeps every sum of a position and a
  // constant inside the type and still decides every compare in the view.
  localparam int unsigned BposW = 8;
  localparam int signed SatHigh = 63;
  localparam int signed SatLow = -64;
  localparam int unsigned WideW = 36;
  localparam int unsigned PhaseSteps = 4;  // bit steps after a phase origin within a word
  localparam int unsigned IdleW = 32;

  typedef logic signed [BposW-1:0] bpos_t;
  typedef logic signed [WideW-1:0] wide_t;

  // Carry case of one bit, from the fraction of its start
  typedef struct packed {
    logic       next;   // next nominal sample point is one more sample away
    logic [1:0] start;  // next nominal bit start against this sample point, plus 1
    logic       frac;   // next nominal bit start has a fraction
  } bit_case_t;

  // Whole-sample constants of the loop and the tables
  typedef struct packed {
    bpos_t                          point;         // whole samples of the sample point
    bpos_t [1:0]                    nominal;       // next sample point, by carry
    bpos_t [1:0]                    early;         // the same moved by -SJW
    bpos_t [1:0]                    late;          // the same moved by +SJW
    bpos_t [3:0]                    low;           // first edge that is not early
    bpos_t [2:0]                    high;          // last edge that is not late
    logic [FracW-1:0]               period_frac;
    logic [FracW-1:0]               point_frac;
    bit_case_t [PhaseSteps-1:0]     edge_case;     // bits after an edge
    logic [PhaseSteps-1:0][FracW-1:0] edge_frac;
    logic [3:0]                     frame_bits;
  } timing_t;

  // Wide constants of the word-granular count, each already one word on
  typedef struct packed {
    wide_t [PhaseSteps-1:0] step;     // m periods
    wide_t [6:0]            clamp;    // -3 to +3 SJW
    wide_t                  nominal;  // from a bit start to the next sample point
    wide_t                  early;
    wide_t                  late;
    wide_t                  low;
    wide_t                  high;
    wide_t                  point;    // from a bit start to its sample point
    wide_t                  resume;   // from a bit start to the hunt anchor after a false start
  } span_t;

  // Sample points of a far state in the next word, saturated
  typedef struct packed {
    bpos_t nominal;
    bpos_t early;
    bpos_t late;
    bpos_t low;
    bpos_t high;
    bpos_t point;
    bpos_t resume;
  } far_t;

  // First marked position at or after a view index
  typedef struct packed {
    logic       found;
    logic [5:0] index;
    logic       hard;   // CAN hard sync allowed at that edge
    logic       value;  // level at its sample point
  } hit_t;

  // One step from the last decision: the first resync edge after it and the
  // decision that an edge there would give
  typedef struct packed {
    logic  found;
    bpos_t edge_pos;   // the view end when none is found
    logic  hard;
    bpos_t point;      // sample point realigned to the edge
    bpos_t decision;   // the same after the floor
    logic  value;
  } search_entry_t;

  typedef enum logic [1:0] {
    HUNT_NONE,
    HUNT_FOUND,  // start decision inside the view
    HUNT_LATER   // start decision beyond the view
  } hunt_kind_e;

  typedef struct packed {
    hunt_kind_e kind;
    bpos_t      edge_pos;
    bpos_t      point;
    bpos_t      decision;
    bpos_t      resume;    // hunt anchor if the start decision reads recessive
  } hunt_entry_t;

  typedef enum logic [1:0] {
    MODE_HUNT_WORD,  // hunt from the start of the word, no floor
    MODE_HUNT,       // hunt after the last decision, with its floor
    MODE_SEARCH,     // resync window open after the last decision
    MODE_LOCK        // next decision known
  } nco_mode_e;

  // Origin of the latest bit start, for the word-granular count
  typedef struct packed {
    logic        from_edge;
    bpos_t       edge_pos;
    logic [1:0]  steps;     // periods since the origin
    logic [2:0]  clamps;    // SJW moves since the origin, two's complement
  } origin_t;

  function automatic bpos_t saturate(wide_t value);
    if (value > wide_t'(SatHigh)) return bpos_t'(SatHigh);
    if (value < wide_t'(SatLow)) return bpos_t'(SatLow);
    return bpos_t'(value);
  endfunction

  function automatic bit_case_t case_of(logic [FracW-1:0] start, logic [FracW-1:0] period,
                                        logic [FracW-1:0] point);
    logic [FracW:0] start_point, start_period;
    logic [1:0] both;
    bit_case_t result;
    start_point = {1'b0, start} + {1'b0, point};
    start_period = {1'b0, start} + {1'b0, period};
    both = 2'(({2'b00, start} + {2'b00, period} + {2'b00, point}) >> FracW);
    result.next = both != {1'b0, start_point[FracW]};
    result.start = 2'd1 + 2'(start_period[FracW]) - 2'(start_point[FracW]);
    result.frac = |start_period[FracW-1:0];
    return result;
  endfunction

endpackage
