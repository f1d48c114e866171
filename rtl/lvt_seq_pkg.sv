// Types of the sequencer's slot controllers.
package lvt_seq_pkg;

  // Codes 3 to 7 are left for the self-test phases.
  typedef enum logic [2:0] {
    SLOT_IDLE   = 3'd0,
    SLOT_RESYNC = 3'd1,
    SLOT_RUN    = 3'd2
  } slot_state_e;

endpackage
