// Tree and sequencer of the large build, joined as in the top, for fault simulation.
module lvt_cov_tree_seq
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = 4,
    localparam int unsigned SPC = 16,
    localparam int unsigned DECISION_LANES = 3,
    localparam int unsigned NUM_STATES = 8,
    localparam int unsigned NUM_COUNTERS = 4,
    localparam int unsigned NUM_TIMERS = 2,
    localparam int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // TREE
    input cmp_cfg_t [NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_i,
    input cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_i,
    input word_tag_t tag_i,
    input fe_lane_t [NUM_SLOTS-1:0][DECISION_LANES-1:0] fe_lane_i,
    input fe_marker_t [NUM_SLOTS-1:0][NumMarkers-1:0] fe_marker_i,
    input logic [NumQualifiers-1:0] qual_valid_i,
    input logic [NumQualifiers-1:0][PosW-1:0] qual_pos_i,
    output word_tag_t tree_tag_o,
    output logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_o,
    output logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_o,
    output field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_o,
    output logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event_o,
    output logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level_o,

    // SEQUENCER
    input logic commit_i,
    input logic disarm_i,
    input logic [EpochW-1:0] epoch_i,
    input logic single_shot_i,
    input logic test_i,
    input branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_i,
    input counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i,
    input timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i,
    input holdoff_cfg_t holdoff_cfg_i,
    input slot_cfg_t [NUM_SLOTS-1:0] slot_cfg_i,
    input word_tag_t line_tag_i,
    output word_tag_t tag_o,
    output logic trigger_o,
    output logic [PosW-1:0] trig_pos_o,
    output logic [StateW-1:0] trig_state_o,
    output logic [SourceW-1:0] trig_source_o,
    output field_id_e trig_field_o,
    output logic rearm_o,
    output logic [PosW-1:0] rearm_pos_o,
    output arm_state_e arm_state_o,
    output logic [StateW-1:0] state_o,
    output logic overrun_o,
    output logic step_overrun_o,
    output logic [NUM_SLOTS-1:0] slot_run_o,

    // RECORD MISR INPUT
    output logic [RecMisrW-1:0] record_term_o,
    output logic record_step_o
);

  localparam int unsigned SlotDelay = 3;  // bitrec input, cycle 4, to the tree, cycle 7


  word_tag_t tree_tag;
  logic [RecMisrW-1:0] test_obs;
  logic [NUM_CONDITIONS-1:0][SPC-1:0] fire;
  logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source;
  field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field;
  logic [NUM_SLOTS-1:0] slot_enable;
  logic [NUM_SLOTS-1:0] slot_restart;
  logic [SlotDelay-1:0][NUM_SLOTS-1:0] slot_enable_q;
  logic [SlotDelay-1:0][NUM_SLOTS-1:0] slot_restart_q;

  // SLOT CONTROL DELAY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_enable_q  <= '0;
      slot_restart_q <= '0;
    end else begin
      slot_enable_q  <= {slot_enable_q[SlotDelay-2:0], slot_enable};
      slot_restart_q <= {slot_restart_q[SlotDelay-2:0], slot_restart};
    end
  end

  lvt_tree #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_tree (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_enable_i(slot_enable_q[SlotDelay-1]),
      .slot_restart_i(slot_restart_q[SlotDelay-1]),
      .cmp_cfg_i(cmp_cfg_i),
      .cond_cfg_i(cond_cfg_i),
      .tag_i(tag_i),
      .fe_lane_i(fe_lane_i),
      .fe_marker_i(fe_marker_i),
      .qual_valid_i(qual_valid_i),
      .qual_pos_i(qual_pos_i),
      .tag_o(tree_tag),
      .fire_o(fire),
      .source_o(source),
      .field_o(field),
      .cmp_event_o(cmp_event_o),
      .cmp_level_o(cmp_level_o)
  );

  lvt_seq #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPC(SPC),
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .commit_i(commit_i),
      .disarm_i(disarm_i),
      .epoch_i(epoch_i),
      .single_shot_i(single_shot_i),
      .test_i(test_i),
      .branch_cfg_i(branch_cfg_i),
      .counter_cfg_i(counter_cfg_i),
      .timer_cfg_i(timer_cfg_i),
      .holdoff_cfg_i(holdoff_cfg_i),
      .slot_cfg_i(slot_cfg_i),
      .cond_cfg_i(cond_cfg_i),
      .tag_i(tree_tag),
      .fire_i(fire),
      .source_i(source),
      .field_i(field),
      .line_tag_i(line_tag_i),
      .tag_o(tag_o),
      .trigger_o(trigger_o),
      .trig_pos_o(trig_pos_o),
      .trig_state_o(trig_state_o),
      .trig_source_o(trig_source_o),
      .trig_field_o(trig_field_o),
      .rearm_o(rearm_o),
      .rearm_pos_o(rearm_pos_o),
      .arm_state_o(arm_state_o),
      .state_o(state_o),
      .overrun_o(overrun_o),
      .step_overrun_o(step_overrun_o),
      .slot_enable_o(slot_enable),
      .slot_restart_o(slot_restart),
      .slot_run_o(slot_run_o),
      .test_obs_o(test_obs)
  );

  // RECORD MISR INPUT
  // The step follows the tree input tag, outside both units, as the controller's word
  // count does in the block.
  localparam int unsigned RecordDelay = 4;  // tree input, cycle 7, to the sequencer outputs

  logic [RecordDelay-1:0] record_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_word_q <= '0;
    end else begin
      record_word_q <= {record_word_q[RecordDelay-2:0], tag_i.valid};
    end
  end

  lvt_bist_record #(
      .SPC(SPC),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_record (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .take_i(record_word_q[RecordDelay-1]),
      .cmp_event_i(cmp_event_o),
      .cmp_level_i(cmp_level_o),
      .fire_i(fire),
      .source_i(source),
      .field_i(field),
      .arm_state_i(arm_state_o),
      .state_i(state_o),
      .trigger_i(trigger_o),
      .trig_pos_i(trig_pos_o),
      .trig_state_i(trig_state_o),
      .trig_source_i(trig_source_o),
      .trig_field_i(trig_field_o),
      .rearm_i(rearm_o),
      .rearm_pos_i(rearm_pos_o),
      .step_overrun_i(step_overrun_o),
      .obs_i(test_obs),
      .term_o(record_term_o),
      .step_o(record_step_o)
  );

  assign tree_tag_o = tree_tag;
  assign fire_o = fire;
  assign source_o = source;
  assign field_o = field;

endmodule
