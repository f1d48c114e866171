package lvt_model_pkg;

  import lvt_pkg::*;

  // BUILD AND RESULTS
  typedef struct {
    int unsigned num_channels;
    int unsigned spc;
    int unsigned num_slots;
    int unsigned num_states;
    int unsigned num_counters;
    int unsigned num_timers;
    int unsigned num_conditions;
    int unsigned decision_lanes;
  } lvt_build_t;

  typedef bit [15:0][15:0] lvt_word_t;  // [channel][sample], sample 0 oldest

  typedef struct {
    longint unsigned word_index;  // accepted word holding the deciding sample
    bit [47:0] timestamp;
    bit [2:0] state;
    bit [2:0] source;
    bit [5:0] field;
  } lvt_exp_record_t;

  // BIT RECOVERY OUTPUT
  typedef struct {
    longint sample;
    bit value;
    bit sof;
  } lvt_model_decision_t;

  typedef struct {
    longint sample;
    marker_kind_e   kind;
  } lvt_model_marker_t;

  // FIELD LOG ENTRY
  // Errors and marker events are one-bit instances of value 1 with
  // first_sample equal to last_sample.
  typedef struct {
    int unsigned slot;
    field_id_e field;
    int unsigned occurrence;
    bit [31:0] value;
    int unsigned width;
    bit error;
    longint first_sample;
    longint last_sample;
  } lvt_model_field_t;

  // CONDITION OUTPUT AT ONE SAMPLE
  typedef struct {
    bit any;
    bit fire[MaxConditions];
    int unsigned source[MaxConditions];
    int unsigned field[MaxConditions];
  } lvt_model_fire_t;

  // OUTCOME OF A CTRL WRITE
  typedef enum int unsigned {
    CTRL_NONE,
    CTRL_DISARM,
    CTRL_COMMIT,
    CTRL_REFUSED
  } lvt_ctrl_result_e;

  `include "lvt_model_cfg.sv"
  `include "lvt_model_front.sv"
  `include "lvt_model_bitrec.sv"
  `include "lvt_model_decoder.sv"
  `include "lvt_model_i2c.sv"
  `include "lvt_model_lin.sv"
  `include "lvt_model_can.sv"
  `include "lvt_model_comparator.sv"
  `include "lvt_model_slot.sv"
  `include "lvt_model_qualifier.sv"
  `include "lvt_model_condition.sv"
  `include "lvt_model_sequencer.sv"
  `include "lvt_model.sv"
  `include "lvt_model_bist.sv"

endpackage
