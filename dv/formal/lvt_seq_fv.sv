// Formal harness of lvt_seq.
module lvt_seq_fv
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 1,
    parameter int unsigned SPC = 4,
    parameter int unsigned NUM_STATES = 2,
    parameter int unsigned NUM_COUNTERS = 1,
    parameter int unsigned NUM_TIMERS = 1,
    parameter int unsigned NUM_CONDITIONS = 2,
    parameter int unsigned MAX_LENGTH = 3 * SPC,  // timer and holdoff lengths
    parameter int unsigned MAX_COUNT = 3  // counter limits and holdoff events
) (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input logic                                                            commit_i,
    input logic                                                            disarm_i,
    input logic         [        EpochW-1:0]                               epoch_i,
    input logic                                                            single_shot_i,
    input branch_cfg_t  [    NUM_STATES-1:0][NumBranches-1:0]              branch_cfg_i,
    input counter_cfg_t [  NUM_COUNTERS-1:0]                               counter_cfg_i,
    input timer_cfg_t   [    NUM_TIMERS-1:0]                               timer_cfg_i,
    input holdoff_cfg_t                                                    holdoff_cfg_i,
    input slot_cfg_t    [     NUM_SLOTS-1:0]                               slot_cfg_i,
    input cond_cfg_t    [NUM_CONDITIONS-1:0]                               cond_cfg_i,
    input word_tag_t                                                       tag_i,
    input logic         [NUM_CONDITIONS-1:0][        SPC-1:0]              fire_i,
    input logic         [NUM_CONDITIONS-1:0][        SPC-1:0][SourceW-1:0] source_i,
    input field_id_e    [NUM_CONDITIONS-1:0][        SPC-1:0]              field_i,
    input word_tag_t                                                       line_tag_i
);

  word_tag_t                  tag;
  logic                       trigger;
  logic       [     PosW-1:0] trig_pos;
  logic       [   StateW-1:0] trig_state;
  logic       [  SourceW-1:0] trig_source;
  field_id_e                  trig_field;
  logic                       rearm;
  logic       [     PosW-1:0] rearm_pos;
  arm_state_e                 arm_state;
  logic       [   StateW-1:0] state;
  logic                       overrun;
  logic                       step_overrun;
  logic       [NUM_SLOTS-1:0] slot_enable;
  logic       [NUM_SLOTS-1:0] slot_restart;
  logic       [NUM_SLOTS-1:0] slot_run;

  // INPUT RULES
  // Reset in the first clock and no self-test session. The active configuration is legal
  // under the commit ranges and changes only in the clock after a commit, when the epoch steps
  // by one.
  // Lengths and counts are cut to a few values to keep the proof small. Words arrive in order
  // and carry the current or the previous epoch, and once a word of the current epoch has
  // reached the sequencer no older word follows it. Two commits in flight are not covered.
  logic                       started_q = 1'b0;
  logic                       commit_q;
  logic                       current_seen_q;
  logic       [   EpochW-1:0] epoch_q;
  logic [$bits(
branch_cfg_i
)+$bits(
counter_cfg_i
)+$bits(
timer_cfg_i
)+$bits(
holdoff_cfg_i
)
      +$bits(
slot_cfg_i
)+$bits(
cond_cfg_i
)+1+EpochW-1:0]
      config_now, config_q;

  assign config_now = {
    branch_cfg_i,
    counter_cfg_i,
    timer_cfg_i,
    holdoff_cfg_i,
    slot_cfg_i,
    cond_cfg_i,
    single_shot_i,
    epoch_i
  };

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    commit_q  <= commit_i;
    config_q  <= config_now;
    epoch_q   <= epoch_i;
    if (commit_q || !started_q) current_seen_q <= 1'b0;
    else if (tag_i.valid && tag_i.epoch == epoch_i) current_seen_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && !commit_q) assume (config_now == config_q);
    if (started_q && commit_q) assume (epoch_i == epoch_q + EpochW'(1));
    if (!started_q || current_seen_q) assume (!tag_i.valid || tag_i.epoch == epoch_i);
    assume (!tag_i.valid || tag_i.epoch == epoch_i || tag_i.epoch == epoch_i - EpochW'(1));
    if (started_q && commit_q) assume (!tag_i.valid || tag_i.epoch == epoch_q);
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int b = 0; b < NumBranches; b++) begin
        assume (branch_cfg_i[s][b].kind != 2'd3);
        assume (branch_cfg_i[s][b].window != 2'd3);
        assume (branch_cfg_i[s][b].action != 2'd3);
        assume (32'(branch_cfg_i[s][b].target) < NUM_STATES);
        if (branch_cfg_i[s][b].kind == BR_COND)
          assume (32'(branch_cfg_i[s][b].index) < NUM_CONDITIONS);
        if (branch_cfg_i[s][b].kind == BR_COUNTER)
          assume (32'(branch_cfg_i[s][b].index) < NUM_COUNTERS);
        if (branch_cfg_i[s][b].kind == BR_TIMEOUT)
          assume (32'(branch_cfg_i[s][b].index) < NUM_TIMERS);
        if (branch_cfg_i[s][b].window != WIN_NONE)
          assume (32'(branch_cfg_i[s][b].window_timer) < NUM_TIMERS);
      end
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      assume (32'(counter_cfg_i[k].state) < NUM_STATES);
      assume (32'(counter_cfg_i[k].cond) < NUM_CONDITIONS);
      assume (counter_cfg_i[k].limit >= 1 && 32'(counter_cfg_i[k].limit) <= MAX_COUNT);
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      assume (32'(timer_cfg_i[t].state) < NUM_STATES);
      assume (64'(timer_cfg_i[t].length) >= SPC && 64'(timer_cfg_i[t].length) <= MAX_LENGTH);
    end
    assume (64'(holdoff_cfg_i.length) >= SPC && 64'(holdoff_cfg_i.length) <= MAX_LENGTH);
    assume (holdoff_cfg_i.events >= 1 && 32'(holdoff_cfg_i.events) <= MAX_COUNT);
    assume (32'(holdoff_cfg_i.cond) < NUM_CONDITIONS);
  end

  lvt_seq #(
      .NUM_SLOTS     (NUM_SLOTS),
      .SPC           (SPC),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_i      (commit_i),
      .disarm_i      (disarm_i),
      .epoch_i       (epoch_i),
      .single_shot_i (single_shot_i),
      .test_i        (1'b0),
      .branch_cfg_i  (branch_cfg_i),
      .counter_cfg_i (counter_cfg_i),
      .timer_cfg_i   (timer_cfg_i),
      .holdoff_cfg_i (holdoff_cfg_i),
      .slot_cfg_i    (slot_cfg_i),
      .cond_cfg_i    (cond_cfg_i),
      .tag_i         (tag_i),
      .fire_i        (fire_i),
      .source_i      (source_i),
      .field_i       (field_i),
      .line_tag_i    (line_tag_i),
      .tag_o         (tag),
      .trigger_o     (trigger),
      .trig_pos_o    (trig_pos),
      .trig_state_o  (trig_state),
      .trig_source_o (trig_source),
      .trig_field_o  (trig_field),
      .rearm_o       (rearm),
      .rearm_pos_o   (rearm_pos),
      .arm_state_o   (arm_state),
      .state_o       (state),
      .overrun_o     (overrun),
      .step_overrun_o(step_overrun),
      .slot_enable_o (slot_enable),
      .slot_restart_o(slot_restart),
      .slot_run_o    (slot_run)
  );

  lvt_seq_props #(
      .NUM_SLOTS     (NUM_SLOTS),
      .SPC           (SPC),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .commit_i     (commit_i),
      .disarm_i     (disarm_i),
      .epoch_i      (epoch_i),
      .single_shot_i(single_shot_i),
      .test_i       (1'b0),
      .holdoff_cfg_i(holdoff_cfg_i),
      .tag_i        (tag_i),
      .fire_i       (fire_i),
      .tag_o        (tag),
      .trigger_o    (trigger),
      .trig_pos_o   (trig_pos),
      .trig_state_o (trig_state),
      .rearm_o      (rearm),
      .rearm_pos_o  (rearm_pos),
      .arm_state_o  (arm_state),
      .state_o      (state)
  );

endmodule
