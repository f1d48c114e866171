// Self-checking random testbench of lvt_front and lvt_rst_sync.
module tb_front;
  import lvt_pkg::*;
  import tb_front_pkg::*;

  parameter int NUM_CHANNELS = 16;
  parameter int SPC = 16;
  parameter int NUM_SLOTS = 4;
  parameter int CLOCKS = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;
  logic ready_q;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  lvt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // The top level raises its ready in the first clock after reset ends.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // DEVICE UNDER TEST
  logic      [ NUM_CHANNELS-1:0][     SPC-1:0]          sample;
  logic                                                 sample_valid;
  logic                                                 ready_enable;
  logic      [       EpochW-1:0]                        epoch;
  logic      [ NUM_CHANNELS-1:0][ GlitchW-1:0]          glitch;
  slot_cfg_t [    NUM_SLOTS-1:0]                        slot_cfg;
  qual_cfg_t [NumQualifiers-1:0]                        qual_cfg;
  word_tag_t                                            line_tag;
  logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_level;
  logic      [    NUM_SLOTS-1:0][NumLines-1:0][SPC-1:0] line_edge;
  logic      [NumQualifiers-1:0]                        qual_valid;
  logic      [NumQualifiers-1:0][    PosW-1:0]          qual_pos;

  lvt_front #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .SPC         (SPC),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_front (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .sample_i      (sample),
      .sample_valid_i(sample_valid),
      .test_busy_i   (1'b0),
      .test_word_i   (1'b0),
      .sample_ready_i(ready_q && ready_enable),
      .epoch_i       (epoch),
      .glitch_i      (glitch),
      .slot_cfg_i    (slot_cfg),
      .qual_cfg_i    (qual_cfg),
      .line_tag_o    (line_tag),
      .line_level_o  (line_level),
      .line_edge_o   (line_edge),
      .qual_valid_o  (qual_valid),
      .qual_pos_o    (qual_pos)
  );

  // TESTBENCH
  // The stimulus and checks are class methods, because Verilator inlines every
  // task of a module into its caller and the C++ compiler then spends most of
  // the build on one coroutine.
  class bench;

    // SCOREBOARD STATE
    front_ref    model;
    front_cfg    cfg;
    front_expect line_queue   [$];
    front_expect qual_queue   [$];
    int          passed            = 0;
    int          failed            = 0;
    int          words_checked     = 0;
    int          qual_events       = 0;
    int          skipped           = 0;
    int          epoch_seen        = 0;
    int          epoch_left        = -1;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
      end
    endfunction

    function void apply_cfg(front_cfg c);
      slot_cfg = '0;
      qual_cfg = '0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) glitch[ch] = GlitchW'(c.glitch[ch]);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int l = 0; l < NumLines; l++) begin
          slot_cfg[s].line_channel[l] = ChanW'(c.line_ch[s][l]);
          slot_cfg[s].line_invert[l]  = c.line_inv[s][l];
        end
      end
      for (int q = 0; q < NumQualifiers; q++) begin
        qual_cfg[q].kind          = qual_kind_e'(c.q_kind[q]);
        qual_cfg[q].clock_channel = ChanW'(c.q_clock[q]);
        qual_cfg[q].clock_falling = c.q_falling[q];
        qual_cfg[q].data_mask     = c.q_mask[q];
        qual_cfg[q].setup         = MarginW'(c.q_setup[q]);
        qual_cfg[q].hold          = MarginW'(c.q_hold[q]);
        qual_cfg[q].pulse_channel = ChanW'(c.q_pulse[q]);
        qual_cfg[q].pulse_low     = c.q_low[q];
        qual_cfg[q].pulse_mode    = pulse_mode_e'(c.q_mode[q]);
        qual_cfg[q].pulse_min     = PulseW'(c.q_min[q]);
        qual_cfg[q].pulse_max     = PulseW'(c.q_max[q]);
      end
    endfunction

    // OUTPUT CHECKS
    // Called after the rising edge of the given cycle.
    function void observe();
      front_expect e;

      if (!rst_sync_n) begin
        check(!line_tag.valid && qual_valid == '0, "output valid in reset");
        return;
      end

      // An epoch at the lines, bubbles included, never comes back once left.
      if (int'(line_tag.epoch) != epoch_seen) begin
        check(int'(line_tag.epoch) != epoch_left, $sformatf("epoch %0d came back", line_tag.epoch));
        epoch_left = epoch_seen;
        epoch_seen = int'(line_tag.epoch);
      end

      // lines
      if (line_queue.size() != 0 && line_queue[0].cycle < cycle) begin
        check(0, $sformatf("word due in cycle %0d never came out", line_queue[0].cycle));
        void'(line_queue.pop_front());
      end
      if (line_tag.valid) begin
        if (line_queue.size() == 0) begin
          check(0, "line word without an accepted word");
        end else begin
          e = line_queue.pop_front();
          check(e.cycle == cycle, $sformatf("word due in cycle %0d came out early", e.cycle));
          check(int'(line_tag.epoch) == e.epoch, $sformatf(
                "epoch %0d, expected %0d", line_tag.epoch, e.epoch));
          if (e.skip_lines || e.cfg_id != cfg.id) begin
            skipped++;
          end else begin
            words_checked++;
            for (int s = 0; s < NUM_SLOTS; s++) begin
              for (int l = 0; l < NumLines; l++) begin
                check(line_level[s][l] == SPC'(e.level[s][l]), $sformatf(
                      "slot %0d line %0d level %h, expected %h",
                      s,
                      l,
                      line_level[s][l],
                      SPC'(e.level[s][l])
                      ));
                check(line_edge[s][l] == SPC'(e.edges[s][l]), $sformatf(
                      "slot %0d line %0d edges %h, expected %h",
                      s,
                      l,
                      line_edge[s][l],
                      SPC'(e.edges[s][l])
                      ));
              end
            end
          end
          e.cycle += 3;
          qual_queue.push_back(e);
        end
      end

      // qualifiers, three cycles after the lines
      if (qual_queue.size() != 0 && qual_queue[0].cycle == cycle) begin
        e = qual_queue.pop_front();
        if (e.cfg_id == cfg.id) begin
          for (int q = 0; q < NumQualifiers; q++) begin
            check(qual_valid[q] == e.qual_valid[q], $sformatf(
                  "qualifier %0d valid %0d, expected %0d", q, qual_valid[q], e.qual_valid[q]));
            if (e.qual_valid[q]) begin
              qual_events++;
              check(int'(qual_pos[q]) == e.qual_pos[q], $sformatf(
                    "qualifier %0d position %0d, expected %0d", q, qual_pos[q], e.qual_pos[q]));
            end
          end
        end
      end else begin
        check(qual_valid == '0, "unexpected qualifier event");
      end
    endfunction

    // STIMULUS
    bit [MaxCh-1:0] level_now;
    int             valid_percent;
    int             next_commit;
    int             next_reset;
    int             quiet_before;
    int             quiet_after;
    bit             cfg_change;
    int             words_in_epoch;
    int             first_ready;

    function void make_word(output word_t raw, input bit quiet);
      for (int ch = 0; ch < MaxCh; ch++) begin
        raw[ch] = '0;
        for (int n = 0; n < SPC; n++) begin
          if (!quiet && $urandom_range(0, cfg.run[ch] - 1) == 0) level_now[ch] = !level_now[ch];
          raw[ch][n] = level_now[ch];
        end
      end
    endfunction

    task drive();
      word_t                   raw;
      bit          [MaxCh-1:0] level_save = level_now;
      bit                      ready_now;
      front_expect             e;

      make_word(raw, quiet_before > 0 || quiet_after > 0);
      sample_valid = $urandom_range(0, 99) < valid_percent || first_ready != 0;
      ready_enable = $urandom_range(0, 19) != 0 || first_ready != 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        sample[ch] = sample_valid ? raw[ch][SPC-1:0] : SPC'($urandom());
      end
      ready_now = ready_q && ready_enable;
      if (ready_q) first_ready = 0;

      if (sample_valid && ready_now) begin
        e = model.accept(raw, int'(epoch), cfg, cycle);
        if (e != null) line_queue.push_back(e);
        words_in_epoch++;
        if (quiet_before > 0) quiet_before--;
        else if (quiet_after > 0) quiet_after--;
      end else begin
        level_now = level_save;
      end
    endtask

    task commit(bit new_cfg);
      epoch = epoch + 1'b1;
      words_in_epoch = 0;
      if (new_cfg) begin
        cfg = new(cfg.id + 1, NUM_CHANNELS, SPC, NUM_SLOTS);
        apply_cfg(cfg);
      end
    endtask

    // Asserts the reset asynchronously between clock edges and checks the
    // synchronizer on the way in and out.
    task pulse_reset(int length);
      #2 rst_n = 1'b0;
      #1 check(!rst_sync_n, "reset not asserted asynchronously");
      model.reset();
      line_queue.delete();
      qual_queue.delete();
      epoch = '0;
      epoch_seen = 0;
      epoch_left = -1;
      for (int i = 0; i < length; i++) begin
        @(negedge clk);
        check(!line_tag.valid && qual_valid == '0, "output valid in reset");
      end
      rst_n = 1'b1;
      @(negedge clk);
      check(!rst_sync_n, "reset released after one edge");
      @(negedge clk);
      check(rst_sync_n, "reset not released after two edges");
      first_ready = 1;
    endtask

    // MAIN
    task main();
      int seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      $display("front test: NUM_CHANNELS=%0d SPC=%0d NUM_SLOTS=%0d seed=%0d", NUM_CHANNELS, SPC,
               NUM_SLOTS, seed);

      // A falling edge at time 1 resets the random initial state before the
      // first clock edge.
      rst_n = 1'b1;
      #1 rst_n = 1'b0;
      sample       = '0;
      sample_valid = 1'b0;
      ready_enable = 1'b1;
      epoch        = '0;
      level_now    = '0;
      model        = new(NUM_CHANNELS, SPC, NUM_SLOTS);
      cfg          = new(0, NUM_CHANNELS, SPC, NUM_SLOTS);
      apply_cfg(cfg);
      valid_percent  = 90;
      next_commit    = 300;
      next_reset     = CLOCKS / 3;
      quiet_before   = 0;
      quiet_after    = 0;
      cfg_change     = 0;
      words_in_epoch = 0;
      first_ready    = 0;

      repeat (3) @(negedge clk);
      pulse_reset(0);

      for (int i = 0; i < CLOCKS; i++) begin
        @(negedge clk);
        observe();

        // reset in mid-traffic
        if (i == next_reset) begin
          pulse_reset($urandom_range(0, 3));
          next_reset += CLOCKS / 3;
          observe();
        end

        // commits, with the channels held quiet around a new configuration
        if (i >= next_commit && quiet_before == 0 && quiet_after == 0 && words_in_epoch >= 2) begin
          cfg_change = $urandom_range(0, 1) != 0;
          if (cfg_change) quiet_before = 4;
          else commit(1'b0);
          valid_percent = $urandom_range(0, 3) == 0 ? $urandom_range(20, 60) :
              $urandom_range(80, 100);
          next_commit = i + $urandom_range(150, 600);
        end
        if (cfg_change && quiet_before == 0 && quiet_after == 0) begin
          commit(1'b1);
          quiet_after = 3;
          cfg_change  = 0;
        end

        // occasional long bubble
        if ($urandom_range(0, 199) == 0) begin
          int bubble_gap = $urandom_range(2, 12);
          for (int b = 0; b < bubble_gap; b++) begin
            sample_valid = 1'b0;
            sample = '0;
            @(negedge clk);
            observe();
          end
        end

        drive();
      end

      // drain: one more word lets the last held word out
      repeat (20) begin
        @(negedge clk);
        observe();
        sample_valid = 1'b0;
      end
      check(line_queue.size() == 0 && qual_queue.size() == 0, "words left in the queue");

      $display(
          "front test: %0d words checked, %0d skipped after a reconfiguration, %0d qualifier events",
          words_checked, skipped, qual_events);
      $display("front test: %0d setup, %0d hold and %0d pulse violations in the model",
               model.setup_hits, model.hold_hits, model.pulse_hits);
      $display("front test: %0d checks passed, %0d failed", passed, failed);
      $display("%s", failed == 0 ? "PASS" : "FAIL");
      $finish;
    endtask
  endclass

  initial begin
    bench run;
    run = new();
    run.main();
  end

endmodule
