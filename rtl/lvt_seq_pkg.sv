// Types of the sequencer's slot controllers.
package lvt_seq_pkg;

  // Codes 4 to 7 are left for further self-test phases.
  typedef enum logic [2:0] {
    SLOT_IDLE   = 3'd0,
    SLOT_RESYNC = 3'd1,
    SLOT_RUN    = 3'd2,
    SLOT_TEST   = 3'd3
  } slot_state_e;

endpackage
