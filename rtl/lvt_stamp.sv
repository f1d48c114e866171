// Sample timestamp, trigger record register and trigger history.
module lvt_stamp
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              commit_i,
    input logic              disarm_i,
    input logic [EpochW-1:0] epoch_i,
    input logic              single_shot_i,
    input logic              test_i,         // word at the input is a self-test word

    // Sequencer result
    input word_tag_t               tag_i,
    input logic                    trigger_i,
    input logic      [   PosW-1:0] trig_pos_i,
    input logic      [ StateW-1:0] trig_state_i,
    input logic      [SourceW-1:0] trig_source_i,
    input field_id_e               trig_field_i,
    input logic                    rearm_i,
    input logic      [   PosW-1:0] rearm_pos_i,

    // Port
    output logic    trigger_o,
    output record_t record_o,

    // History
    output logic    [   31:0] trig_count_o,
    output record_t           last_record_o,
    output logic              last_valid_o,
    output logic    [TsW-1:0] rearm_ts_o,
    output logic              rearm_valid_o,
    output logic              single_trigger_o
);

  `include "lvt_assert.svh"

  // WORD TIMESTAMP
  logic [TsW-1:0] word_ts_d;
  logic [TsW-1:0] word_ts_q;

  // Self-test words take no sample time.
  assign word_ts_d = (tag_i.valid && !test_i) ? word_ts_q + TsW'(SPC) : word_ts_q;

  // ACCEPTANCE
  // The word at the input still carries the old epoch in the clock of a
  // commit or disarm, so the flush drops its re-arm together with its record.
  logic current;
  logic flush;
  logic accept_trigger;
  logic accept_rearm;

  assign current        = tag_i.valid && tag_i.epoch == epoch_i && !test_i;
  assign flush          = commit_i || disarm_i;
  assign accept_trigger = trigger_i && current && !flush;
  assign accept_rearm   = rearm_i && current && !flush;

  // RECORD
  record_t           record_d;
  record_t           record_q;
  logic              trigger_q;
  logic              single_q;
  logic    [   31:0] count_q;
  logic              last_valid_q;
  logic    [TsW-1:0] rearm_ts_q;
  logic              rearm_valid_q;

  always_comb begin
    record_d.timestamp = word_ts_q + TsW'(trig_pos_i);
    record_d.state     = trig_state_i;
    record_d.source    = trig_source_i;
    record_d.field     = trig_field_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_ts_q     <= '0;
      record_q      <= '{timestamp: '0, state: '0, source: '0, field: FIELD_NONE};
      trigger_q     <= 1'b0;
      single_q      <= 1'b0;
      count_q       <= '0;
      last_valid_q  <= 1'b0;
      rearm_ts_q    <= '0;
      rearm_valid_q <= 1'b0;
    end else begin
      word_ts_q <= word_ts_d;
      trigger_q <= accept_trigger;
      single_q  <= accept_trigger && single_shot_i;
      if (accept_trigger) begin
        record_q     <= record_d;
        count_q      <= count_q + 32'd1;
        last_valid_q <= 1'b1;
      end
      if (accept_rearm) begin
        rearm_ts_q    <= word_ts_q + TsW'(rearm_pos_i);
        rearm_valid_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign trigger_o        = trigger_q;
  assign record_o         = record_q;
  assign trig_count_o     = count_q;
  assign last_record_o    = record_q;
  assign last_valid_o     = last_valid_q;
  assign rearm_ts_o       = rearm_ts_q;
  assign rearm_valid_o    = rearm_valid_q;
  assign single_trigger_o = single_q;

  // ASSERTIONS
  `LVT_ASSERT(a_trigger_has_word, trigger_i |-> tag_i.valid)
  `LVT_ASSERT(a_trigger_pos_in_word, trigger_i |-> 32'(trig_pos_i) < SPC)
  `LVT_ASSERT(a_rearm_pos_in_word, rearm_i |-> 32'(rearm_pos_i) < SPC)
  `LVT_ASSERT(a_no_trigger_after_disarm, disarm_i |=> !trigger_o)
  `LVT_ASSERT(a_no_rearm_after_flush, flush |=> $stable(rearm_ts_o) && $stable(rearm_valid_o))
  `LVT_ASSERT(a_record_holds, !trigger_o |-> record_o == $past(record_o))
  `LVT_ASSERT(a_single_with_trigger, single_trigger_o |-> trigger_o)
  `LVT_ASSERT(a_test_word_quiet, test_i |=> !trigger_o && $stable(trig_count_o) && $stable
                                 (rearm_ts_o) && $stable(word_ts_q))

endmodule
