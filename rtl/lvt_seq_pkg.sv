// Types of the sequencer's slot controllers and of its local configuration copy.
package lvt_seq_pkg;

  // Codes 4 to 7 are left for further self-test phases.
  typedef enum logic [2:0] {
    SLOT_IDLE   = 3'd0,
    SLOT_RESYNC = 3'd1,
    SLOT_RUN    = 3'd2,
    SLOT_TEST   = 3'd3
  } slot_state_e;

  // Branch operands as one-hot selects, decoded into the local configuration copy
  typedef struct packed {
    logic [lvt_pkg::MaxConditions-1:0] cond;
    logic [lvt_pkg::MaxCounters-1:0]   counter;
    logic [lvt_pkg::MaxTimers-1:0]     timeout;
    logic                              no_window;
    logic [lvt_pkg::MaxTimers-1:0]     window_in;
    logic [lvt_pkg::MaxTimers-1:0]     window_after;
  } branch_sel_t;

endpackage
