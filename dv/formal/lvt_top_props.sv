// End-to-end latency and timestamp of every trigger record at the ports of lvt_top.
module lvt_top_props
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input logic    clk_i,
    input logic    rst_ni,          // internal reset, after the synchronizer
    input logic    sample_valid_i,
    input logic    sample_ready_o,
    input logic    test_busy_i,     // self-test session owns the sample input
    input logic    trigger_o,
    input record_t record_o
);

  // A record leaves 11 clocks after the word that follows its deciding word is accepted, so
  // 11 clocks back a word was accepted and the deciding word is the one accepted before it.
  localparam int unsigned Delay = 11;
  localparam int unsigned SpcBits = $clog2(SPC);

  logic                      accepted;
  logic [  TsW-1:0]          words_q;  // words accepted since reset
  logic [Delay-1:0]          accepted_q;
  logic [Delay-1:0][TsW-1:0] words_history_q;
  logic                      latency_ok;
  logic                      word_ok;

  assign accepted = sample_valid_i && sample_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      accepted_q <= '0;
      words_history_q <= '0;
    end else begin
      if (accepted) words_q <= words_q + TsW'(1);
      accepted_q <= {accepted_q[Delay-2:0], accepted};
      words_history_q <= {words_history_q[Delay-2:0], words_q};
    end
  end

  assign latency_ok = accepted_q[Delay-1];
  assign word_ok = record_o.timestamp[TsW-1:SpcBits]
      == (TsW - SpcBits)'(words_history_q[Delay-1] - TsW'(1));

`ifndef FORMAL
  p_record_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger_o |-> latency_ok)
  else $error("%m: record not 11 clocks after the word following its deciding word");

  p_ready_low_in_session :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_busy_i |-> !sample_ready_o)
  else $error("%m: sample_ready_o high while a self-test session owns the sample input");

  p_record_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trigger_o |-> word_ok)
  else $error("%m: record timestamp %0d outside the deciding word", record_o.timestamp);
`endif

endmodule
