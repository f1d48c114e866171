// Self-checking unit testbench of lvt_tree.
module tb_tree
  import lvt_pkg::*;
  import tree_tb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3,
    parameter int unsigned NUM_CONDITIONS = 8
);

  localparam int unsigned NS = NUM_SLOTS;
  localparam int unsigned NL = DECISION_LANES;
  localparam int unsigned NC = NUM_CONDITIONS;
  localparam int unsigned Latency = 2;

  typedef tree_word#(NS, SPC, NL) word_t;
  typedef tree_config#(NS, NC) config_t;
  typedef tree_result#(SPC, NC) result_t;
  typedef tree_model#(NS, SPC, NL, NC) model_t;
  typedef tree_gen#(NS, SPC, NL, NC) gen_t;
  typedef tree_stream#(NS, SPC, NL) stream_t;

  // DUT
  logic clk;
  logic rst_n;
  logic [NS-1:0] slot_enable;
  cmp_cfg_t [NS-1:0][NumComparators-1:0] cmp_cfg;
  cond_cfg_t [NC-1:0] cond_cfg;
  word_tag_t tag_in;
  fe_lane_t [NS-1:0][NL-1:0] fe_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] fe_marker;
  logic [NumQualifiers-1:0] qual_valid;
  logic [NumQualifiers-1:0][PosW-1:0] qual_pos;
  word_tag_t tag_out;
  logic [NC-1:0][SPC-1:0] fire;
  logic [NC-1:0][SPC-1:0][SourceW-1:0] source;
  field_id_e [NC-1:0][SPC-1:0] field;

  lvt_tree #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slot_enable_i(slot_enable),
      .cmp_cfg_i(cmp_cfg),
      .cond_cfg_i(cond_cfg),
      .tag_i(tag_in),
      .fe_lane_i(fe_lane),
      .fe_marker_i(fe_marker),
      .qual_valid_i(qual_valid),
      .qual_pos_i(qual_pos),
      .tag_o(tag_out),
      .fire_o(fire),
      .source_o(source),
      .field_o(field)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STATE
  model_t model;
  result_t pipe[Latency];
  int unsigned errors;
  int unsigned checked_words;
  int unsigned fires_seen;
  int unsigned word_index;

  // fires seen on valid words, by condition and sample time
  int unsigned fire_time[$];
  int unsigned fire_cond[$];
  int unsigned fire_source[$];
  int unsigned fire_field[$];
  int unsigned out_words;

  // DRIVER
  function automatic void drive(word_t w, config_t cfg, bit in_reset);
    tag_in.valid = w.valid;
    tag_in.epoch = w.epoch;
    slot_enable  = w.slot_enable;
    for (int unsigned s = 0; s < NS; s++) begin
      for (int unsigned k = 0; k < NL; k++) fe_lane[s][k] = w.lane[s][k];
      for (int unsigned m = 0; m < NumMarkers; m++) fe_marker[s][m] = w.marker[s][m];
      for (int unsigned c = 0; c < NumComparators; c++) cmp_cfg[s][c] = cfg.cmp[s][c];
    end
    for (int unsigned k = 0; k < NC; k++) cond_cfg[k] = cfg.cond[k];
    for (int unsigned q = 0; q < NumQualifiers; q++) begin
      qual_valid[q] = w.qual_valid[q];
      qual_pos[q]   = PosW'(w.qual_pos[q]);
    end
    rst_n = !in_reset;
  endfunction

  // TRACE
  // The words of the last few clocks are kept as text and printed with the first mismatch.
  string history[$];

  function automatic string describe(word_t w);
    string text;
    text = $sformatf("word %0d valid %0d epoch %0d enable %b", word_index, w.valid, w.epoch,
                     w.slot_enable);
    if (!w.valid) return text;
    for (int unsigned s = 0; s < NS; s++) begin
      for (int unsigned m = 0; m < NumMarkers; m++) begin
        fe_marker_t mk = w.marker[s][m];
        if (mk.valid) begin
          text = {
            text,
            $sformatf(
                "\n  s%0d marker pos %0d start %0d abort %0d id %0d",
                s,
                mk.pos,
                mk.frame_start,
                mk.abort,
                mk.field
            )
          };
        end
      end
      for (int unsigned k = 0; k < NL; k++) begin
        fe_lane_t ln = w.lane[s][k];
        if (ln.valid || ln.err_valid) begin
          text = {
            text,
            $sformatf(
                "\n  s%0d lane pos %0d bit %0d id %0d occ %0d val %0d w %0d/%0d f%0d l%0d msb %0d err %0d/%0d",
                s,
                ln.pos,
                ln.valid,
                ln.field,
                ln.occurrence,
                ln.value,
                ln.weight,
                ln.width_m1,
                ln.first,
                ln.last,
                ln.msb_first,
                ln.err_valid,
                ln.err_field
            )
          };
        end
      end
    end
    for (int unsigned q = 0; q < NumQualifiers; q++) begin
      if (w.qual_valid[q]) text = {text, $sformatf("\n  qual %0d pos %0d", q, w.qual_pos[q])};
    end
    return text;
  endfunction

  function automatic void dump(config_t cfg, int unsigned cond);
    foreach (history[i]) $display("%s", history[i]);
    $display("cond %0d: en %0d top_and %0d slots %b cmp %h and %b qual %b", cond,
             cfg.cond[cond].enable, cfg.cond[cond].top_and, cfg.cond[cond].slot_mask,
             cfg.cond[cond].cmp_mask, cfg.cond[cond].slot_and, cfg.cond[cond].qual_mask);
    foreach (cfg.cmp[s, c]) begin
      $display("cmp %0d.%0d: en %0d kind %0d id %0d any %0d occ %0d a %h b %h", s, c,
               cfg.cmp[s][c].enable, cfg.cmp[s][c].kind, cfg.cmp[s][c].field,
               cfg.cmp[s][c].occ_any, cfg.cmp[s][c].occurrence, cfg.cmp[s][c].a, cfg.cmp[s][c].b);
    end
  endfunction

  config_t current_cfg;
  bit dumped;

  // SCOREBOARD
  function automatic void check(result_t exp);
    if (tag_out.valid !== exp.valid || tag_out.epoch !== exp.epoch) begin
      errors++;
      if (errors < 20)
        $display(
            "MISMATCH word %0d: tag %0d/%0d, expected %0d/%0d",
            word_index,
            tag_out.valid,
            tag_out.epoch,
            exp.valid,
            exp.epoch
        );
    end
    for (int unsigned k = 0; k < NC; k++) begin
      for (int unsigned p = 0; p < SPC; p++) begin
        bit bad;
        bad = (fire[k][p] !== exp.fire[k][p]);
        if (!bad && exp.fire[k][p]) begin
          bad = (32'(source[k][p]) != exp.source[k][p]) || (32'(field[k][p]) != exp.field[k][p]);
        end
        if (bad) begin
          if (!dumped) dump(current_cfg, k);
          dumped = 1'b1;
          errors++;
          if (errors < 20) begin
            $display(
                "MISMATCH word %0d cond %0d pos %0d: fire %0d src %0d field %0d, expected %0d %0d %0d",
                word_index, k, p, fire[k][p], source[k][p], field[k][p], exp.fire[k][p],
                exp.source[k][p], exp.field[k][p]);
          end
        end
        if (fire[k][p] === 1'b1) begin
          fires_seen++;
          fire_time.push_back(out_words * SPC + p);
          fire_cond.push_back(k);
          fire_source.push_back(32'(source[k][p]));
          fire_field.push_back(32'(field[k][p]));
        end
      end
    end
    if (tag_out.valid === 1'b1) out_words++;
    checked_words++;
  endfunction

  // One clock: check the word that entered two clocks ago, then drive the next.
  task automatic cycle(word_t w, config_t cfg, bit in_reset);
    result_t res = new();
    @(negedge clk);
    check(pipe[Latency-1]);
    if (in_reset) begin
      model.reset();
      for (int unsigned i = 0; i < Latency; i++) pipe[i] = new();
    end else begin
      model.step(w, cfg, res);
    end
    for (int i = Latency - 1; i > 0; i--) pipe[i] = pipe[i-1];
    pipe[0] = res;
    drive(w, cfg, in_reset);
    current_cfg = cfg;
    history.push_back(describe(w));
    if (history.size() > 8) void'(history.pop_front());
    word_index++;
  endtask

  task automatic start(config_t cfg);
    word_t idle = new();
    idle.valid = 1'b0;
    model = new();
    for (int unsigned i = 0; i < Latency; i++) pipe[i] = new();
    drive(idle, cfg, 1'b1);
    repeat (3) @(negedge clk);
    fire_time.delete();
    fire_cond.delete();
    fire_source.delete();
    fire_field.delete();
    out_words = 0;
  endtask

  // DIRECTED HELPERS
  int unsigned hand_errors;

  function automatic cmp_cfg_t make_cmp(cmp_kind_e kind, field_id_e id, bit any, int unsigned occ,
                                        bit [31:0] a, bit [31:0] b);
    cmp_cfg_t cc = '0;
    cc.enable = 1'b1;
    cc.kind = kind;
    cc.field = id;
    cc.occ_any = any;
    cc.occurrence = OccW'(occ);
    cc.a = a;
    cc.b = b;
    return cc;
  endfunction

  task automatic run_stream(stream_t st, config_t cfg);
    word_t idle = new();
    idle.valid = 1'b0;
    start(cfg);
    st.pad(Latency + 1);
    foreach (st.words[i]) cycle(st.words[i], cfg, 1'b0);
    repeat (Latency) cycle(idle, cfg, 1'b0);
  endtask

  // Every fire of a listed condition must be in the hand list, and the list must be seen whole.
  function automatic void expect_fires(int unsigned cond, int unsigned times[$],
                                       int unsigned src[$], field_id_e ids[$]);
    int unsigned seen = 0;
    foreach (fire_cond[i]) begin
      bit listed = 1'b0;
      if (fire_cond[i] != cond) continue;
      seen++;
      foreach (times[j]) listed |= (times[j] == fire_time[i]);
      if (!listed) begin
        hand_errors++;
        $display("HAND cond %0d: unexpected fire at sample %0d", cond, fire_time[i]);
      end else begin
        foreach (times[j]) begin
          if (times[j] == fire_time[i] &&
              (fire_source[i] != src[j] || fire_field[i] != 32'(ids[j]))) begin
            hand_errors++;
            $display("HAND cond %0d sample %0d: source %0d field %0d, expected %0d %0d", cond,
                     fire_time[i], fire_source[i], fire_field[i], src[j], ids[j]);
          end
        end
      end
    end
    if (seen != times.size()) begin
      hand_errors++;
      $display("HAND cond %0d: %0d fires, expected %0d", cond, seen, times.size());
    end
  endfunction

  // DIRECTED CASES
  // Spacing 6 is the decision floor, so no word carries more lanes than the build has.
  localparam int unsigned Gap = 6;

  task automatic test_and_one_slot();
    config_t cfg = new();
    stream_t st = new();
    int unsigned t = 2;
    int unsigned hit;
    cfg.cmp[0][0] = make_cmp(CMP_MASK_EQ, SPI_WORD, 1'b0, 0, 32'h12, 32'hFF);
    cfg.cmp[0][1] = make_cmp(CMP_MASK_EQ, SPI_WORD, 1'b0, 1, 32'h34, 32'hFF);
    cfg.cond[0].enable = 1'b1;
    cfg.cond[0].slot_mask[0] = 1'b1;
    cfg.cond[0].cmp_mask[0] = 4'b0011;
    cfg.cond[0].slot_and[0] = 1'b1;

    // 0x12 then 0x34: fires at the last bit of word 1
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    t   = st.add_field(0, t, Gap, SPI_WORD, 0, 8, 1'b1, 32'h12, 8) + Gap;
    hit = st.add_field(0, t, Gap, SPI_WORD, 1, 8, 1'b1, 32'h34, 8);
    t   = hit + 3 * Gap;

    // 0x12 then 0x35: word 1 fails at its last bit
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    t = st.add_field(0, t + 1, Gap, SPI_WORD, 0, 8, 1'b1, 32'h12, 8) + Gap;
    t = st.add_field(0, t, Gap, SPI_WORD, 1, 8, 1'b1, 32'h35, 8) + 3 * Gap;

    // 0x13 then 0x34: the frame start cleared word 0's level
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    t = st.add_field(0, t + 1, Gap, SPI_WORD, 0, 8, 1'b1, 32'h13, 8) + Gap;
    void'(st.add_field(0, t, Gap, SPI_WORD, 1, 8, 1'b1, 32'h34, 8));

    run_stream(st, cfg);
    expect_fires(0, '{hit}, '{0}, '{SPI_WORD});
  endtask

  task automatic test_and_two_slots();
    config_t cfg = new();
    stream_t st = new();
    int unsigned hit;
    int unsigned t;
    cfg.cmp[0][0] = make_cmp(CMP_MASK_EQ, SPI_WORD, 1'b0, 0, 32'h12, 32'hFF);
    cfg.cmp[1][2] = make_cmp(CMP_MASK_EQ, UART_DATA, 1'b0, 1, 32'h34, 32'hFF);
    cfg.cond[1].enable = 1'b1;
    cfg.cond[1].slot_mask = 4'b0011;
    cfg.cond[1].cmp_mask[0] = 4'b0001;
    cfg.cond[1].cmp_mask[1] = 4'b0100;
    cfg.cond[1].top_and = 1'b1;

    // slot 0 byte 0 == 0x12, then slot 1 byte 1 == 0x34 (LSB first)
    st.add_marker(0, 1, 1'b1, 1'b0, FIELD_NONE);
    st.add_marker(1, 3, 1'b1, 1'b0, FIELD_NONE);
    void'(st.add_field(0, 2, Gap, SPI_WORD, 0, 8, 1'b1, 32'h12, 8));
    t   = st.add_field(1, 4, Gap, UART_DATA, 0, 8, 1'b0, 32'h34, 8) + Gap;
    hit = st.add_field(1, t, Gap, UART_DATA, 1, 8, 1'b0, 32'h34, 8);
    t   = hit + 2 * Gap;

    // a new slot 0 frame clears its level, so slot 1 alone does not fire
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    st.add_marker(1, t + 1, 1'b1, 1'b0, FIELD_NONE);
    t = st.add_field(1, t + 2, Gap, UART_DATA, 0, 8, 1'b0, 32'h00, 8) + Gap;
    void'(st.add_field(1, t, Gap, UART_DATA, 1, 8, 1'b0, 32'h34, 8));

    run_stream(st, cfg);
    expect_fires(1, '{hit}, '{1}, '{UART_DATA});
  endtask

  task automatic test_abort();
    config_t cfg = new();
    stream_t st = new();
    int unsigned t = 1;
    int unsigned early;
    int unsigned qual_hit;
    cfg.cmp[0][0] = make_cmp(CMP_MASK_EQ, SPI_WORD, 1'b1, 0, 32'h12, 32'hFF);
    cfg.cmp[0][1] = make_cmp(CMP_MASK_NE, SPI_WORD, 1'b1, 0, 32'h00, 32'h80);
    cfg.cond[0].enable = 1'b1;
    cfg.cond[0].slot_mask[0] = 1'b1;
    cfg.cond[0].cmp_mask[0] = 4'b0001;
    cfg.cond[1].enable = 1'b1;
    cfg.cond[1].slot_mask[0] = 1'b1;
    cfg.cond[1].cmp_mask[0] = 4'b0010;
    cfg.cond[2].enable = 1'b1;
    cfg.cond[2].slot_mask[0] = 1'b1;
    cfg.cond[2].cmp_mask[0] = 4'b0010;
    cfg.cond[2].qual_mask[0] = 1'b1;
    cfg.cond[2].top_and = 1'b1;

    // 0x12 aborted after five bits: no decision either way
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    t = st.add_field(0, t + 1, Gap, SPI_WORD, 0, 8, 1'b1, 32'h12, 5);
    st.add_marker(0, t + 2, 1'b0, 1'b1, SPI_CS_ABORT);
    t = t + 3 * Gap;

    // 0x92 decides NE at its first bit, qualifier inside the level, then the abort
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    early = t + 1;
    t = st.add_field(0, early, Gap, SPI_WORD, 0, 8, 1'b1, 32'h92, 4);
    qual_hit = t + 1;
    st.add_qual(0, qual_hit);
    st.add_marker(0, t + 2, 1'b0, 1'b1, SPI_CS_ABORT);
    st.add_qual(0, t + 2 + SPC);
    t = t + 2 * SPC;

    // abort at the position of the deciding bit comes first and drops the instance
    st.add_marker(0, t, 1'b1, 1'b0, FIELD_NONE);
    t = st.add_field(0, t + 1, Gap, SPI_WORD, 0, 8, 1'b1, 32'h12, 8);
    st.add_marker(0, t, 1'b0, 1'b1, BITRATE_ERR);

    run_stream(st, cfg);
    expect_fires(0, '{}, '{}, '{});
    expect_fires(1, '{early}, '{0}, '{SPI_WORD});
    expect_fires(2, '{qual_hit}, '{4}, '{QUAL0});
  endtask

  task automatic test_range_early();
    config_t cfg = new();
    stream_t st = new();
    int unsigned t = 0;
    int unsigned in_msb;
    int unsigned out_msb;
    int unsigned in_lsb;
    int unsigned late_msb;
    int unsigned out_late;
    cfg.cmp[0][0] = make_cmp(CMP_IN_RANGE, SPI_WORD, 1'b1, 0, 32'h80, 32'hFF);
    cfg.cmp[0][1] = make_cmp(CMP_OUT_RANGE, SPI_WORD, 1'b1, 0, 32'h80, 32'hFF);
    cfg.cmp[0][2] = make_cmp(CMP_IN_RANGE, SPI_WORD, 1'b1, 0, 32'h40, 32'h5F);
    for (int unsigned k = 0; k < 3; k++) begin
      cfg.cond[k].enable = 1'b1;
      cfg.cond[k].slot_mask[0] = 1'b1;
      cfg.cond[k].cmp_mask[0] = 4'(1 << k);
    end

    // 0xA5 MSB first: inside [0x80, 0xFF] from the first bit
    in_msb = t;
    t = st.add_field(0, t, Gap, SPI_WORD, 0, 8, 1'b1, 32'hA5, 8) + Gap;

    // 0x25 MSB first: below 0x80 from the first bit
    out_msb = t;
    t = st.add_field(0, t, Gap, SPI_WORD, 1, 8, 1'b1, 32'h25, 8) + Gap;

    // 0xA5 LSB first: decided at the last bit
    in_lsb = st.add_field(0, t, Gap, SPI_WORD, 2, 8, 1'b0, 32'hA5, 8);
    t = in_lsb + Gap;

    // 0x4C MSB first in [0x40, 0x5F]: known after bit 5 (weight 5)
    out_late = t;
    late_msb = t + 2 * Gap;
    void'(st.add_field(0, t, Gap, SPI_WORD, 3, 8, 1'b1, 32'h4C, 8));

    run_stream(st, cfg);
    expect_fires(0, '{in_msb, in_lsb}, '{0, 0}, '{SPI_WORD, SPI_WORD});
    expect_fires(1, '{out_msb, out_late}, '{0, 0}, '{SPI_WORD, SPI_WORD});
    expect_fires(2, '{late_msb}, '{0}, '{SPI_WORD});
  endtask

  // RANDOM
  task automatic test_random(int unsigned num_words);
    gen_t gen = new();
    config_t cfg = gen.make_config();
    int unsigned reset_at = $urandom_range(num_words / 4, num_words - 10);
    start(cfg);
    for (int unsigned i = 0; i < num_words; i++) begin
      word_t w;
      bit in_reset = (i >= reset_at) && (i < reset_at + 3);

      // New configuration as a commit makes it: a new epoch, with a bubble in
      // flight so that no old-epoch word meets the new condition settings.
      if (i % 1000 == 999 && !in_reset) begin
        word_t gap = new();
        gap.valid = 1'b0;
        gap.epoch = gen.epoch;
        gap.slot_enable = gen.slot_enable;
        cycle(gap, cfg, 1'b0);
        cfg = gen.make_config();
        gen.epoch = gen.epoch + 1'b1;
      end

      w = gen.make_word();
      if (in_reset) begin
        gen.epoch = '0;
        w.epoch   = '0;
      end
      cycle(w, cfg, in_reset);
    end
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    int unsigned num_words;
    config_t none = new();
    word_t idle = new();
    errors = 0;
    hand_errors = 0;
    checked_words = 0;
    fires_seen = 0;
    word_index = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", num_words)) num_words = 20000;
    void'($urandom(seed));
    model = new();
    drive(idle, none, 1'b1);

    case (test)
      "and_one_slot": test_and_one_slot();
      "and_two_slots": test_and_two_slots();
      "abort": test_abort();
      "range_early": test_range_early();
      "random": test_random(num_words);
      default: begin
        $display("unknown test %s", test);
        errors++;
      end
    endcase

    $display("tree %s seed %0d: %0d words, %0d fires, %0d mismatches, %0d hand errors", test, seed,
             checked_words, fires_seen, errors, hand_errors);
    if (errors == 0 && hand_errors == 0 && checked_words > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
