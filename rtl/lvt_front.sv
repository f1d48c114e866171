// Sample front end: input register, glitch filters, line crossbar and qualifiers.
module lvt_front
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned SPC          = 16,
    parameter int unsigned NUM_SLOTS    = 4
) (
    input  logic                                                 clk_i,
    // The assertions sample rst_ni in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      [ NUM_CHANNELS-1:0][     SPC-1:0]          sample_i,
    input  logic                                                 sample_valid_i,
    input  logic                                                 sample_ready_i,
    input  logic                                                 test_busy_i,     // port ignored
    input  logic                                                 test_word_i,     // self-test word
    input  logic      [       EpochW-1:0]                        epoch_i,
    input  logic      [ NUM_CHANNELS-1:0][ GlitchW-1:0]          glitch_i,
    input  slot_cfg_t [    NUM_SLOTS-1:0]                        slot_cfg_i,
    input  qual_cfg_t [NumQualifiers-1:0]                        qual_cfg_i,
    output word_tag_t                                            line_tag_o,      // cycle 4
    output logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_level_o,
    output logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_edge_o,
    output logic      [NumQualifiers-1:0]                        qual_valid_o,    // cycle 7
    output logic      [NumQualifiers-1:0][    PosW-1:0]          qual_pos_o
);

  `include "lvt_assert.svh"

  typedef logic [NUM_CHANNELS-1:0][SPC-1:0] word_t;

  // INPUT REGISTER (CYCLE 1)
  // A self-test word carries no samples. The slots and the tree take their
  // patterns from the self-test controller, so the last port word stays put.
  logic      port_accept;
  logic      accept;
  word_tag_t input_tag_q;
  logic      input_test_q;
  word_t     input_q;

  assign port_accept = sample_valid_i && sample_ready_i && !test_busy_i;
  assign accept      = port_accept || test_word_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_tag_q  <= '0;
      input_test_q <= 1'b0;
      input_q      <= '0;
    end else begin
      input_tag_q.valid <= accept;
      input_tag_q.epoch <= epoch_i;
      input_test_q      <= test_word_i;
      if (port_accept) begin
        input_q <= sample_i;
      end
    end
  end

  // HELD WORD (CYCLE 2)
  // The held word leaves only when the next accepted word reaches the input
  // register, because its last samples need that word's look-ahead. A
  // self-test word needs no look-ahead and leaves after one clock, so the
  // last word of a session or of a test period does not wait.
  word_tag_t held_tag_q;
  logic      held_test_q;
  word_t     held_q;
  logic      release_word;

  assign release_word = held_tag_q.valid && (input_tag_q.valid || held_test_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_tag_q  <= '0;
      held_test_q <= 1'b0;
      held_q      <= '0;
    end else if (input_tag_q.valid) begin
      held_tag_q  <= input_tag_q;
      held_test_q <= input_test_q;
      held_q      <= input_q;
    end else if (release_word) begin
      held_tag_q.valid <= 1'b0;
      held_test_q      <= 1'b0;
    end
  end

  // GLITCH FILTERS (CYCLE 3)
  // A bubble takes the epoch of the word that will come out next, so epoch
  // changes never run backwards at the lines.
  word_tag_t filt_tag_q;
  word_t     filt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_tag_q <= '0;
    end else begin
      filt_tag_q.valid <= release_word;
      filt_tag_q.epoch <= held_tag_q.valid ? held_tag_q.epoch : input_tag_q.epoch;
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    lvt_glitch #(
        .SPC(SPC)
    ) u_glitch (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (release_word),
        .word_i  (held_q[ch]),
        .next_i  (input_q[ch]),
        .length_i(glitch_i[ch]),
        .filt_o  (filt[ch])
    );
  end

  // CHANNEL EDGES
  // The last filtered sample of the word before is kept per channel, so the
  // history runs on through bubbles and commits.
  logic  [NUM_CHANNELS-1:0] history_q;
  word_t                    filt_edge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (release_word) begin
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        history_q[ch] <= filt[ch][SPC-1];
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      filt_edge[ch] = filt[ch] ^ {filt[ch][SPC-2:0], history_q[ch]};
    end
  end

  // LINE CROSSBAR (CYCLE 4)
  logic      [MaxChannels-1:0][     SPC-1:0]          level_pad;
  logic      [MaxChannels-1:0][     SPC-1:0]          edge_pad;
  logic      [  NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_level_d;
  logic      [  NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_edge_d;
  word_tag_t                                          line_tag_q;
  logic      [  NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_level_q;
  logic      [  NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_edge_q;

  always_comb begin
    level_pad = '0;
    edge_pad = '0;
    level_pad[NUM_CHANNELS-1:0] = filt;
    edge_pad[NUM_CHANNELS-1:0] = filt_edge;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int unsigned line = 0; line < NumLines; line++) begin
        line_level_d[slot][line] = level_pad[slot_cfg_i[slot].line_channel[line]] ^
            {SPC{slot_cfg_i[slot].line_invert[line]}};
        line_edge_d[slot][line] = edge_pad[slot_cfg_i[slot].line_channel[line]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_tag_q   <= '0;
      line_level_q <= '0;
      line_edge_q  <= '0;
    end else begin
      line_tag_q <= filt_tag_q;
      if (filt_tag_q.valid) begin
        line_level_q <= line_level_d;
        line_edge_q  <= line_edge_d;
      end
    end
  end

  assign line_tag_o   = line_tag_q;
  assign line_level_o = line_level_q;
  assign line_edge_o  = line_edge_q;

  // QUALIFIERS (CYCLES 4 TO 7)
  for (genvar qual = 0; qual < NumQualifiers; qual++) begin : g_qual
    lvt_qualifier #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .SPC         (SPC)
    ) u_qualifier (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .cfg_i  (qual_cfg_i[qual]),
        .tag_i  (filt_tag_q),
        .level_i(filt),
        .edge_i (filt_edge),
        .valid_o(qual_valid_o[qual]),
        .pos_o  (qual_pos_o[qual])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checker state: a ring of accepted epochs read back in output order, and
  // the line tags delayed to the qualifier output cycle.
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingW = $clog2(RingDepth);

  logic [RingDepth-1:0][EpochW-1:0] ring_q;
  logic [      RingW:0]             accepted_q;
  logic [      RingW:0]             emitted_q;
  logic [      RingW:0]             in_flight;
  logic [          2:0]             word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q       <= '0;
      accepted_q   <= '0;
      emitted_q    <= '0;
      word_valid_q <= '0;
    end else begin
      if (accept) begin
        ring_q[accepted_q[RingW-1:0]] <= epoch_i;
        accepted_q <= accepted_q + 1'b1;
      end
      if (line_tag_q.valid) begin
        emitted_q <= emitted_q + 1'b1;
      end
      word_valid_q <= {word_valid_q[1:0], line_tag_q.valid};
    end
  end

  assign in_flight = accepted_q - emitted_q;

  `LVT_ASSERT(OutputNeedsAcceptedWord, line_tag_q.valid |-> in_flight != '0)
  `LVT_ASSERT(AtMostFourInFlight, in_flight <= 4)
  `LVT_ASSERT(TagsInOrder, line_tag_q.valid |-> line_tag_q.epoch == ring_q[emitted_q[RingW-1:0]])
  `LVT_ASSERT(ReleaseNeedsHeldWord, filt_tag_q.valid |-> $past(held_tag_q.valid))
  `LVT_ASSERT(TestWordOnlyBusy, test_word_i |-> test_busy_i)
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel_check
    `LVT_ASSERT(GlitchLengthLegal, 32'(glitch_i[ch]) <= SPC)
  end

  for (genvar qual = 0; qual < NumQualifiers; qual++) begin : g_qual_check
    `LVT_ASSERT(QualEventHasWord, qual_valid_o[qual] |-> word_valid_q[2])
  end
`endif

endmodule
