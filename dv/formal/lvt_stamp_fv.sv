// Formal harness of lvt_stamp.
module lvt_stamp_fv
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    commit_i,
    input logic                    disarm_i,
    input logic      [ EpochW-1:0] epoch_i,
    input logic                    single_shot_i,
    input logic                    test_i,
    input word_tag_t               tag_i,
    input logic                    trigger_i,
    input logic      [   PosW-1:0] trig_pos_i,
    input logic      [ StateW-1:0] trig_state_i,
    input logic      [SourceW-1:0] trig_source_i,
    input field_id_e               trig_field_i,
    input logic                    rearm_i,
    input logic      [   PosW-1:0] rearm_pos_i
);

  logic              trigger;
  record_t           record;
  logic    [   31:0] trig_count;
  record_t           last_record;
  logic              last_valid;
  logic    [TsW-1:0] rearm_ts;
  logic              rearm_valid;
  logic              single_trigger;

  // INPUT RULES
  // Reset in the first clock, then the sequencer's output rules: a result sits on a valid word
  // and names a position inside it.
  logic              started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!trigger_i || tag_i.valid);
    assume (!rearm_i || tag_i.valid);
    assume (32'(trig_pos_i) < SPC);
    assume (32'(rearm_pos_i) < SPC);
  end

  lvt_stamp #(
      .SPC(SPC)
  ) u_stamp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit_i),
      .disarm_i        (disarm_i),
      .epoch_i         (epoch_i),
      .single_shot_i   (single_shot_i),
      .test_i          (test_i),
      .tag_i           (tag_i),
      .trigger_i       (trigger_i),
      .trig_pos_i      (trig_pos_i),
      .trig_state_i    (trig_state_i),
      .trig_source_i   (trig_source_i),
      .trig_field_i    (trig_field_i),
      .rearm_i         (rearm_i),
      .rearm_pos_i     (rearm_pos_i),
      .trigger_o       (trigger),
      .record_o        (record),
      .trig_count_o    (trig_count),
      .last_record_o   (last_record),
      .last_valid_o    (last_valid),
      .rearm_ts_o      (rearm_ts),
      .rearm_valid_o   (rearm_valid),
      .single_trigger_o(single_trigger)
  );

  lvt_stamp_props #(
      .SPC(SPC)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit_i),
      .disarm_i        (disarm_i),
      .epoch_i         (epoch_i),
      .single_shot_i   (single_shot_i),
      .test_i          (test_i),
      .tag_i           (tag_i),
      .trigger_i       (trigger_i),
      .trig_pos_i      (trig_pos_i),
      .trig_state_i    (trig_state_i),
      .trig_source_i   (trig_source_i),
      .trig_field_i    (trig_field_i),
      .rearm_i         (rearm_i),
      .rearm_pos_i     (rearm_pos_i),
      .trigger_o       (trigger),
      .record_o        (record),
      .trig_count_o    (trig_count),
      .last_record_o   (last_record),
      .last_valid_o    (last_valid),
      .rearm_ts_o      (rearm_ts),
      .rearm_valid_o   (rearm_valid),
      .single_trigger_o(single_trigger)
  );

endmodule
