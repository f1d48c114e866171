// Properties of lvt_stamp at its ports, for the formal harness and for simulation.
module lvt_stamp_props
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16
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
    input logic      [   PosW-1:0] rearm_pos_i,
    input logic                    trigger_o,
    input record_t                 record_o,
    input logic      [       31:0] trig_count_o,
    input record_t                 last_record_o,
    input logic                    last_valid_o,
    input logic      [    TsW-1:0] rearm_ts_o,
    input logic                    rearm_valid_o,
    input logic                    single_trigger_o
);

  // REFERENCE
  // Sample time is counted here from the tags, apart from the unit's own counter.
  logic              current;
  logic              flush;
  logic              accept;
  logic              accept_rearm;
  logic    [TsW-1:0] words_q;
  logic    [TsW-1:0] word_ts;
  record_t           expect_d;
  record_t           expect_q;
  logic              expect_trigger_q;
  logic              expect_single_q;
  logic    [   31:0] expect_count_q;
  logic    [TsW-1:0] expect_rearm_ts_q;
  logic              expect_rearm_valid_q;
  logic              expect_last_valid_q;
  logic              started_q;

  // Flush and re-arm history, one clock back
  logic              flush_q;
  logic              paired_q;  // a trigger and a re-arm of one word
  logic    [TsW-1:0] last_rearm_ts_q;
  logic              last_rearm_valid_q;
  logic              rearm_held;

  assign current = tag_i.valid && (tag_i.epoch == epoch_i) && !test_i;
  assign flush = commit_i || disarm_i;
  assign accept = trigger_i && current && !flush;
  assign accept_rearm = rearm_i && current && !flush;
  assign word_ts = words_q * TsW'(SPC);
  assign rearm_held = rearm_ts_o == last_rearm_ts_q && rearm_valid_o == last_rearm_valid_q;

  always_comb begin
    expect_d.timestamp = word_ts + TsW'(trig_pos_i);
    expect_d.state     = trig_state_i;
    expect_d.source    = trig_source_i;
    expect_d.field     = trig_field_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      expect_q <= '{timestamp: '0, state: '0, source: '0, field: FIELD_NONE};
      expect_trigger_q <= 1'b0;
      expect_single_q <= 1'b0;
      expect_count_q <= '0;
      expect_rearm_ts_q <= '0;
      expect_rearm_valid_q <= 1'b0;
      expect_last_valid_q <= 1'b0;
      started_q <= 1'b0;
      flush_q <= 1'b0;
      paired_q <= 1'b0;
      last_rearm_ts_q <= '0;
      last_rearm_valid_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      flush_q <= flush;
      paired_q <= trigger_i && rearm_i;
      last_rearm_ts_q <= rearm_ts_o;
      last_rearm_valid_q <= rearm_valid_o;
      if (tag_i.valid && !test_i) words_q <= words_q + TsW'(1);
      expect_trigger_q <= accept;
      expect_single_q  <= accept && single_shot_i;
      if (accept) begin
        expect_q <= expect_d;
        expect_count_q <= expect_count_q + 32'd1;
        expect_last_valid_q <= 1'b1;
      end
      if (accept_rearm) begin
        expect_rearm_ts_q <= word_ts + TsW'(rearm_pos_i);
        expect_rearm_valid_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // FORMAL
  always_comb begin
    if (!rst_ni) assert (!trigger_o);
    if (started_q) begin
      assert (trigger_o == expect_trigger_q);
      assert (record_o == expect_q);
      assert (last_record_o == expect_q);
      assert (last_valid_o == expect_last_valid_q);
      assert (trig_count_o == expect_count_q);
      assert (single_trigger_o == expect_single_q);
      assert (rearm_valid_o == expect_rearm_valid_q);
      assert (rearm_ts_o == expect_rearm_ts_q);
    end
    if (started_q && flush_q) assert (rearm_held);
    if (started_q && paired_q) assert (trigger_o || rearm_held);
  end
`else
  // SIMULATION
  p_record_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> trigger_o && record_o == $past(
      expect_d
  ))
  else $error("%m: accepted trigger without its record one clock later");

  p_no_extra_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> !trigger_o)
  else $error("%m: record without an accepted trigger");

  p_record_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept |=> $stable(record_o))
  else $error("%m: record changed between triggers");

  p_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> trig_count_o == expect_count_q)
  else $error("%m: trigger count differs from the records");

  p_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> single_trigger_o == expect_single_q)
  else $error("%m: single-shot flag differs");

  p_rearm_ts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_rearm |=> rearm_valid_o && rearm_ts_o == $past(
      word_ts + TsW'(rearm_pos_i)
  ))
  else $error("%m: re-arm timestamp differs");

  p_rearm_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> rearm_held)
  else $error("%m: re-arm taken in the clock of a commit or disarm");

  p_rearm_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trigger_i && rearm_i |=> trigger_o || rearm_held)
  else $error("%m: re-arm taken from a word whose record was dropped");
`endif

endmodule
