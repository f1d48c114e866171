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
  cmp_obs_t [NS-1:0][NumComparators-1:0] cmp_state;

  // The slot controllers restart every slot at the first word of a new epoch,
  // so the testbench restarts the comparators at every epoch change.
  logic [EpochW-1:0] seen_epoch_q;
  logic [NS-1:0] slot_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_epoch_q <= '0;
    else seen_epoch_q <= tag_in.epoch;
  end

  assign slot_restart = {NS{tag_in.epoch != seen_epoch_q}};

  lvt_tree #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPC(SPC),
      .DECISION_LANES(DECISION_LANES),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slot_enable_i(slot_enable),
      .slot_restart_i(slot_restart),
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
      .field_o(field),
      .cmp_state_o(cmp_state)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // EXPECTATION RECORD
  class expectation;
    int unsigned cond;
    int unsigned times[$];
    int unsigned sources[$];
    field_id_e ids[$];
  endclass

  // TESTBENCH
  // The stimulus and checks are class methods, because Verilator inlines every
  // task of a module into its caller and the C++ compiler then spends most of
  // the build on one coroutine.
  class bench;

    // STATE
    model_t model;
    result_t pipe[Latency];
    int unsigned errors;
    int unsigned checked_words;
    int unsigned state_checks;
    int unsigned fires_seen;
    int unsigned word_index;

    // fires seen on valid words, by condition and sample time
    int unsigned fire_time[$];
    int unsigned fire_cond[$];
    int unsigned fire_source[$];
    int unsigned fire_field[$];
    int unsigned out_words;

    // DRIVER
    function void drive(word_t w, config_t cfg, bit in_reset);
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

    function string describe(word_t w);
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

    function void dump(config_t cfg, int unsigned cond);
      foreach (history[i]) $display("%s", history[i]);
      $display("cond %0d: en %0d top_and %0d slots %b cmp %h and %b qual %b", cond,
               cfg.cond[cond].enable, cfg.cond[cond].top_and, cfg.cond[cond].slot_mask,
               cfg.cond[cond].cmp_mask, cfg.cond[cond].slot_and, cfg.cond[cond].qual_mask);
      foreach (cfg.cmp[s, c]) begin
        $display("cmp %0d.%0d: en %0d kind %0d id %0d any %0d occ %0d fmt %0d a %h b %h", s, c,
                 cfg.cmp[s][c].enable, cfg.cmp[s][c].kind, cfg.cmp[s][c].field,
                 cfg.cmp[s][c].occ_any, cfg.cmp[s][c].occurrence, cfg.cmp[s][c].format,
                 cfg.cmp[s][c].a, cfg.cmp[s][c].b);
      end
    endfunction

    config_t current_cfg;
    bit dumped;

    // SCOREBOARD
    function void check(result_t exp);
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

    // The comparator state leaves one clock after its word, so it is compared with the
    // model before the model takes the next word. The format rules of CAN_ID and I2C_ADDR
    // are no part of the observed state, so a comparator that has selected either field
    // since its last restart is skipped.
    function void check_state(config_t cfg);
      for (int unsigned s = 0; s < NS; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          bit [7:0] want;
          if (model.format_seen[s][c]) continue;
          want = model.observed(s, c);
          state_checks++;
          if (cmp_state[s][c] !== want) begin
            if (!dumped) dump(cfg, 0);
            dumped = 1'b1;
            errors++;
            if (errors < 20) begin
              $display("MISMATCH word %0d cmp %0d.%0d: state %b, expected %b", word_index, s, c,
                       cmp_state[s][c], want);
            end
          end
        end
      end
    endfunction

    // One clock: check the word that entered two clocks ago, then drive the next.
    task cycle(word_t w, config_t cfg, bit in_reset);
      result_t res = new();
      @(negedge clk);
      check(pipe[Latency-1]);
      check_state(current_cfg);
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

    task start(config_t cfg);
      word_t idle = new();
      idle.valid = 1'b0;
      model = new();
      current_cfg = cfg;
      for (int unsigned i = 0; i < Latency; i++) pipe[i] = new();
      drive(idle, cfg, 1'b1);
      repeat (3) @(negedge clk);

      // one idle clock out of reset loads the configuration flops
      drive(idle, cfg, 1'b0);
      @(negedge clk);
      fire_time.delete();
      fire_cond.delete();
      fire_source.delete();
      fire_field.delete();
      out_words = 0;
    endtask

    // DIRECTED HELPERS
    int unsigned hand_errors;

    function cmp_cfg_t make_cmp(cmp_kind_e kind, field_id_e id, bit any, int unsigned occ,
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

    // STEPS
    // Tests only queue their words, and one loop plays them, so the clocked code
    // is compiled once.
    word_t step_word[$];
    config_t step_cfg[$];
    bit step_reset[$];

    function void push(word_t w, config_t cfg, bit in_reset);
      step_word.push_back(w);
      step_cfg.push_back(cfg);
      step_reset.push_back(in_reset);
    endfunction

    function void queue_stream(stream_t st, config_t cfg);
      word_t idle = new();
      idle.valid = 1'b0;
      st.pad(Latency + 1);
      foreach (st.words[i]) push(st.words[i], cfg, 1'b0);
      repeat (Latency) push(idle, cfg, 1'b0);
    endfunction

    task play();
      if (step_word.size() == 0) return;
      start(step_cfg[0]);
      foreach (step_word[i]) cycle(step_word[i], step_cfg[i], step_reset[i]);
    endtask

    // EXPECTED FIRES
    expectation expected[$];

    function void expect_later(int unsigned cond, int unsigned times[$], int unsigned src[$],
                               field_id_e ids[$]);
      expectation e = new();
      e.cond = cond;
      e.times = times;
      e.sources = src;
      e.ids = ids;
      expected.push_back(e);
    endfunction

    // Every fire of a listed condition must be in the hand list, and the list must be seen whole.
    function void expect_fires(int unsigned cond, int unsigned times[$], int unsigned src[$],
                               field_id_e ids[$]);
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

    function void test_and_one_slot();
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

      queue_stream(st, cfg);
      expect_later(0, '{hit}, '{0}, '{SPI_WORD});
    endfunction

    function void test_and_two_slots();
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

      queue_stream(st, cfg);
      expect_later(1, '{hit}, '{1}, '{UART_DATA});
    endfunction

    function void test_abort();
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

      queue_stream(st, cfg);
      expect_later(0, '{}, '{}, '{});
      expect_later(1, '{early}, '{0}, '{SPI_WORD});
      expect_later(2, '{qual_hit}, '{4}, '{QUAL0});
    endfunction

    function void test_range_early();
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

      queue_stream(st, cfg);
      expect_later(0, '{in_msb, in_lsb}, '{0, 0}, '{SPI_WORD, SPI_WORD});
      expect_later(1, '{out_msb, out_late}, '{0, 0}, '{SPI_WORD, SPI_WORD});
      expect_later(2, '{late_msb}, '{0}, '{SPI_WORD});
    endfunction

    // Places a CAN frame from its start of frame up to the bit after the
    // identifier fields. Returns the times of the IDE bit and of ID0.
    function void can_frame(stream_t st, int unsigned s, int unsigned t, bit [28:0] id,
                            bit extended, bit abort_early, output int unsigned ide_t,
                            output int unsigned id0_t);
      st.add_marker(s, t, 1'b1, 1'b0, FIELD_NONE);
      st.add_lane(s, t, CAN_SOF, 0, 1'b0, 0, 0, 1'b1, 1'b1);
      for (int unsigned i = 0; i < 11; i++) begin
        st.add_lane(s, t + (1 + i) * Gap, CAN_ID, 0, id[28-i], 28 - i, 28, i == 0, 1'b0);
      end
      ide_t = t + 13 * Gap;
      id0_t = ide_t;
      if (abort_early) begin
        st.add_marker(s, t + 12 * Gap, 1'b0, 1'b1, CAN_STUFF_ERR);
        return;
      end
      st.add_lane(s, ide_t, CAN_IDE, 0, extended, 0, 0, 1'b1, 1'b1);
      if (extended) begin
        for (int unsigned i = 0; i < 18; i++) begin
          id0_t = ide_t + (1 + i) * Gap;
          st.add_lane(s, id0_t, CAN_ID, 0, id[17-i], 17 - i, 28, 1'b0, i == 17);
        end
      end
      st.add_lane(s, id0_t + Gap, CAN_RTR, 0, 1'b0, 0, 0, 1'b1, 1'b1);
    endfunction

    function void one_leaf_conditions(config_t cfg, int unsigned s);
      for (int unsigned k = 0; k < NumComparators; k++) begin
        cfg.cond[k].enable = 1'b1;
        cfg.cond[k].slot_mask[s] = 1'b1;
        cfg.cond[k].cmp_mask[s] = 4'(1 << k);
      end
    endfunction

    function void test_can_format();
      config_t cfg = new();
      stream_t st = new();
      int unsigned t = 1;
      int unsigned ide[5];
      int unsigned id0[5];
      cfg.cmp[0][0] = make_cmp(CMP_MASK_EQ, CAN_ID, 1'b1, 0, 32'h123, 32'h7FF);
      cfg.cmp[0][1] = make_cmp(CMP_MASK_EQ, CAN_ID, 1'b1, 0, 32'h123_4567, 32'h1FFF_FFFF);
      cfg.cmp[0][1].format = 1'b1;
      cfg.cmp[0][2] = make_cmp(CMP_MASK_EQ, CAN_ID, 1'b1, 0, 32'h456, 32'h7FF);
      cfg.cmp[0][3] = make_cmp(CMP_IN_RANGE, CAN_ID, 1'b0, 0, 32'h0, 32'h1FFF_FFFF);
      cfg.cmp[0][3].format = 1'b1;
      one_leaf_conditions(cfg, 0);

      // standard 0x123: decided at ID18, reported at IDE
      can_frame(st, 0, t, 29'h123 << 18, 1'b0, 1'b0, ide[0], id0[0]);
      t = id0[0] + 4 * Gap;

      // extended 0x1234567: decided at ID0, and the range at its first bit waits for IDE
      can_frame(st, 0, t, 29'h123_4567, 1'b1, 1'b0, ide[1], id0[1]);
      t = id0[1] + 4 * Gap;

      // standard 0x123 cut by a stuff error before IDE
      can_frame(st, 0, t, 29'h123 << 18, 1'b0, 1'b1, ide[2], id0[2]);
      t = id0[2] + 4 * Gap;

      // extended with base 0x123 does not match the standard format
      can_frame(st, 0, t, (29'h123 << 18) | 29'h2_AAAA, 1'b1, 1'b0, ide[3], id0[3]);
      t = id0[3] + 4 * Gap;

      // standard 0x456
      can_frame(st, 0, t, 29'h456 << 18, 1'b0, 1'b0, ide[4], id0[4]);

      queue_stream(st, cfg);
      expect_later(0, '{ide[0]}, '{0}, '{CAN_ID});
      expect_later(1, '{id0[1]}, '{0}, '{CAN_ID});
      expect_later(2, '{ide[4]}, '{0}, '{CAN_ID});
      expect_later(3, '{ide[1], ide[3]}, '{0, 0}, '{CAN_ID, CAN_ID});
    endfunction

    // Standard identifiers on the bounds of range comparators, so the value
    // equals A or B in its 11 bits.
    function void test_can_range_bounds();
      config_t cfg = new();
      stream_t st = new();
      int unsigned t = 1;
      int unsigned ide[3];
      int unsigned id0[3];
      cfg.cmp[0][0] = make_cmp(CMP_IN_RANGE, CAN_ID, 1'b1, 0, 32'h100, 32'h123);
      cfg.cmp[0][1] = make_cmp(CMP_OUT_RANGE, CAN_ID, 1'b1, 0, 32'h000, 32'h122);
      cfg.cmp[0][2] = make_cmp(CMP_IN_RANGE, CAN_ID, 1'b1, 0, 32'h123, 32'h123);
      cfg.cmp[0][3] = make_cmp(CMP_OUT_RANGE, CAN_ID, 1'b1, 0, 32'h000, 32'h123);
      one_leaf_conditions(cfg, 0);

      can_frame(st, 0, t, 29'h123 << 18, 1'b0, 1'b0, ide[0], id0[0]);
      t = id0[0] + 4 * Gap;
      can_frame(st, 0, t, 29'h124 << 18, 1'b0, 1'b0, ide[1], id0[1]);
      t = id0[1] + 4 * Gap;
      can_frame(st, 0, t, 29'h100 << 18, 1'b0, 1'b0, ide[2], id0[2]);

      queue_stream(st, cfg);
      expect_later(0, '{ide[0], ide[2]}, '{0, 0}, '{CAN_ID, CAN_ID});
      expect_later(1, '{ide[0], ide[1]}, '{0, 0}, '{CAN_ID, CAN_ID});
      expect_later(2, '{ide[0]}, '{0}, '{CAN_ID});
      expect_later(3, '{ide[1]}, '{0}, '{CAN_ID});
    endfunction

    // Places an address of 7 bits (ten_bit 0) or 10 bits after a START or
    // repeated START at t. Returns the time after the last lane and the times of
    // the fifth address bit, A8 and A0. A count below 7 cuts the address there.
    function int unsigned i2c_address(stream_t st, int unsigned s, int unsigned t, bit restart,
                                      bit ten_bit, bit [9:0] address, bit read, int unsigned count,
                                      output int unsigned fifth_t, output int unsigned a8_t,
                                      output int unsigned a0_t);
      bit [4:0] prefix = 5'b11110;
      st.add_marker(s, t, 1'b1, 1'b0, restart ? I2C_RESTART : I2C_START);
      t = t + Gap;
      fifth_t = t + 4 * Gap;
      a8_t = 0;
      a0_t = 0;
      if (!ten_bit) begin
        for (int unsigned i = 0; i < count; i++) begin
          st.add_lane(s, t, I2C_ADDR, 0, address[6-i], 6 - i, 6, i == 0, i == 6);
          a0_t = t;
          t = t + Gap;
        end
        if (count < 7) return t;
      end else begin
        for (int unsigned i = 0; i < 5; i++) begin
          st.add_lane(s, t, I2C_ADDR, 0, prefix[4-i], 6 - i, 6, i == 0, 1'b0);
          t = t + Gap;
        end
        st.add_lane(s, t, I2C_ADDR, 0, address[9], 9, 9, 1'b0, 1'b0);
        t = t + Gap;
        a8_t = t;
        st.add_lane(s, t, I2C_ADDR, 0, address[8], 8, 9, 1'b0, 1'b0);
        t = t + Gap;
      end
      st.add_lane(s, t, I2C_RW, 0, read, 0, 0, 1'b1, 1'b1);
      st.add_lane(s, t + Gap, I2C_ACK, 0, 1'b0, 0, 0, 1'b1, 1'b1);
      t = t + 2 * Gap;
      if (ten_bit && !read) begin
        for (int unsigned i = 0; i < 8; i++) begin
          st.add_lane(s, t, I2C_ADDR, 0, address[7-i], 7 - i, 9, 1'b0, i == 7);
          a0_t = t;
          t = t + Gap;
        end
        st.add_lane(s, t, I2C_ACK, 1, 1'b0, 0, 0, 1'b1, 1'b1);
        t = t + Gap;
      end
      return t;
    endfunction

    function void test_i2c_format();
      config_t cfg = new();
      stream_t st = new();
      int unsigned s = NS - 1;
      int unsigned t = 1;
      int unsigned fifth[5];
      int unsigned a8[5];
      int unsigned a0[5];
      cfg.cmp[s][0] = make_cmp(CMP_MASK_EQ, I2C_ADDR, 1'b1, 0, 32'h50, 32'h7F);
      cfg.cmp[s][1] = make_cmp(CMP_MASK_EQ, I2C_ADDR, 1'b1, 0, 32'h2A5, 32'h3FF);
      cfg.cmp[s][1].format = 1'b1;
      cfg.cmp[s][2] = make_cmp(CMP_MASK_EQ, I2C_ADDR, 1'b0, 0, 32'h200, 32'h300);
      cfg.cmp[s][2].format = 1'b1;
      cfg.cmp[s][3] = make_cmp(CMP_MASK_EQ, I2C_ADDR, 1'b1, 0, 32'h0, 32'h0);
      one_leaf_conditions(cfg, s);

      // 7-bit 0x50 write
      t = i2c_address(st, s, t, 1'b0, 1'b0, 10'h50, 1'b0, 7, fifth[0], a8[0], a0[0]);
      st.add_marker(s, t + Gap, 1'b0, 1'b0, I2C_STOP);
      t = t + 3 * Gap;

      // 10-bit 0x2A5 write, then a repeated START and the 10-bit read header
      t = i2c_address(st, s, t, 1'b0, 1'b1, 10'h2A5, 1'b0, 7, fifth[1], a8[1], a0[1]) + Gap;
      t = i2c_address(st, s, t, 1'b1, 1'b1, 10'h2A5, 1'b1, 7, fifth[2], a8[2], a0[2]);
      void'(st.add_field(s, t, Gap, I2C_DATA, 0, 8, 1'b1, 32'h5A, 8));
      t = t + 9 * Gap;
      st.add_marker(s, t, 1'b0, 1'b0, I2C_STOP);
      t = t + 3 * Gap;

      // a repeated START after four bits of 0x50 drops the address, and the next one matches
      t = i2c_address(st, s, t, 1'b0, 1'b0, 10'h50, 1'b0, 4, fifth[3], a8[3], a0[3]);
      t = i2c_address(st, s, t, 1'b1, 1'b0, 10'h50, 1'b0, 7, fifth[4], a8[4], a0[4]);
      st.add_marker(s, t + Gap, 1'b0, 1'b0, I2C_STOP);

      queue_stream(st, cfg);
      expect_later(0, '{a0[0], a0[4]}, '{s, s}, '{I2C_ADDR, I2C_ADDR});
      expect_later(1, '{a0[1]}, '{s}, '{I2C_ADDR});
      expect_later(2, '{a8[1], a8[2]}, '{s, s}, '{I2C_ADDR, I2C_ADDR});
      expect_later(3, '{fifth[0], fifth[4]}, '{s, s}, '{I2C_ADDR, I2C_ADDR});
    endfunction

    // Two bytes of one field id in one frame, combined by AND, for each protocol
    function void test_multi_byte();
      config_t cfg = new();
      stream_t st = new();
      field_id_e ids[4] = '{CAN_DATA, LIN_DATA, SPI_WORD, I2C_DATA};
      bit msb[4] = '{1'b1, 1'b0, 1'b1, 1'b1};
      int unsigned hit[4];
      int unsigned t = 1;
      for (int unsigned p = 0; p < 4; p++) begin
        int unsigned s = p / 2;
        int unsigned c = 2 * (p % 2);
        cfg.cmp[s][c] = make_cmp(CMP_MASK_EQ, ids[p], 1'b0, 0, 32'h12, 32'hFF);
        cfg.cmp[s][c+1] = make_cmp(CMP_MASK_EQ, ids[p], 1'b0, 1, 32'h34, 32'hFF);
        cfg.cond[p].enable = 1'b1;
        cfg.cond[p].slot_mask[s] = 1'b1;
        cfg.cond[p].cmp_mask[s] = 4'(3 << c);
        cfg.cond[p].slot_and[s] = 1'b1;
      end

      for (int unsigned p = 0; p < 4; p++) begin
        int unsigned s = p / 2;
        // 0x12 then 0x35 does not fire, and 0x12 then 0x34 does
        for (int unsigned pass = 0; pass < 2; pass++) begin
          bit [31:0] second = pass == 0 ? 32'h35 : 32'h34;
          st.add_marker(s, t, 1'b1, 1'b0, ids[p] == I2C_DATA ? I2C_START : FIELD_NONE);
          t = t + Gap;
          if (ids[p] == I2C_DATA) begin
            t = st.add_field(s, t, Gap, I2C_ADDR, 0, 7, 1'b1, 32'h50, 7) + Gap;
            st.add_lane(s, t, I2C_RW, 0, 1'b0, 0, 0, 1'b1, 1'b1);
            st.add_lane(s, t + Gap, I2C_ACK, 0, 1'b0, 0, 0, 1'b1, 1'b1);
            t = t + 2 * Gap;
          end
          t = st.add_field(s, t, Gap, ids[p], 0, 8, msb[p], 32'h12, 8) + Gap;
          if (ids[p] == I2C_DATA) begin
            st.add_lane(s, t, I2C_ACK, 1, 1'b0, 0, 0, 1'b1, 1'b1);
            t = t + Gap;
          end
          t = st.add_field(s, t, Gap, ids[p], 1, 8, msb[p], second, 8);
          if (pass == 1) hit[p] = t;
          t = t + 3 * Gap;
        end
      end

      queue_stream(st, cfg);
      for (int unsigned p = 0; p < 4; p++) expect_later(p, '{hit[p]}, '{p / 2}, '{ids[p]});
    endfunction

    // RANDOM
    function void test_random(int unsigned num_words);
      gen_t gen = new();
      config_t cfg = gen.make_config();
      int unsigned reset_at = $urandom_range(num_words / 4, num_words - 10);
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
          push(gap, cfg, 1'b0);

          // The comparators keep configuration terms in flops, so the new settings
          // lead the first word of the new epoch by a clock, as after a commit.
          cfg = gen.make_config();
          push(gap, cfg, 1'b0);
          gen.epoch = gen.epoch + 1'b1;
        end

        w = gen.make_word();
        if (in_reset) begin
          gen.epoch = '0;
          w.epoch   = '0;
        end

        // The first clock out of reset loads the configuration flops, and in the
        // design no word can reach the tree that early.
        if (i == reset_at + 3) w.valid = 1'b0;
        push(w, cfg, in_reset);
      end
    endfunction

    // MAIN
    task main();
      string test;
      int unsigned seed;
      int unsigned num_words;
      config_t none = new();
      word_t idle = new();
      errors = 0;
      hand_errors = 0;
      checked_words = 0;
      state_checks = 0;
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
        "can_format": test_can_format();
        "can_range_bounds": test_can_range_bounds();
        "i2c_format": test_i2c_format();
        "multi_byte": test_multi_byte();
        "random": test_random(num_words);
        default: begin
          $display("unknown test %s", test);
          errors++;
        end
      endcase
      play();
      foreach (expected[i]) begin
        expect_fires(expected[i].cond, expected[i].times, expected[i].sources, expected[i].ids);
      end

      $display(
          "tree %s seed %0d: %0d words, %0d fires, %0d comparator states, %0d mismatches, %0d hand errors",
          test, seed, checked_words, fires_seen, state_checks, errors, hand_errors);
      if (errors == 0 && hand_errors == 0 && checked_words > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    endtask
  endclass

  initial begin
    bench run;
    run = new();
    run.main();
  end

endmodule
