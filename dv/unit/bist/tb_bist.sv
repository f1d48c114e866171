// Self-checking unit testbench of lvt_bist with the field-event registers.
module tb_bist
  import lvt_pkg::*;
  import lvt_bist_pkg::fe_mode_e;
  import bist_tb_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned DECISION_LANES = 3
);

  localparam int unsigned NS = NUM_SLOTS;
  localparam int unsigned NL = DECISION_LANES;
  localparam int unsigned NC = NUM_CONDITIONS;
  localparam int unsigned FeW = 36 * NL + 26;
  localparam int unsigned Spacing = SPC / NL;
  localparam int unsigned NumWords = 3 * NS * NumComparators + NC + NUM_STATES * NumBranches
                                     + NUM_COUNTERS + NUM_TIMERS + 1;
  localparam int unsigned Depth = 12;
  localparam int unsigned PeriodWords = 512;
  localparam int unsigned RecW = 96;

  // DUT
  logic clk;
  logic rst_n;
  logic bist_start;
  logic bist_session;
  logic [16:0] bist_length;
  logic [31:0] bist_seed;
  logic bist_busy;
  logic bist_done;
  logic bist_commit;
  logic bist_end;
  logic [NS-1:0][31:0] sig_fe;
  logic [31:0] sig_rec;
  logic test_word;
  logic test_session;
  logic stamp_word;
  logic line_override;
  logic [NS-1:0][NumLines-1:0][SPC-1:0] line_level;
  logic [NS-1:0][NumLines-1:0][SPC-1:0] line_edge;
  fe_mode_e fe_mode;
  logic fe_step;
  fe_lane_t [NS-1:0][NL-1:0] gen_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] gen_marker;
  logic [NS-1:0] fe_serial;
  logic tree_hold;
  logic test_config;
  logic [NumQualifiers-1:0] qual_valid;
  logic [NumQualifiers-1:0][PosW-1:0] qual_pos;
  cmp_cfg_t [NS-1:0][NumComparators-1:0] cmp_cfg;
  cond_cfg_t [NC-1:0] cond_cfg;
  branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg;
  counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg;
  timer_cfg_t [NUM_TIMERS-1:0] timer_cfg;
  holdoff_cfg_t holdoff_cfg;
  logic [NS-1:0][NumComparators-1:0][SPC-1:0] cmp_event;
  logic [NS-1:0][NumComparators-1:0][SPC-1:0] cmp_level;
  logic [NC-1:0][SPC-1:0] fire;
  logic [NC-1:0][SPC-1:0][SourceW-1:0] source;
  field_id_e [NC-1:0][SPC-1:0] field;
  logic seq_valid;
  arm_state_e arm_state;
  logic [StateW-1:0] seq_state;
  logic trigger;
  logic [PosW-1:0] trig_pos;
  logic [StateW-1:0] trig_state;
  logic [SourceW-1:0] trig_source;
  field_id_e trig_field;
  logic rearm;
  logic [PosW-1:0] rearm_pos;
  logic step_overrun;
  logic [RecW-1:0] test_obs;

  // Decoder side of the field-event registers
  word_tag_t fe_tag_in;
  fe_lane_t [NS-1:0][NL-1:0] dec_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] dec_marker;
  word_tag_t [NS-1:0] fe_tag_out;
  fe_lane_t [NS-1:0][NL-1:0] fe_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] fe_marker;

  lvt_bist #(
      .SPC(SPC),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .DECISION_LANES(DECISION_LANES)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bist_start_i(bist_start),
      .bist_session_i(bist_session),
      .bist_length_i(bist_length),
      .bist_seed_i(bist_seed),
      .bist_busy_o(bist_busy),
      .bist_done_o(bist_done),
      .bist_commit_o(bist_commit),
      .bist_end_o(bist_end),
      .bist_sig_fe_o(sig_fe),
      .bist_sig_rec_o(sig_rec),
      .test_word_o(test_word),
      .test_o(test_session),
      .stamp_word_o(stamp_word),
      .line_override_o(line_override),
      .line_level_o(line_level),
      .line_edge_o(line_edge),
      .fe_mode_o(fe_mode),
      .fe_step_o(fe_step),
      .fe_gen_lane_o(gen_lane),
      .fe_gen_marker_o(gen_marker),
      .fe_serial_i(fe_serial),
      .tree_hold_o(tree_hold),
      .test_config_o(test_config),
      .qual_valid_o(qual_valid),
      .qual_pos_o(qual_pos),
      .cmp_cfg_o(cmp_cfg),
      .cond_cfg_o(cond_cfg),
      .branch_cfg_o(branch_cfg),
      .counter_cfg_o(counter_cfg),
      .timer_cfg_o(timer_cfg),
      .holdoff_cfg_o(holdoff_cfg),
      .cmp_event_i(cmp_event),
      .cmp_level_i(cmp_level),
      .fire_i(fire),
      .source_i(source),
      .field_i(field),
      .seq_valid_i(seq_valid),
      .arm_state_i(arm_state),
      .state_i(seq_state),
      .trigger_i(trigger),
      .trig_pos_i(trig_pos),
      .trig_state_i(trig_state),
      .trig_source_i(trig_source),
      .trig_field_i(trig_field),
      .rearm_i(rearm),
      .rearm_pos_i(rearm_pos),
      .step_overrun_i(step_overrun),
      .test_obs_i(test_obs)
  );

  for (genvar s = 0; s < NS; s++) begin : g_fe
    lvt_fe_reg #(
        .DECISION_LANES(DECISION_LANES)
    ) u_fe_reg (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tag_i(fe_tag_in),
        .lane_i(dec_lane[s]),
        .marker_i(dec_marker[s]),
        .mode_i(fe_mode),
        .step_i(fe_step),
        .gen_lane_i(gen_lane[s]),
        .gen_marker_i(gen_marker[s]),
        .serial_o(fe_serial[s]),
        .tag_o(fe_tag_out[s]),
        .lane_o(fe_lane[s]),
        .marker_o(fe_marker[s])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE STATE
  int unsigned errors;
  int unsigned checks;
  bit [31:0] ref_line_gen[NS];
  bit [NumLines-1:0] ref_line_last[NS];
  bit [31:0] ref_field_gen[NS];
  instance_t ref_open[NS];
  bit [31:0] ref_qual_gen;
  bit [31:0] ref_config_gen;
  wide_t ref_fe_misr[NS];
  wide_t ref_rec_misr;
  bit [31:0] ref_sig_fe[NS];
  bit [31:0] ref_sig_rec;
  bit word_hist[Depth];  // session word at cycle k
  bit [NC-1:0][SPC-1:0] fire_hist[3];
  bit [NC-1:0][SPC-1:0][SourceW-1:0] source_hist[3];
  field_id_e [NC-1:0][SPC-1:0] field_hist[3];
  bit [NS-1:0][NumComparators-1:0][SPC-1:0] event_hist[4];
  bit [NS-1:0][NumComparators-1:0][SPC-1:0] level_hist[4];
  ref_cmp_t ref_cmp[NS][NumComparators];
  fe_lane_t [NS-1:0][NL-1:0] expect_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] expect_marker;
  bit expect_gen_valid;
  bit probe_normal;
  bit probe_normal_next;
  fe_lane_t [NS-1:0][NL-1:0] probe_lane;
  fe_marker_t [NS-1:0][NumMarkers-1:0] probe_marker;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t %s", $time, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // LINE GENERATOR
  function automatic void check_lines();
    for (int unsigned s = 0; s < NS; s++) begin
      bit [31:0] r;
      r = ref_line_gen[s];
      for (int unsigned l = 0; l < NumLines; l++) begin
        bit toggle;
        int unsigned at;
        bit [SPC-1:0] lv;
        bit [SPC-1:0] ed;
        bit prior;
        toggle = r[2*l] & r[2*l+1];
        at = ((r >> (4 + 4 * l)) & 32'hF) % SPC;
        prior = ref_line_last[s][l];
        for (int unsigned p = 0; p < SPC; p++) lv[p] = (toggle && p >= at) ? !prior : prior;
        for (int unsigned p = 0; p < SPC; p++) ed[p] = lv[p] != ((p == 0) ? prior : lv[p-1]);
        check(line_level[s][l] == lv, $sformatf("slot %0d line %0d levels %h want %h", s, l,
                                                line_level[s][l], lv));
        check(line_edge[s][l] == ed, $sformatf("slot %0d line %0d edges %h want %h", s, l,
                                               line_edge[s][l], ed));
        ref_line_last[s][l] = lv[SPC-1];
      end
      ref_line_gen[s] = lfsr_word(r);
    end
  endfunction

  // FIELD GENERATOR
  // The word is built by walking the positions of the word, markers first at
  // each position, then the lane there.
  function automatic void field_word(int unsigned s, output fe_lane_t [NL-1:0] lanes,
                                     output fe_marker_t [NumMarkers-1:0] markers);
    bit [31:0] r;
    bit [31:0] q;
    int unsigned used;
    int lane_at[SPC];
    int marker_at[SPC];
    bit m0;
    bit m1;
    int unsigned g0;
    r = ref_field_gen[s];
    q = lfsr_word(r);
    lanes = '0;
    markers = '0;
    foreach (lane_at[p]) lane_at[p] = -1;
    foreach (marker_at[p]) marker_at[p] = 0;

    used = (r[1:0] + 1 > NL) ? NL : r[1:0] + 1;
    for (int unsigned i = 0; i < used; i++) lane_at[i*Spacing+((r>>(14+2*i))&3)] = i;

    m0 = r[20] && r[21];
    g0 = (r[23:22] > NL - 1) ? NL - 1 : r[23:22];
    m1 = m0 && r[26] && g0 < NL - 1;
    if (m0) begin
      markers[0].valid = 1'b1;
      markers[0].frame_start = r[24];
      markers[0].abort = !r[24];
      markers[0].field = !r[25] ? FIELD_NONE : (r[24] ? I2C_START : SPI_CS_ABORT);
      markers[0].pos = PosW'(g0 * Spacing);
      marker_at[g0*Spacing]++;
    end
    if (m1) begin
      markers[1].valid = 1'b1;
      markers[1].frame_start = r[27];
      markers[1].abort = !r[27];
      markers[1].field = FIELD_NONE;
      markers[1].pos = PosW'((NL - 1) * Spacing);
      marker_at[(NL-1)*Spacing]++;
    end

    for (int unsigned p = 0; p < SPC; p++) begin
      if (marker_at[p] != 0) ref_open[s].open = 1'b0;
      if (lane_at[p] >= 0) begin
        int unsigned i;
        int unsigned width;
        bit msb;
        i = lane_at[p];
        if (!ref_open[s].open) begin
          int unsigned k;
          k = q[3:2];
          ref_open[s].open = 1'b1;
          ref_open[s].reference = q[1:0] != 0;
          ref_open[s].ref_cmp = k;
          ref_open[s].ref_b = q[4];
          ref_open[s].entry = r[30:28];
          ref_open[s].occurrence = q[5] ? ref_cmp[s][k].occurrence : r[31];
          if (ref_open[s].reference && !ref_cmp[s][k].index[3]) begin
            ref_open[s].entry = ref_cmp[s][k].index[2:0];
          end
          ref_open[s].weight = table_msb(ref_open[s].entry) ? table_width(ref_open[s].entry) - 1
                                                            : 0;
          lanes[i].first = 1'b1;
        end
        width = table_width(ref_open[s].entry);
        msb = table_msb(ref_open[s].entry);
        lanes[i].valid = 1'b1;
        lanes[i].field = table_field(ref_open[s].entry);
        lanes[i].occurrence = OccW'(ref_open[s].occurrence);
        if (ref_open[s].reference) begin
          bit [31:0] value;
          bit flip;
          value = ref_open[s].ref_b ? ref_cmp[s][ref_open[s].ref_cmp].b
                                    : ref_cmp[s][ref_open[s].ref_cmp].a;
          flip = r[2+i] & q[8+3*i] & q[9+3*i] & q[10+3*i];
          lanes[i].value = value[ref_open[s].weight] ^ flip;
        end else begin
          lanes[i].value = r[2+i];
        end
        lanes[i].weight = WeightW'(ref_open[s].weight);
        lanes[i].width_m1 = WeightW'(width - 1);
        lanes[i].msb_first = msb;
        lanes[i].last = msb ? ref_open[s].weight == 0 : ref_open[s].weight == int'(width) - 1;
        if (r[5+i] && r[8+i] && r[11+i]) begin
          lanes[i].err_valid = 1'b1;
          lanes[i].err_field = error_id({r[2+i], r[31]});
        end
        lanes[i].pos = PosW'(p);
        if (lanes[i].last) ref_open[s].open = 1'b0;
        else ref_open[s].weight += msb ? -1 : 1;
      end
    end
    ref_field_gen[s] = lfsr_word(q);
  endfunction

  // Lane rules of the field-event word
  function automatic void check_lane_rules(int unsigned s, fe_lane_t [NL-1:0] lanes,
                                           fe_marker_t [NumMarkers-1:0] markers);
    for (int unsigned i = 0; i < NL; i++) begin
      if (lanes[i].valid) begin
        check(int'(lanes[i].pos) < SPC, $sformatf("slot %0d lane %0d outside the word", s, i));
        check(lanes[i].weight <= lanes[i].width_m1, $sformatf("slot %0d lane %0d weight", s, i));
        if (i > 0) begin
          check(lanes[i-1].valid && lanes[i-1].pos < lanes[i].pos,
                $sformatf("slot %0d lane %0d out of order", s, i));
        end
      end else begin
        check(lanes[i] == '0, $sformatf("slot %0d unused lane %0d not clear", s, i));
      end
    end
    if (markers[1].valid) begin
      check(markers[0].valid && markers[0].pos < markers[1].pos,
            $sformatf("slot %0d markers out of order", s));
    end
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      if (markers[m].valid) begin
        check(markers[m].frame_start != markers[m].abort, $sformatf("slot %0d marker kind", s));
      end else begin
        check(markers[m] == '0, $sformatf("slot %0d absent marker not clear", s));
      end
    end
  endfunction

  // FIELD-EVENT MISR INPUT
  function automatic wide_t fe_vector(fe_lane_t [NL-1:0] lanes,
                                      fe_marker_t [NumMarkers-1:0] markers);
    wide_t v;
    v = 0;
    for (int m = NumMarkers - 1; m >= 0; m--) begin
      fe_marker_t mk;
      mk = markers[m].valid ? markers[m] : '0;
      v = (v << $bits(fe_marker_t)) | wide_t'(mk);
    end
    for (int i = int'(NL) - 1; i >= 0; i--) begin
      fe_lane_t ln;
      ln = '0;
      if (lanes[i].valid) begin
        ln = lanes[i];
        ln.err_valid = 1'b0;
        ln.err_field = FIELD_NONE;
        ln.pos = '0;
      end
      if (lanes[i].err_valid) begin
        ln.err_valid = 1'b1;
        ln.err_field = lanes[i].err_field;
      end
      if (lanes[i].valid || lanes[i].err_valid) ln.pos = lanes[i].pos;
      v = (v << $bits(fe_lane_t)) | wide_t'(ln);
    end
    return v;
  endfunction

  // Random decoder words: used lanes in order, garbage in the parts that are not carried
  function automatic void random_decoder_word(int unsigned s);
    int unsigned p;
    p = 0;
    for (int unsigned i = 0; i < NL; i++) begin
      fe_lane_t ln;
      ln = fe_lane_t'({$urandom, $urandom});
      ln.valid = $urandom_range(0, 2) != 0;
      ln.err_valid = $urandom_range(0, 3) == 0;
      if (ln.valid || ln.err_valid) begin
        p += $urandom_range(1, 3);
        if (p >= SPC) begin
          ln.valid = 1'b0;
          ln.err_valid = 1'b0;
        end else begin
          ln.pos = PosW'(p);
        end
      end
      dec_lane[s][i] = ln;
    end
    for (int unsigned m = 0; m < NumMarkers; m++) begin
      dec_marker[s][m] = fe_marker_t'($urandom);
    end
    dec_marker[s][0].valid = $urandom_range(0, 2) == 0;
    dec_marker[s][1].valid = dec_marker[s][0].valid && $urandom_range(0, 1);
    dec_marker[s][0].pos = PosW'($urandom_range(0, SPC / 2 - 1));
    dec_marker[s][1].pos = PosW'(dec_marker[s][0].pos + 1 + $urandom_range(0, SPC / 2 - 2));
  endfunction

  // CONFIGURATION DECODE
  // Item of a configuration word: comparator X0 to X2, condition, branch, counter, timer, holdoff
  function automatic int unsigned config_item(int unsigned n);
    int unsigned first;
    first = 3 * NS * NumComparators;
    if (n < first) return n % 3;
    first += NC;
    if (n < first) return 3;
    first += NUM_STATES * NumBranches;
    if (n < first) return 4;
    first += NUM_COUNTERS;
    if (n < first) return 5;
    first += NUM_TIMERS;
    if (n < first) return 6;
    return 7;
  endfunction

  function automatic void check_config(bit [31:0] words[]);
    int unsigned n;
    n = 0;
    for (int unsigned s = 0; s < NS; s++) begin
      for (int unsigned c = 0; c < NumComparators; c++) begin
        cmp_cfg_t want;
        bit [31:0] x0;
        bit [31:0] x2;
        bit [31:0] mask;
        bit [31:0] sparse;
        bit range;
        x0 = words[n];
        x2 = words[n+2];
        mask = (x0[13:12] == 0) ? 32'hF : (x0[13:12] == 1) ? 32'hFF :
            (x0[13:12] == 2) ? 32'hFFFF : 32'hFFFF_FFFF;
        range = x0[3:2] inside {2, 3};
        sparse = '1;
        if (!range) begin
          for (int unsigned t = 1; t <= x0[15:14]; t++) sparse &= rotate_right(x2, 8 * t);
        end
        want = '0;
        want.enable = x0[0] | x0[1];
        want.kind = cmp_kind_e'(x0[3:2]);
        want.field = config_field(x0[7:4]);
        want.occ_any = x0[8] | x0[18];
        want.occurrence = OccW'({x0[10] & x0[17], x0[9]});
        want.format = x0[11];
        want.a = words[n+1] & mask;
        want.b = x2 & mask & sparse;
        if (range && x0[16] && want.a > want.b) begin
          bit [31:0] low;
          low = want.a;
          want.a = want.b;
          want.b = low;
        end
        n += 3;
        ref_cmp[s][c].a = want.a;
        ref_cmp[s][c].b = want.b;
        ref_cmp[s][c].occurrence = want.occurrence;
        ref_cmp[s][c].index = x0[7:4];
        check(cmp_cfg[s][c] == want, $sformatf("comparator %0d.%0d %h want %h", s, c,
                                               cmp_cfg[s][c], want));
        check(known_field(cmp_cfg[s][c].field), "comparator field outside the table");
      end
    end
    for (int unsigned k = 0; k < NC; k++) begin
      cond_cfg_t want;
      bit [31:0] x;
      x = words[n++];
      want = '0;
      want.enable = x[0] | x[1];
      want.top_and = x[2] & x[3];
      want.qual_mask = x[9:8];
      for (int unsigned s = 0; s < NS; s++) begin
        want.slot_mask[s] = x[4+s];
        want.slot_and[s] = x[10+s] & x[14+s%2];
        want.cmp_mask[s] = 4'((x >> (16 + 4 * s)) & 32'hF);
      end
      check(cond_cfg[k] == want, $sformatf("condition %0d %h want %h", k, cond_cfg[k], want));
    end
    for (int unsigned st = 0; st < NUM_STATES; st++) begin
      for (int unsigned b = 0; b < NumBranches; b++) begin
        branch_cfg_t want;
        bit [31:0] x;
        int unsigned kind;
        int unsigned count;
        x = words[n++];
        kind = (x[3:2] == 3) ? 0 : x[3:2];
        count = (kind == 0) ? NC : (kind == 1) ? NUM_COUNTERS : NUM_TIMERS;
        want = '0;
        want.enable = x[0] | x[1];
        want.kind = branch_kind_e'(kind);
        want.index = CondW'(x[6:4] % count);
        want.window = window_e'((x[9:8] == 3) ? 0 : x[9:8]);
        want.window_timer = x[10] % NUM_TIMERS;
        want.action = action_e'((x[13:12] == 3) ? 0 : x[13:12]);
        want.target = StateW'(x[18:16] % NUM_STATES);
        check(branch_cfg[st][b] == want, $sformatf("branch %0d.%0d %h want %h", st, b,
                                                   branch_cfg[st][b], want));
        check(branch_cfg[st][b].kind != 3 && branch_cfg[st][b].window != 3 &&
              branch_cfg[st][b].action != 3 && branch_cfg[st][b].target < NUM_STATES &&
              branch_cfg[st][b].index < count && branch_cfg[st][b].window_timer < NUM_TIMERS,
              "branch outside the commit ranges");
      end
    end
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      counter_cfg_t want;
      bit [31:0] x;
      x = words[n++];
      want.state = StateW'(x[2:0] % NUM_STATES);
      want.cond = CondW'(x[6:4] % NC);
      want.limit = LimitW'(x[11:8] + 1 + high_bit(x, 24));
      check(counter_cfg[k] == want, $sformatf("counter %0d %h want %h", k, counter_cfg[k], want));
      check(counter_cfg[k].limit >= 1 && counter_cfg[k].limit <= (1 << 24) &&
            counter_cfg[k].state < NUM_STATES && counter_cfg[k].cond < NC,
            "counter outside the commit ranges");
    end
    for (int unsigned k = 0; k < NUM_TIMERS; k++) begin
      timer_cfg_t want;
      bit [31:0] x;
      x = words[n++];
      want.state = StateW'(x[2:0] % NUM_STATES);
      want.length = TimeW'(SPC + x[15:8] + high_bit(x, 39));
      check(timer_cfg[k] == want, $sformatf("timer %0d %h want %h", k, timer_cfg[k], want));
      check(timer_cfg[k].length >= SPC && timer_cfg[k].state < NUM_STATES,
            "timer outside the commit ranges");
    end
    begin
      holdoff_cfg_t want;
      bit [31:0] x;
      x = words[n++];
      want.by_events = x[0];
      want.cond = CondW'(x[6:4] % NC);
      want.length = TimeW'(SPC + x[15:8] + (x[21] ? high_bit(x, 39) : 0));
      want.events = LimitW'(x[19:16] + 1 + (x[21] ? high_bit(x, 24) : 0));
      check(holdoff_cfg == want, $sformatf("holdoff %h want %h", holdoff_cfg, want));
      check(holdoff_cfg.length >= SPC && holdoff_cfg.events >= 1 &&
            holdoff_cfg.events <= (1 << 24) && holdoff_cfg.cond < NC,
            "holdoff outside the commit ranges");
    end
    check(n == NumWords, $sformatf("configuration words %0d, the build takes %0d", n, NumWords));
  endfunction

  // SESSION
  int unsigned session_words;
  int unsigned session_commits;
  int unsigned tree_periods;
  bit session_kind;
  bit in_session;

  task automatic run_session(bit tree, int unsigned length, bit [31:0] seed);
    int unsigned words;
    int unsigned commits;
    int unsigned clocks;
    bit [31:0] before_fe[NS];
    bit [31:0] before_rec;

    // start in clock w
    @(negedge clk);
    for (int unsigned s = 0; s < NS; s++) before_fe[s] = sig_fe[s];
    before_rec = sig_rec;
    bist_start = 1'b1;
    bist_session = tree;
    bist_length = 17'(length);
    bist_seed = seed;
    session_kind = tree;
    in_session = 1'b1;
    for (int unsigned s = 0; s < NS; s++) begin
      ref_line_gen[s] = gen_start(seed, s);
      ref_line_last[s] = '1;
      ref_field_gen[s] = gen_start(seed, 4 + s);
      ref_open[s] = '{default: 0};
      ref_fe_misr[s] = 0;
    end
    ref_qual_gen = gen_start(seed, 8);
    ref_config_gen = gen_start(seed, 9);
    ref_rec_misr = 0;
    session_words = 0;
    session_commits = 0;
    tree_periods = 0;
    @(negedge clk);
    bist_start = 1'b0;
    bist_length = '0;
    bist_seed = '0;
    bist_session = 1'b0;
    check(bist_busy && bist_commit, "no busy and commit in the clock after START");

    clocks = 0;
    while (!bist_done && clocks < 200000) begin
      @(negedge clk);
      clocks++;
    end
    check(bist_done && bist_end && bist_busy, "session did not end with done, end and busy");
    check(session_words == length, $sformatf("%0d words, expected %0d", session_words, length));
    commits = tree ? 1 + (length + PeriodWords - 1) / PeriodWords : 1;
    check(session_commits == commits, $sformatf("%0d commits, expected %0d", session_commits,
                                                commits));
    for (int unsigned s = 0; s < NS; s++) begin
      if (!tree) ref_sig_fe[s] = signature(ref_fe_misr[s], FeW);
      else ref_sig_fe[s] = before_fe[s];
      check(sig_fe[s] == ref_sig_fe[s], $sformatf("slot %0d signature %h want %h", s, sig_fe[s],
                                                  ref_sig_fe[s]));
    end
    ref_sig_rec = tree ? signature(ref_rec_misr, RecW) : before_rec;
    check(sig_rec == ref_sig_rec, $sformatf("record signature %h want %h", sig_rec, ref_sig_rec));
    $display("bist %s length %0d seed %h: %0d clocks, record %h, slot 0 %h",
             tree ? "TREE" : "SLOT", length, seed, clocks + 1, sig_rec, sig_fe[0]);
    @(negedge clk);
    in_session = 1'b0;
    check(!bist_busy && !bist_done, "busy or done after the session");
  endtask

  // PER-CLOCK CHECKS AND DRIVE
  // Outputs are read and inputs set at the falling edge, so every check sees
  // the values of its own clock.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = Depth - 1; k > 0; k--) word_hist[k] = word_hist[k-1];
      word_hist[0] = test_word;
      for (int k = 2; k > 0; k--) begin
        fire_hist[k] = fire_hist[k-1];
        source_hist[k] = source_hist[k-1];
        field_hist[k] = field_hist[k-1];
      end
      for (int k = 3; k > 0; k--) begin
        event_hist[k] = event_hist[k-1];
        level_hist[k] = level_hist[k-1];
      end

      if (test_word) begin
        session_words++;
        check(bist_busy && test_session, "word outside a session");
      end
      check(stamp_word == word_hist[11], "stamp word flag not at cycle 11");
      check(test_session == bist_busy, "test flag differs from busy");
      if (bist_commit) begin
        session_commits++;
        check(bist_busy, "commit while not busy");
        for (int unsigned s = 0; s < NS; s++) ref_open[s] = '{default: 0};
        if (session_kind && session_commits > 1) begin
          bit [31:0] words[];
          words = new[NumWords];
          foreach (words[k]) begin
            words[k] = ref_config_gen;
            ref_config_gen = lfsr_word(ref_config_gen);
            if ((session_commits - 2) % 2 == 1) begin
              bit [63:0] masks;
              masks = det_masks(((session_commits - 2) / 2) % 8, config_item(k));
              words[k] = (words[k] & masks[63:32]) | masks[31:0];
            end
          end
          check_config(words);
        end
      end
      if (bist_busy) begin
        check(line_override == !session_kind && tree_hold == !session_kind,
              "line override or tree hold wrong");
        check(test_config == session_kind, "test configuration select wrong");
      end

      // cycle 4, lines
      if (word_hist[4] && !session_kind) check_lines();

      // cycle 7, qualifiers and the register contents, before this clock's inputs
      if (word_hist[7] && session_kind) begin
        for (int unsigned q = 0; q < NumQualifiers; q++) begin
          bit v;
          int unsigned at;
          v = ref_qual_gen[2*q] | ref_qual_gen[2*q+1];
          at = ((ref_qual_gen >> (4 + 4 * q)) & 15) % SPC;
          check(qual_valid[q] == v && (!v || qual_pos[q] == PosW'(at)),
                $sformatf("qualifier %0d %0d/%0d", q, qual_valid[q], qual_pos[q]));
        end
        ref_qual_gen = lfsr_word(ref_qual_gen);
      end else begin
        check(qual_valid == '0, "qualifier event without a session word");
      end
      if (word_hist[7] && !session_kind) begin
        for (int unsigned s = 0; s < NS; s++) begin
          check(wide_t'({fe_marker[s], fe_lane[s]}) == ref_fe_misr[s],
                $sformatf("slot %0d MISR %h want %h", s, {fe_marker[s], fe_lane[s]},
                          ref_fe_misr[s]));
        end
      end
      if (word_hist[7] && session_kind && expect_gen_valid) begin
        for (int unsigned s = 0; s < NS; s++) begin
          check(fe_lane[s] == expect_lane[s] && fe_marker[s] == expect_marker[s],
                $sformatf("slot %0d register does not hold the generator word", s));
        end
      end
      if (probe_normal) begin
        check(fe_lane == probe_lane && fe_marker == probe_marker,
              "register does not pass the decoder word in normal mode");
      end

      // cycle 6, generator word
      expect_gen_valid = 1'b0;
      if (word_hist[6] && session_kind) begin
        fe_lane_t [NL-1:0] lanes;
        fe_marker_t [NumMarkers-1:0] markers;
        for (int unsigned s = 0; s < NS; s++) begin
          field_word(s, lanes, markers);
          check_lane_rules(s, gen_lane[s], gen_marker[s]);
          check(gen_lane[s] == lanes, $sformatf("slot %0d generator lanes %h want %h", s,
                                                 gen_lane[s], lanes));
          check(gen_marker[s] == markers, $sformatf("slot %0d generator markers %h want %h", s,
                                                     gen_marker[s], markers));
          expect_lane[s] = lanes;
          expect_marker[s] = markers;
        end
        expect_gen_valid = 1'b1;
      end else begin
        check(gen_lane == '0 && gen_marker == '0, "generator word without a session word");
      end

      // inputs for this clock
      fe_tag_in.valid = word_hist[6] || (probe_normal_next && !bist_busy);
      fe_tag_in.epoch = '0;
      for (int unsigned s = 0; s < NS; s++) begin
        if (fe_tag_in.valid) random_decoder_word(s);
        else begin
          dec_lane[s] = '0;
          dec_marker[s] = '0;
        end
      end
      probe_normal = probe_normal_next && !bist_busy && fe_mode == lvt_bist_pkg::FE_NORMAL;
      probe_lane = dec_lane;
      probe_marker = dec_marker;
      seq_valid = word_hist[11];
      arm_state = arm_state_e'($urandom_range(0, 3));
      seq_state = StateW'($urandom);
      trigger = $urandom_range(0, 3) == 0;
      trig_pos = PosW'($urandom);
      trig_state = StateW'($urandom);
      trig_source = SourceW'($urandom);
      trig_field = field_id_e'($urandom);
      rearm = $urandom_range(0, 3) == 0;
      rearm_pos = PosW'($urandom);
      step_overrun = $urandom_range(0, 7) == 0;
      test_obs = {$urandom, $urandom, $urandom};
      for (int unsigned k = 0; k < NC; k++) begin
        fire[k] = SPC'($urandom);
        for (int unsigned p = 0; p < SPC; p++) begin
          source[k][p] = SourceW'($urandom);
          field[k][p] = field_id_e'($urandom);
        end
      end
      for (int unsigned s = 0; s < NS; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          cmp_event[s][c] = SPC'($urandom);
          cmp_level[s][c] = SPC'($urandom);
        end
      end
      fire_hist[0] = fire;
      source_hist[0] = source;
      field_hist[0] = field;
      event_hist[0] = cmp_event;
      level_hist[0] = cmp_level;

      // cycle 6, MISR input of the SLOT session
      if (word_hist[6] && !session_kind) begin
        for (int unsigned s = 0; s < NS; s++) begin
          ref_fe_misr[s] = misr_step(ref_fe_misr[s], fe_vector(dec_lane[s], dec_marker[s]), FeW);
        end
      end

      // cycle 11, record MISR
      if (word_hist[11] && session_kind) begin
        wide_t v;
        bit [SPC-1:0] fold;
        fold = 0;
        for (int unsigned k = 0; k < NC; k++) fold ^= fire_hist[2][k];
        v = 0;
        v[1:0] = arm_state;
        if (arm_state == ARM_ARMED) v[4:2] = seq_state;
        v[5] = trigger;
        if (trigger) begin
          v[9:6] = trig_pos;
          v[12:10] = trig_state;
          v[15:13] = trig_source;
          v[21:16] = trig_field;
        end
        v[22] = rearm;
        if (rearm) v[26:23] = rearm_pos;
        v[27] = step_overrun;
        for (int unsigned p = 0; p < SPC; p++) v[28+p] = fold[p];
        begin
          bit [2:0] source_fold;
          bit [5:0] field_fold;
          bit [SPC-1:0] event_fold;
          bit [SPC-1:0] level_fold;
          source_fold = 0;
          field_fold = 0;
          event_fold = 0;
          level_fold = 0;
          for (int unsigned k = 0; k < NC; k++) begin
            for (int unsigned p = 0; p < SPC; p++) begin
              if (fire_hist[2][k][p]) begin
                source_fold ^= source_hist[2][k][p];
                field_fold ^= field_hist[2][k][p];
              end
            end
          end
          for (int unsigned s = 0; s < NS; s++) begin
            for (int unsigned c = 0; c < NumComparators; c++) begin
              event_fold ^= event_hist[3][s][c];
              level_fold ^= level_hist[3][s][c];
            end
          end
          v[46:44] = source_fold;
          v[52:47] = field_fold;
          for (int unsigned p = 0; p < SPC; p++) begin
            v[53+p] = event_fold[p];
            v[69+p] = level_fold[p];
          end
        end
        v ^= wide_t'(test_obs);
        ref_rec_misr = misr_step(ref_rec_misr, v, RecW);
      end
    end
  end

  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    bist_start = 1'b0;
    bist_session = 1'b0;
    bist_length = '0;
    bist_seed = '0;
    fe_tag_in = '0;
    dec_lane = '0;
    dec_marker = '0;
    fire = '0;
    source = '0;
    field = '{default: FIELD_NONE};
    cmp_event = '0;
    cmp_level = '0;
    seq_valid = 1'b0;
    arm_state = ARM_DISARMED;
    seq_state = '0;
    trigger = 1'b0;
    trig_pos = '0;
    trig_state = '0;
    trig_source = '0;
    trig_field = FIELD_NONE;
    rearm = 1'b0;
    rearm_pos = '0;
    step_overrun = 1'b0;
    test_obs = '0;
    session_kind = 1'b0;
    in_session = 1'b0;
    probe_normal = 1'b0;
    probe_normal_next = 1'b0;
    expect_gen_valid = 1'b0;
    foreach (word_hist[k]) word_hist[k] = 1'b0;
    foreach (fire_hist[k]) begin
      fire_hist[k] = '0;
      source_hist[k] = '0;
      field_hist[k] = '{default: FIELD_NONE};
    end
    foreach (event_hist[k]) begin
      event_hist[k] = '0;
      level_hist[k] = '0;
    end
    foreach (ref_cmp[s, c]) ref_cmp[s][c] = '{default: 0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Seeds that zero one generator start it from its offset.
    if (test == "all" || test == "slot") begin
      run_session(1'b0, 1, 32'h1);
      run_session(1'b0, 300, seed * 32'h0101_0101 + 32'h1234_5678);
      run_session(1'b0, 37, gen_offset(0));
    end
    if (test == "all" || test == "tree") begin
      run_session(1'b1, 1, 32'h1);
      run_session(1'b1, 4 * PeriodWords + 300, seed * 32'h0303_0303 + 32'h8765_4321);
      run_session(1'b1, PeriodWords, seed * 32'h0505_0505 + 32'h0F0F_1234);
      run_session(1'b1, PeriodWords + 1, seed + 32'h1111_2222);
      run_session(1'b1, 50, gen_offset(9));
    end
    if (test == "full") begin
      run_session(1'b1, 65536, seed);
    end

    // Normal mode after the sessions
    probe_normal_next = 1'b1;
    repeat (20) @(negedge clk);
    probe_normal_next = 1'b0;
    repeat (2) @(negedge clk);

    $display("bist checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
