`timescale 1ns / 1ps

interface regs_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface regs_probe_if (
    input logic clk
);
  logic commit;
  logic disarm;
  logic bist_start;
endinterface

// Register map as the specification tables give it, for one build.
class regs_ref;
  typedef enum {
    RO,
    RW,
    SH,
    W1,
    W1C
  } access_e;

  int unsigned        num_channels;
  int unsigned        spc;
  int unsigned        num_slots;
  int unsigned        num_states;
  int unsigned        num_counters;
  int unsigned        num_timers;
  int unsigned        num_conditions;
  int unsigned        decision_lanes;

  access_e            access[int];
  bit          [31:0] mask[int];
  bit          [31:0] reset_value[int];
  bit          [31:0] shadow[int];
  bit          [31:0] active[int];
  string              name[int];

  function new(int unsigned channels, int unsigned samples, int unsigned slots, int unsigned states,
               int unsigned counters, int unsigned timers, int unsigned conditions,
               int unsigned lanes);
    num_channels   = channels;
    spc            = samples;
    num_slots      = slots;
    num_states     = states;
    num_counters   = counters;
    num_timers     = timers;
    num_conditions = conditions;
    decision_lanes = lanes;
    build_map();
  endfunction

  function void add(int addr, string reg_name, access_e kind, bit [31:0] field_mask,
                    bit [31:0] value);
    access[addr]      = kind;
    mask[addr]        = field_mask;
    reset_value[addr] = value;
    name[addr]        = reg_name;
  endfunction

  function void build_map();
    bit [31:0] slot_bits;
    bit [31:0] cond_slots;
    slot_bits  = (32'd1 << num_slots) - 1;
    cond_slots = 0;
    for (int s = 0; s < num_slots; s++) cond_slots |= 32'h1F << (8 * s);

    // Global
    add('h000, "ID", RO, 0, 32'h4C56_5401);
    add('h004, "BUILD0", RO, 0, {8'(num_states), 8'(num_slots), 8'(spc), 8'(num_channels)});
    add('h008, "BUILD1", RO, 0, {
        8'(decision_lanes), 8'(num_conditions), 8'(num_timers), 8'(num_counters)});
    add('h00C, "CTRL", W1, 0, 0);
    add('h010, "MODE", SH, 32'h1, 0);
    add('h014, "STATUS", RO, 0, 0);
    add('h018, "ERROR", W1C, 0, 0);
    add('h01C, "ERROR_ADDR", RO, 0, 0);
    add('h020, "IRQ_STATUS", W1C, 0, 0);
    add('h024, "IRQ_ENABLE", RW, 32'h7, 0);
    add('h028, "TRIG_COUNT", RO, 0, 0);
    add('h030, "LAST_TS_LO", RO, 0, 0);
    add('h034, "LAST_TS_HI", RO, 0, 0);
    add('h038, "LAST_INFO", RO, 0, 0);
    add('h040, "REARM_TS_LO", RO, 0, 0);
    add('h044, "REARM_TS_HI", RO, 0, 0);

    // Self-test
    add('h060, "BIST_CTRL", W1, 0, 0);
    add('h064, "BIST_CFG", RW, 32'h1, 0);
    add('h068, "BIST_LEN", RW, 32'h1_FFFF, 32'h1_0000);
    add('h06C, "BIST_SEED", RW, 32'hFFFF_FFFF, 32'h1);
    add('h070, "BIST_STATUS", RO, 0, 0);
    for (int s = 0; s < num_slots; s++) add('h080 + 4 * s, "BIST_SIG_FE", RO, 0, 0);
    add('h090, "BIST_SIG_REC", RO, 0, 0);

    // Configuration
    for (int ch = 0; ch < num_channels; ch++) add('h100 + 4 * ch, "GLITCH", SH, 32'h1F, 0);
    for (int q = 0; q < 2; q++) begin
      add('h180 + 'h20 * q, "QUAL_CTRL", SH, 32'h0031_F1F3, 0);
      add('h184 + 'h20 * q, "QUAL_MASK", SH, (32'd1 << num_channels) - 1, 0);
      add('h188 + 'h20 * q, "QUAL_MARGIN", SH, 32'hFFFF, 0);
      add('h18C + 'h20 * q, "QUAL_MIN", SH, 32'hFFFF_FFFF, 0);
      add('h190 + 'h20 * q, "QUAL_MAX", SH, 32'hFFFF_FFFF, 0);
    end
    for (int s = 0; s < num_slots; s++) begin
      add('h200 + 'h40 * s, "SLOT_PROTO", SH, 32'h7, 0);
      add('h204 + 'h40 * s, "SLOT_LINES", SH, 32'h001F_1F1F, 0);
      add('h208 + 'h40 * s, "SLOT_PERIOD", SH, 32'h01FF_FFFF, 8);
      add('h20C + 'h40 * s, "SLOT_SAMPLE", SH, 32'h01FF_FFFF, 4);
      add('h210 + 'h40 * s, "SLOT_FRAC", SH, 32'hFFFF, 0);
      add('h214 + 'h40 * s, "SLOT_SJW", SH, 32'h00FF_FFFF, 1);
      add('h218 + 'h40 * s, "SLOT_UART", SH, 32'h17F, 8);
      add('h21C + 'h40 * s, "SLOT_SPI", SH, 32'hF3F, 8);
      add('h220 + 'h40 * s, "SLOT_EXT", SH, 32'h1, 0);
      for (int c = 0; c < 4; c++) begin
        add('h400 + 'h40 * s + 'h10 * c, "CMP_CTRL", SH, 32'h01F1_3F07, 0);
        add('h404 + 'h40 * s + 'h10 * c, "CMP_A", SH, 32'hFFFF_FFFF, 0);
        add('h408 + 'h40 * s + 'h10 * c, "CMP_B", SH, 32'hFFFF_FFFF, 0);
      end
    end
    for (int k = 0; k < num_conditions; k++) begin
      add('h500 + 'h10 * k, "COND_CTRL", SH, 32'h303 | (slot_bits << 4), 0);
      add('h504 + 'h10 * k, "COND_SLOTS", SH, cond_slots, 0);
    end
    for (int st = 0; st < num_states; st++) begin
      for (int b = 0; b < 4; b++) add('h600 + 'h10 * st + 4 * b, "BRANCH", SH, 32'h0073_1377, 0);
    end
    for (int k = 0; k < num_counters; k++) begin
      add('h700 + 'h10 * k, "COUNTER_CTRL", SH, 32'h77, 0);
      add('h704 + 'h10 * k, "COUNTER_LIMIT", SH, 32'h01FF_FFFF, 1);
    end
    for (int k = 0; k < num_timers; k++) begin
      add('h740 + 'h10 * k, "TIMER_STATE", SH, 32'h7, 0);
      add('h744 + 'h10 * k, "TIMER_LEN_LO", SH, 32'hFFFF_FFFF, 16);
      add('h748 + 'h10 * k, "TIMER_LEN_HI", SH, 32'hFF, 0);
    end
    add('h780, "HOLDOFF_CTRL", SH, 32'h71, 0);
    add('h784, "HOLDOFF_LEN_LO", SH, 32'hFFFF_FFFF, 16);
    add('h788, "HOLDOFF_LEN_HI", SH, 32'hFF, 0);
    add('h78C, "HOLDOFF_EVENTS", SH, 32'h01FF_FFFF, 1);
    reset();
  endfunction

  function void reset();
    foreach (access[addr]) begin
      shadow[addr] = reset_value[addr];
      active[addr] = reset_value[addr];
    end
  endfunction

  function bit mapped(int addr);
    return access.exists(addr & 'hFFC);
  endfunction

  function bit writable(int addr);
    return mapped(addr) && access[addr&'hFFC] inside {RW, SH};
  endfunction

  function void write(int addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] byte_mask;
    int        word;
    word = addr & 'hFFC;
    if (!writable(word)) return;
    for (int i = 0; i < 4; i++) byte_mask[8*i+:8] = {8{strb[i]}};
    shadow[word] = ((shadow[word] & ~byte_mask) | (data & byte_mask)) & mask[word];
  endfunction

  // Writes that answer PSLVERR on a mapped address: START while a session runs or with an
  // illegal BIST_LEN, and ARM or DISARM while a session runs.
  function bit refused(int addr, bit [31:0] data, bit [3:0] strb, bit busy);
    bit [31:0] length;
    length = shadow['h068];
    case (addr & 'hFFC)
      'h060: return strb[0] && data[0] && (busy || length == 0 || length > 65536);
      'h00C: return strb[0] && (data[0] || data[1]) && busy;
      default: return 0;
    endcase
  endfunction

  // COMMIT RULES
  function bit field_defined(bit [5:0] field);
    return field inside {[0 : 5], 8, 9, [12 : 18], [20 : 28], [32 : 45], 56, [60 : 63]};
  endfunction

  // Returns the lowest failing address, or -1 when the shadows are legal. A rule that
  // reads several registers fails at the lowest of them.
  function int first_failure();
    int lowest;
    lowest = -1;
    foreach (shadow[addr]) begin
      if (addr >= 'h100 && failing(addr) && (lowest < 0 || addr < lowest)) lowest = addr;
    end
    return lowest;
  endfunction

  function bit index_ok(bit [31:0] value, int unsigned count);
    return value < count;
  endfunction

  function bit failing(int addr);
    bit [31:0] w;
    w = shadow[addr];
    case (name[addr])
      "GLITCH": return w[4:0] > spc;
      "QUAL_CTRL":
      return w[1:0] > 2 || !index_ok(w[7:4], num_channels) || !index_ok(w[15:12], num_channels);
      "SLOT_PROTO": return w[2:0] > 5;
      "SLOT_LINES":
      return !index_ok(
          w[3:0], num_channels
      ) || !index_ok(
          w[11:8], num_channels
      ) || !index_ok(
          w[19:16], num_channels
      );
      "SLOT_PERIOD": begin
        longint period;
        longint sample;
        longint sjw;
        period = {shadow[addr][24:0], shadow[addr+8][7:0]};
        sample = {shadow[addr+4][24:0], shadow[addr+8][15:8]};
        sjw    = shadow[addr+12][23:0];
        return period < 8 * 256 || period > (longint'(1) << 32) || sample >= period ||
            period - 256 * sjw < 5 * 256;
      end
      "SLOT_SAMPLE": return {w[24:0], shadow[addr+4][15:8]} < 256;
      "SLOT_UART": return !(w[3:0] inside {[5 : 9]}) || w[6:4] > 4;
      "SLOT_SPI": return !(w[5:0] inside {[4 : 32]});
      "CMP_CTRL": return !field_defined(w[13:8]);
      "BRANCH": begin
        bit bad;
        bad = w[2:1] == 3 || w[9:8] == 3 || w[17:16] == 3 || !index_ok(w[22:20], num_states);
        case (w[2:1])
          0: bad |= !index_ok(w[6:4], num_conditions);
          1: bad |= !index_ok(w[6:4], num_counters);
          2: bad |= !index_ok(w[6:4], num_timers);
          default: ;
        endcase
        if (w[9:8] != 0) bad |= !index_ok(w[12], num_timers);
        return bad;
      end
      "COUNTER_CTRL": return !index_ok(w[2:0], num_states) || !index_ok(w[6:4], num_conditions);
      "COUNTER_LIMIT", "HOLDOFF_EVENTS": return w == 0 || w > (1 << 24);
      "TIMER_STATE": return !index_ok(w[2:0], num_states);
      "TIMER_LEN_LO", "HOLDOFF_LEN_LO": return {shadow[addr+4][7:0], w} < spc;
      "HOLDOFF_CTRL": return !index_ok(w[6:4], num_conditions);
      default: return 0;
    endcase
  endfunction

  function void commit();
    foreach (shadow[addr]) active[addr] = shadow[addr];
  endfunction
endclass

// Zero-wait APB4 master. Inputs change at the falling edge and results are sampled
// just before the rising edge that ends the access phase.
class regs_apb_master;
  virtual regs_apb_if   bus;
  virtual regs_probe_if probe;
  bit                   last_commit;
  bit                   last_disarm;
  bit                   last_start;
  bit                   last_ready;

  function new(virtual regs_apb_if bus_if, virtual regs_probe_if probe_if);
    bus   = bus_if;
    probe = probe_if;
  endfunction

  task idle();
    bus.psel    = 0;
    bus.penable = 0;
    bus.pwrite  = 0;
    bus.pstrb   = 0;
  endtask

  // Called at a falling edge. Leaves the bus idle at the next falling edge, where a
  // following call starts its setup phase at once.
  task transfer(bit write, int addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata,
                output bit error);
    bus.psel    = 1;
    bus.penable = 0;
    bus.pwrite  = write;
    bus.paddr   = 12'(addr);
    bus.pwdata  = data;
    bus.pstrb   = write ? strb : 4'b0;
    bus.pprot   = 3'($urandom);
    @(negedge bus.clk);
    bus.penable = 1;
    #4;
    rdata       = bus.prdata;
    error       = bus.pslverr;
    last_ready  = bus.pready;
    last_commit = probe.commit;
    last_disarm = probe.disarm;
    last_start  = probe.bist_start;
    @(negedge bus.clk);
    idle();
  endtask
endclass

module tb_regs
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 16,
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8,
    parameter int unsigned DECISION_LANES = 3
);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls just after time 0 so that the asynchronous reset sees an edge.
  initial #1 rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  regs_apb_if bus (.clk(clk));
  regs_probe_if probe (.clk(clk));

  arm_state_e                                            arm_state;
  logic         [        StateW-1:0]                     seq_state;
  logic                                                  overrun;
  logic         [              31:0]                     trig_count;
  record_t                                               last_record;
  logic                                                  last_valid;
  logic         [           TsW-1:0]                     rearm_ts;
  logic                                                  rearm_valid;
  logic                                                  single_trigger;
  logic         [     NUM_SLOTS-1:0]                     slot_run;

  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_cfg;
  qual_cfg_t    [ NumQualifiers-1:0]                     qual_cfg;
  slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_cfg;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg;
  holdoff_cfg_t                                          holdoff_cfg;
  logic                                                  single_shot;
  logic         [        EpochW-1:0]                     epoch;
  logic                                                  irq;

  logic                                                  bist_start;
  logic                                                  bist_session;
  logic         [              16:0]                     bist_length;
  logic         [              31:0]                     bist_seed;
  logic                                                  bist_busy;
  logic                                                  bist_done;
  logic                                                  bist_commit;
  logic                                                  bist_end;
  logic         [     NUM_SLOTS-1:0][              31:0] bist_sig_fe;
  logic         [              31:0]                     bist_sig_rec;

  lvt_regs #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .DECISION_LANES(DECISION_LANES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (bus.psel),
      .penable_i       (bus.penable),
      .pwrite_i        (bus.pwrite),
      .paddr_i         (bus.paddr),
      .pwdata_i        (bus.pwdata),
      .pstrb_i         (bus.pstrb),
      .pprot_i         (bus.pprot),
      .prdata_o        (bus.prdata),
      .pready_o        (bus.pready),
      .pslverr_o       (bus.pslverr),
      .arm_state_i     (arm_state),
      .state_i         (seq_state),
      .overrun_i       (overrun),
      .trig_count_i    (trig_count),
      .last_record_i   (last_record),
      .last_valid_i    (last_valid),
      .rearm_ts_i      (rearm_ts),
      .rearm_valid_i   (rearm_valid),
      .single_trigger_i(single_trigger),
      .slot_run_i      (slot_run),
      .bist_start_o    (bist_start),
      .bist_session_o  (bist_session),
      .bist_length_o   (bist_length),
      .bist_seed_o     (bist_seed),
      .bist_busy_i     (bist_busy),
      .bist_done_i     (bist_done),
      .bist_commit_i   (bist_commit),
      .bist_end_i      (bist_end),
      .bist_sig_fe_i   (bist_sig_fe),
      .bist_sig_rec_i  (bist_sig_rec),
      .glitch_o        (glitch_cfg),
      .qual_cfg_o      (qual_cfg),
      .slot_cfg_o      (slot_cfg),
      .cmp_cfg_o       (cmp_cfg),
      .cond_cfg_o      (cond_cfg),
      .branch_cfg_o    (branch_cfg),
      .counter_cfg_o   (counter_cfg),
      .timer_cfg_o     (timer_cfg),
      .holdoff_cfg_o   (holdoff_cfg),
      .single_shot_o   (single_shot),
      .epoch_o         (epoch),
      .commit_o        (probe.commit),
      .disarm_o        (probe.disarm),
      .irq_o           (irq)
  );

  // SCOREBOARD
  int passed = 0;
  int failed = 0;

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  regs_ref        ref_map;
  regs_apb_master master;
  int             commits_seen = 0;
  int             disarms_seen = 0;
  int             commits_expected = 0;
  int             disarms_expected = 0;

  int             starts_seen = 0;

  assign probe.bist_start = bist_start;

  always @(posedge clk) begin
    if (rst_n && probe.commit) commits_seen++;
    if (rst_n && probe.disarm) disarms_seen++;
    if (rst_n && bist_start) starts_seen++;
  end

  // Image of the active configuration, built from the DUT outputs field by field.
  function automatic bit [31:0] active_image(int addr);
    bit [31:0] w;
    int        s;
    int        c;
    int        k;
    int        r;
    w = 0;
    if (addr == 'h010) begin
      w[0] = single_shot;
    end else if (addr >= 'h100 && addr < 'h180) begin
      w[4:0] = glitch_cfg[(addr-'h100)/4];
    end else if (addr >= 'h180 && addr < 'h200) begin
      k = (addr - 'h180) / 'h20;
      r = (addr - 'h180) % 'h20;
      case (r)
        'h0: begin
          w[1:0]   = qual_cfg[k].kind;
          w[7:4]   = qual_cfg[k].clock_channel;
          w[8]     = qual_cfg[k].clock_falling;
          w[15:12] = qual_cfg[k].pulse_channel;
          w[16]    = qual_cfg[k].pulse_low;
          w[21:20] = qual_cfg[k].pulse_mode;
        end
        'h4: w[15:0] = qual_cfg[k].data_mask;
        'h8: w[15:0] = {qual_cfg[k].hold, qual_cfg[k].setup};
        'hC: w = qual_cfg[k].pulse_min;
        'h10: w = qual_cfg[k].pulse_max;
        default: ;
      endcase
    end else if (addr >= 'h200 && addr < 'h300) begin
      s = (addr - 'h200) / 'h40;
      r = (addr - 'h200) % 'h40;
      case (r)
        'h0:     w[2:0] = slot_cfg[s].proto;
        'h4: begin
          w[3:0]   = slot_cfg[s].line_channel[0];
          w[4]     = slot_cfg[s].line_invert[0];
          w[11:8]  = slot_cfg[s].line_channel[1];
          w[12]    = slot_cfg[s].line_invert[1];
          w[19:16] = slot_cfg[s].line_channel[2];
          w[20]    = slot_cfg[s].line_invert[2];
        end
        'h8:     w[24:0] = slot_cfg[s].period[32:8];
        'hC:     w[24:0] = slot_cfg[s].sample_point[32:8];
        'h10:    w[15:0] = {slot_cfg[s].sample_point[7:0], slot_cfg[s].period[7:0]};
        'h14:    w[23:0] = slot_cfg[s].sjw;
        'h18: begin
          w[3:0] = slot_cfg[s].uart_data_bits;
          w[6:4] = slot_cfg[s].uart_parity;
          w[8]   = slot_cfg[s].uart_stop2;
        end
        'h1C: begin
          w[5:0] = slot_cfg[s].spi_word_bits;
          w[8]   = slot_cfg[s].spi_msb_first;
          w[9]   = slot_cfg[s].spi_cpol;
          w[10]  = slot_cfg[s].spi_cpha;
          w[11]  = slot_cfg[s].spi_cs_high;
        end
        'h20:    w[0] = slot_cfg[s].lin_enhanced;
        default: ;
      endcase
    end else if (addr >= 'h400 && addr < 'h500) begin
      s = (addr - 'h400) / 'h40;
      c = ((addr - 'h400) % 'h40) / 'h10;
      r = (addr - 'h400) % 'h10;
      case (r)
        'h0: begin
          w[0]     = cmp_cfg[s][c].enable;
          w[2:1]   = cmp_cfg[s][c].kind;
          w[13:8]  = cmp_cfg[s][c].field;
          w[16]    = cmp_cfg[s][c].occ_any;
          w[23:20] = cmp_cfg[s][c].occurrence;
          w[24]    = cmp_cfg[s][c].format;
        end
        'h4: w = cmp_cfg[s][c].a;
        'h8: w = cmp_cfg[s][c].b;
        default: ;
      endcase
    end else if (addr >= 'h500 && addr < 'h600) begin
      k = (addr - 'h500) / 'h10;
      if ((addr & 'hF) == 0) begin
        w[0]   = cond_cfg[k].enable;
        w[1]   = cond_cfg[k].top_and;
        w[7:4] = cond_cfg[k].slot_mask;
        w[9:8] = cond_cfg[k].qual_mask;
      end else begin
        for (int i = 0; i < 4; i++) begin
          w[8*i+:4] = cond_cfg[k].cmp_mask[i];
          w[8*i+4]  = cond_cfg[k].slot_and[i];
        end
      end
    end else if (addr >= 'h600 && addr < 'h700) begin
      k        = (addr - 'h600) / 'h10;
      r        = ((addr - 'h600) % 'h10) / 4;
      w[0]     = branch_cfg[k][r].enable;
      w[2:1]   = branch_cfg[k][r].kind;
      w[6:4]   = branch_cfg[k][r].index;
      w[9:8]   = branch_cfg[k][r].window;
      w[12]    = branch_cfg[k][r].window_timer;
      w[17:16] = branch_cfg[k][r].action;
      w[22:20] = branch_cfg[k][r].target;
    end else if (addr >= 'h700 && addr < 'h740) begin
      k = (addr - 'h700) / 'h10;
      if ((addr & 'hF) == 0) w[6:0] = {counter_cfg[k].cond, 1'b0, counter_cfg[k].state};
      else w[24:0] = counter_cfg[k].limit;
    end else if (addr >= 'h740 && addr < 'h780) begin
      k = (addr - 'h740) / 'h10;
      case (addr & 'hF)
        'h0: w[2:0] = timer_cfg[k].state;
        'h4: w = timer_cfg[k].length[31:0];
        'h8: w[7:0] = timer_cfg[k].length[39:32];
        default: ;
      endcase
    end else begin
      case (addr)
        'h780:   w[6:0] = {holdoff_cfg.cond, 3'b000, holdoff_cfg.by_events};
        'h784:   w = holdoff_cfg.length[31:0];
        'h788:   w[7:0] = holdoff_cfg.length[39:32];
        'h78C:   w[24:0] = holdoff_cfg.events;
        default: ;
      endcase
    end
    return w;
  endfunction

  // STIMULUS HELPERS
  bit [31:0] rdata;
  bit        error;

  task automatic write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    master.transfer(1, addr, data, strb, rdata, error);
    ref_map.write(addr, data, strb);
  endtask

  task automatic read(int addr, output bit [31:0] data);
    master.transfer(0, addr, 0, 0, data, error);
  endtask

  task automatic expect_read(int addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read(addr, data);
    check(!error && data == expected, $sformatf(
          "%s: read 0x%03h = 0x%08h err %0d, expected 0x%08h", what, addr, data, error, expected));
  endtask

  task automatic check_active(string what);
    foreach (ref_map.active[addr]) begin
      if (addr == 'h010 || addr >= 'h100) begin
        check(active_image(addr) == ref_map.active[addr], $sformatf(
              "%s: active %s at 0x%03h = 0x%08h, expected 0x%08h",
              what,
              ref_map.name[addr],
              addr,
              active_image(
                  addr
              ),
              ref_map.active[addr]
              ));
      end
    end
  endtask

  task automatic check_shadows(string what);
    foreach (ref_map.shadow[addr]) begin
      if (ref_map.access[addr] inside {regs_ref::SH, regs_ref::RW}) begin
        expect_read(addr, ref_map.shadow[addr], $sformatf("%s %s", what, ref_map.name[addr]));
      end
    end
  endtask

  task automatic apply_reset(int cycles);
    #2 rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    check(!bus.pready, "pready low in reset");
    rst_n = 1'b1;
    ref_map.reset();
    commits_seen = 0;
    disarms_seen = 0;
    commits_expected = 0;
    disarms_expected = 0;
  endtask

  // Arms and checks the outcome against the reference rules.
  int expected_epoch = 0;
  int accepted_count = 0;
  int refused_count = 0;
  bit refused_flag = 0;
  int refused_addr = 0;

  task automatic arm_and_check(string what);
    int first;
    first = ref_map.first_failure();
    master.transfer(1, 'h00C, 32'h1, 4'h1, rdata, error);
    check(!error, {what, ": ARM answers without error"});
    if (first < 0) begin
      check(master.last_commit && !master.last_disarm, {what, ": commit pulse"});
      commits_expected++;
      accepted_count++;
      expected_epoch = (expected_epoch + 1) % 8;
      ref_map.commit();
    end else begin
      check(!master.last_commit, {what, ": refused commit gives no pulse"});
      refused_flag = 1;
      refused_count++;
      refused_addr = first;
      expect_read('h01C, 32'(first), {what, ": ERROR_ADDR"});
      read('h018, rdata);
      check(rdata[0], {what, ": ERROR.COMMIT_REFUSED"});
      read('h020, rdata);
      check(rdata[2], {what, ": IRQ_STATUS.COMMIT_REFUSED"});
    end
    check(epoch == 3'(expected_epoch), {what, ": epoch"});
  endtask

  function automatic bit [31:0] random_value(int addr);
    bit [31:0] value;
    case ($urandom_range(
        5
    ))
      0: value = $urandom_range(40);
      1: value = (1 << 24) - 1 + $urandom_range(2);
      2: value = ref_map.reset_value[addr];
      3: value = 32'hFFFF_FFFF;
      default: value = $urandom;
    endcase
    return value;
  endfunction

  // TESTS
  task automatic test_reset_values();
    foreach (ref_map.access[addr]) begin
      if (ref_map.access[addr] != regs_ref::W1) begin
        expect_read(addr, ref_map.reset_value[addr], {"reset value ", ref_map.name[addr]});
      end else begin
        expect_read(addr, 0, "CTRL reads 0");
      end
    end
    check_active("reset active set");
    check(epoch == 0 && !irq && !probe.commit && !probe.disarm, "reset outputs");
  endtask

  task automatic test_access_types();
    bit [31:0] value;
    foreach (ref_map.access[addr]) begin
      case (ref_map.access[addr])
        regs_ref::SH, regs_ref::RW: begin
          write(addr, 32'hFFFF_FFFF);
          expect_read(addr, ref_map.mask[addr], {"all ones ", ref_map.name[addr]});
          value = $urandom;
          write(addr, value);
          expect_read(addr, value & ref_map.mask[addr], {"random ", ref_map.name[addr]});
          write(addr, 0);
          expect_read(addr, 0, {"zero ", ref_map.name[addr]});
        end
        regs_ref::RO: begin
          read(addr, value);
          write(addr, ~value);
          check(!error, {"RO write no error ", ref_map.name[addr]});
          expect_read(addr, value, {"RO ignores write ", ref_map.name[addr]});
        end
        default: ;
      endcase
    end
    check_active("shadow writes leave the active set");
  endtask

  task automatic test_strobes();
    int        addresses[$];
    int        addr;
    bit [31:0] value;
    bit [ 3:0] strb;
    foreach (ref_map.access[a]) if (ref_map.writable(a)) addresses.push_back(a);
    repeat (400) begin
      addr  = addresses[$urandom_range(addresses.size()-1)];
      value = $urandom;
      strb  = 4'($urandom);
      write(addr, value, strb);
      expect_read(addr, ref_map.shadow[addr], $sformatf("strobe %b %s", strb, ref_map.name[addr]));
    end
  endtask

  task automatic test_unmapped();
    int holes[$];
    int addr;
    bit [31:0] data;
    holes = '{
        'h02C,
        'h03C,
        'h048,
        'h05C,
        'h074,
        'h07C,
        'h094,
        'h0FC,
        'h1A0 + 'h14,
        'h224,
        'h23C,
        'h40C,
        'h50C,
        'h70C,
        'h74C,
        'h790,
        'h7FC,
        'h800,
        'hFFC
    };
    if (NUM_CHANNELS < 16) holes.push_back('h100 + 4 * NUM_CHANNELS);
    if (NUM_SLOTS < 4) holes.push_back('h080 + 4 * NUM_SLOTS);
    holes.push_back('h200 + 'h40 * NUM_SLOTS);
    holes.push_back('h400 + 'h40 * NUM_SLOTS);
    holes.push_back('h500 + 'h10 * NUM_CONDITIONS);
    holes.push_back('h600 + 'h10 * NUM_STATES);
    holes.push_back('h700 + 'h10 * NUM_COUNTERS);
    holes.push_back('h740 + 'h10 * NUM_TIMERS);
    foreach (holes[i]) begin
      if (holes[i] < 'h1000 && !ref_map.mapped(holes[i])) begin
        master.transfer(1, holes[i], 32'hFFFF_FFFF, 4'hF, data, error);
        check(error, $sformatf("unmapped write 0x%03h gives PSLVERR", holes[i]));
        read(holes[i], data);
        check(error, $sformatf("unmapped read 0x%03h gives PSLVERR", holes[i]));
      end
    end
    repeat (600) begin
      bit [31:0] value;
      bit        expected_error;
      addr = $urandom_range('hFFF);
      value = $urandom;
      expected_error = !ref_map.mapped(addr) || ref_map.refused(addr, value, 4'hF, bist_busy);
      master.transfer(1, addr, value, 4'hF, data, error);
      check(error == expected_error, $sformatf("PSLVERR of write 0x%03h", addr));
      ref_map.write(addr, value, 4'hF);
      if (!ref_map.mapped(addr))
        check(!master.last_commit && !master.last_disarm, "unmapped write has no action");
    end
    // A write to CTRL above acted as well, so return to a clean state.
    apply_reset(3);
    @(negedge clk);
    repeat (600) begin
      addr = $urandom_range('hFFF);
      read(addr, data);
      check(error == !ref_map.mapped(addr), $sformatf("PSLVERR of read 0x%03h", addr));
    end
    foreach (ref_map.access[a]) begin
      if (ref_map.access[a] inside {regs_ref::SH, regs_ref::RW}) begin
        expect_read(a, ref_map.shadow[a], {"after unmapped traffic ", ref_map.name[a]});
      end
    end
  endtask

  task automatic test_commit_rules();
    int addresses[$];
    int chosen;
    bit [31:0] saved[int];
    foreach (ref_map.access[a]) if (a >= 'h100) addresses.push_back(a);

    // Directed cases, one illegal field each
    write('h100 + 4 * (NUM_CHANNELS - 1), SPC + 1);
    arm_and_check("glitch above SPC");
    write('h100 + 4 * (NUM_CHANNELS - 1), SPC);
    arm_and_check("glitch at SPC");
    write('h208, 7);
    write('h20C, 1);
    arm_and_check("period 7");
    write('h208, 1 << 24);
    write('h210, 32'h0001);
    arm_and_check("period 2^24 plus a fraction");
    write('h210, 0);
    write('h20C, 0);
    write('h210, 32'hFF00);
    arm_and_check("sample point below 1.0");
    write('h210, 0);
    write('h20C, 1 << 24);
    arm_and_check("sample point at T");
    write('h20C, 4);
    write('h208, 10);
    write('h214, 6);
    arm_and_check("T - SJW below 5");
    write('h214, 5);
    arm_and_check("T - SJW at 5");
    write('h600 + 'h10 * (NUM_STATES - 1) + 12, 32'h0000_0106);
    arm_and_check("branch kind 3 and window");
    write('h600 + 'h10 * (NUM_STATES - 1) + 12, 32'h0000_1104);
    arm_and_check("timeout with window timer 1");
    write('h600 + 'h10 * (NUM_STATES - 1) + 12, 0);
    write('h704, 0);
    write('h78C, (1 << 24) + 1);
    arm_and_check("counter limit 0 and holdoff events");
    write('h704, 1 << 24);
    write('h78C, 1 << 24);
    write('h744, SPC - 1);
    write('h784, SPC - 1);
    arm_and_check("timer and holdoff below SPC");
    write('h748, 1);
    write('h788, 1);
    arm_and_check("lengths with high words");
    write('h400, 32'h0000_0600);
    write('h218, 4);
    arm_and_check("undefined field and 4 UART bits");
    write('h218, 9);
    write('h21C, 33);
    arm_and_check("33 SPI bits");
    write('h21C, 32);
    write('h400, 32'h0000_3F00);
    arm_and_check("field 63");
    write('h204, 32'h0010_0000 | ((NUM_CHANNELS - 1) << 16));
    write('h180, 32'h0000_0002 | ((NUM_CHANNELS - 1) << 12));
    arm_and_check("highest channels");
    write('h200 + 'h40 * (NUM_SLOTS - 1), 6);
    write('h180 + 'h20, 3);
    arm_and_check("protocol 6 and qualifier kind 3");
    write('h180 + 'h20, 0);
    arm_and_check("protocol 6");
    write('h200 + 'h40 * (NUM_SLOTS - 1), 5);
    write('h204 + 'h40 * (NUM_SLOTS - 1), 32'((NUM_CHANNELS % 16) << 8));
    write('h180, 32'((NUM_CHANNELS % 16) << 4) | 32'h1);
    arm_and_check("channel index at NUM_CHANNELS");
    write('h204 + 'h40 * (NUM_SLOTS - 1), 0);
    write('h180, 0);
    arm_and_check("legal again");
    check_active("after directed commits");

    // Random cases from a legal start
    apply_reset(2);
    @(negedge clk);
    expected_epoch = 0;
    repeat (300) begin
      saved.delete();
      repeat ($urandom_range(
          1, 3
      )) begin
        chosen = addresses[$urandom_range(addresses.size()-1)];
        if (!saved.exists(chosen)) saved[chosen] = ref_map.shadow[chosen];
        write(chosen, random_value(chosen));
      end
      arm_and_check("random commit");
      if (ref_map.first_failure() >= 0) begin
        foreach (saved[a]) write(a, saved[a]);
      end
    end
    check_active("after random commits");
    check(accepted_count > 50 && refused_count > 50, $sformatf(
          "random commits: %0d accepted, %0d refused", accepted_count, refused_count));
    $display("random commits: %0d accepted, %0d refused", accepted_count, refused_count);
    check(commits_seen == commits_expected, $sformatf(
          "commit pulses %0d, expected %0d", commits_seen, commits_expected));
  endtask

  task automatic test_control();
    bit [31:0] data;
    int        commits_before;

    // ARM with its byte strobe off does nothing
    write('h010, 1);
    commits_before = commits_seen;
    master.transfer(1, 'h00C, 32'h1, 4'hE, data, error);
    check(!master.last_commit && !master.last_disarm, "CTRL without pstrb[0] has no action");
    check(active_image('h010) == ref_map.active['h010], "MODE not committed");

    // ARM and DISARM together act as DISARM
    master.transfer(1, 'h00C, 32'h3, 4'h1, data, error);
    check(!master.last_commit && master.last_disarm, "ARM with DISARM acts as DISARM");
    check(epoch == 3'(expected_epoch), "DISARM keeps the epoch");
    master.transfer(1, 'h00C, 32'h2, 4'h1, data, error);
    check(master.last_disarm && !master.last_commit, "DISARM pulse");
    check(commits_seen == commits_before, "no commit pulse from DISARM");
    check(disarms_seen == 2, "two DISARM pulses");
    arm_and_check("ARM commits MODE");
    check(single_shot, "single shot active");
    write('h010, 0);
    check(single_shot, "shadow write after commit waits for the next commit");
    expect_read('h00C, 0, "CTRL reads 0");
  endtask

  task automatic test_status();
    bit [31:0] data;

    arm_state  = ARM_HOLDOFF;
    seq_state  = 3'd5;
    trig_count = 32'hDEAD_0001;
    #1;
    expect_read('h014, 32'h02, "STATUS state reads 0 outside ARMED");
    expect_read('h028, 32'hDEAD_0001, "TRIG_COUNT");
    arm_state = ARM_ARMED;
    slot_run  = '1;
    #1;
    expect_read('h014, 32'h51 | (((32'd1 << NUM_SLOTS) - 1) << 8), "STATUS armed, all slots run");
    arm_state = ARM_DONE;
    slot_run  = NUM_SLOTS'(1 << (NUM_SLOTS - 1));
    #1;
    expect_read('h014, 32'h03 | (32'd1 << (7 + NUM_SLOTS)), "STATUS done, last slot runs");
    slot_run = '0;

    // Sticky overrun
    @(posedge clk);
    #1 overrun = 1;
    @(posedge clk);
    #1 overrun = 0;
    @(negedge clk);
    read('h018, data);
    check(data[1], "OVERRUN sticky");
    write('h018, 32'h2, 4'hE);
    read('h018, data);
    check(data[1], "ERROR clear needs its byte strobe");
    write('h018, 32'h2);
    read('h018, data);
    check(data[1:0] == {1'b0, refused_flag}, "OVERRUN cleared, COMMIT_REFUSED kept");
    write('h018, 32'h1);
    expect_read('h018, 0, "ERROR cleared");
    expect_read('h01C, 32'(refused_addr), "ERROR_ADDR kept after clear");

    // Interrupts
    write('h020, 32'h7);
    write('h024, 32'h0);
    expect_read('h020, 0, "IRQ_STATUS cleared");
    @(posedge clk);
    #1 single_trigger = 1;
    @(posedge clk);
    #1 single_trigger = 0;
    @(negedge clk);
    expect_read('h020, 32'h1, "SINGLE_TRIGGER set");
    check(!irq, "irq off while disabled");
    write('h024, 32'hFFFF_FFFF);
    expect_read('h024, 32'h7, "IRQ_ENABLE bits");
    @(negedge clk);
    check(irq, "irq on when enabled");
    write('h020, 32'h1);
    @(negedge clk);
    check(!irq, "irq off after clear");
  endtask

  // A hardware set in the clock of the clearing write wins.
  task automatic test_w1c_collision();
    write('h018, 32'h3);
    write('h020, 32'h7);
    write('h024, 32'h1);
    fork
      write('h018, 32'h2);
      begin
        @(negedge clk);
        overrun = 1;
        @(negedge clk);
        overrun = 0;
      end
    join
    expect_read('h018, 32'h2, "OVERRUN set in the clock of its clear stays set");
    write('h018, 32'h2);
    expect_read('h018, 32'h0, "OVERRUN clears without a set");

    fork
      write('h020, 32'h1);
      begin
        @(negedge clk);
        single_trigger = 1;
        @(negedge clk);
        single_trigger = 0;
      end
    join
    expect_read('h020, 32'h1, "SINGLE_TRIGGER set in the clock of its clear stays set");
    check(irq, "irq stays on through the collision");
    write('h020, 32'h1);
    expect_read('h020, 32'h0, "SINGLE_TRIGGER clears without a set");
    @(negedge clk);
    check(!irq, "irq off after the clear");
    write('h024, 32'h0);
  endtask

  // SELF-TEST CONTROL
  // The testbench plays the self-test controller: BUSY from the clock after an accepted
  // START, commits without a shadow copy, and DONE with the end of the session.
  task automatic pulse_bist(bit commit, bit done_and_end);
    @(negedge clk);
    bist_commit = commit;
    bist_done   = done_and_end;
    bist_end    = done_and_end;
    expected_epoch = (expected_epoch + 1) % 8;
    @(negedge clk);
    bist_commit = 0;
    bist_done   = 0;
    bist_end    = 0;
    if (done_and_end) bist_busy = 0;
  endtask

  task automatic start_session(bit session, int length, bit [31:0] seed, string what);
    bit [31:0] data;
    write('h064, 32'(session));
    write('h068, 32'(length));
    write('h06C, seed);
    master.transfer(1, 'h060, 32'h1, 4'h1, data, error);
    check(!error && master.last_start, {what, ": START accepted"});
    bist_busy = 1;
    check(bist_session == session && 32'(bist_length) == 32'(length) && bist_seed == seed,
          {what, ": session settings on the outputs"});
    check(!irq, {what, ": irq low from the clock after START"});
  endtask

  task automatic test_self_test();
    bit [31:0] data;
    int        lengths      [3];
    int        starts_before;
    int        commits_before;
    int        disarms_before;
    bit [EpochW-1:0] epoch_before;
    bit [31:0] signature;

    clear_inputs();
    write('h024, 32'h0);
    write('h020, 32'h7);

    // START refused for a length of 0 or above 65,536
    lengths = '{0, 65537, 32'h1_FFFF};
    starts_before = starts_seen;
    foreach (lengths[i]) begin
      write('h068, lengths[i]);
      master.transfer(1, 'h060, 32'h1, 4'h1, data, error);
      check(error && !master.last_start, $sformatf("START with length %0d refused", lengths[i]));
      expect_read('h070, 0, "BIST_STATUS after a refused START");
    end

    // START acts only with its bit and its byte strobe
    write('h068, 1);
    master.transfer(1, 'h060, 32'h1, 4'hE, data, error);
    check(!error && !master.last_start, "START without pstrb[0] has no action");
    master.transfer(1, 'h060, 32'hFFFF_FFFE, 4'hF, data, error);
    check(!error && !master.last_start, "BIST_CTRL without START has no action");
    check(starts_seen == starts_before, "no start pulse so far");
    expect_read('h060, 0, "BIST_CTRL reads 0");

    // Pending interrupt before the session
    @(negedge clk);
    single_trigger = 1;
    @(negedge clk);
    single_trigger = 0;
    write('h024, 32'h7);
    @(negedge clk);
    check(irq, "irq on before the session");

    // Session of the shortest length, TREE
    start_session(1, 1, 32'h1234_5678, "TREE session of 1 word");
    check(starts_seen == starts_before + 1, "one start pulse");
    expect_read('h014, 32'h0000_1000, "STATUS.SELF_TEST while the session runs");
    expect_read('h070, 32'h5, "BIST_STATUS busy, TREE");
    check(!irq, "irq low while the session runs");

    // Requests refused while the session runs
    write('h200, 32'h7);
    commits_before = commits_seen;
    disarms_before = disarms_seen;
    epoch_before   = epoch;
    master.transfer(1, 'h00C, 32'h1, 4'h1, data, error);
    check(error && !master.last_commit, "ARM refused in a session");
    master.transfer(1, 'h00C, 32'h2, 4'h1, data, error);
    check(error && !master.last_disarm, "DISARM refused in a session");
    master.transfer(1, 'h00C, 32'h3, 4'hF, data, error);
    check(error && !master.last_disarm && !master.last_commit, "ARM with DISARM refused");
    master.transfer(1, 'h00C, 32'h3, 4'hE, data, error);
    check(!error, "CTRL without pstrb[0] answers without error in a session");
    master.transfer(1, 'h00C, 32'h0, 4'hF, data, error);
    check(!error, "CTRL without ARM or DISARM answers without error in a session");
    master.transfer(1, 'h060, 32'h1, 4'h1, data, error);
    check(error && !master.last_start, "second START refused");
    check(commits_seen == commits_before && disarms_seen == disarms_before && epoch == epoch_before,
          "refused requests act on nothing");
    expect_read('h018, 0, "ERROR untouched by a refused ARM");
    expect_read('h020, 32'h1, "IRQ_STATUS untouched by a refused ARM");

    // Writes that take effect later
    write('h068, 32'h0_0100);
    write('h06C, 32'hFFFF_0000);
    write('h064, 32'h0);
    expect_read('h068, 32'h100, "BIST_LEN written in a session");
    expect_read('h06C, 32'hFFFF_0000, "BIST_SEED written in a session");
    expect_read('h200, 32'h7, "shadow written in a session");

    // Session commit without a shadow copy
    commits_before = commits_seen;
    pulse_bist(1, 0);
    check(commits_seen == commits_before + 1, "session commit gives a commit pulse");
    check(epoch == EpochW'(epoch_before + 1), "session commit changes the epoch");
    check_active("session commit copies no shadow");
    pulse_bist(1, 0);
    check(epoch == EpochW'(epoch_before + 2), "second session commit changes the epoch");
    check(!irq, "irq low through the session");

    // Hardware sets in a session
    @(negedge clk);
    single_trigger = 1;
    @(negedge clk);
    single_trigger = 0;
    @(negedge clk);
    check(!irq, "irq low after a set in the session");

    // End of the session
    disarms_before = disarms_seen;
    pulse_bist(0, 1);
    check(disarms_seen == disarms_before + 1, "session end gives a disarm pulse");
    check(epoch == EpochW'(epoch_before + 3), "session end changes the epoch");
    expect_read('h070, 32'h6, "BIST_STATUS done, TREE");
    expect_read('h014, 32'h0, "STATUS.SELF_TEST clear after the session");
    expect_read('h020, 32'h3, "IRQ_STATUS.SELF_TEST set");
    check(irq, "irq on after the session");
    check(single_shot == ref_map.active['h010][0], "MODE unchanged by the session");

    // IRQ bit 1
    write('h024, 32'h2);
    @(negedge clk);
    check(irq, "irq on with SELF_TEST alone enabled");
    write('h020, 32'h2);
    expect_read('h020, 32'h1, "SELF_TEST cleared");
    @(negedge clk);
    check(!irq, "irq off after SELF_TEST clear");

    // Signatures
    for (int s = 0; s < NUM_SLOTS; s++) bist_sig_fe[s] = $urandom;
    bist_sig_rec = $urandom;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      expect_read('h080 + 4 * s, bist_sig_fe[s], $sformatf("BIST_SIG_FE%0d", s));
    end
    expect_read('h090, bist_sig_rec, "BIST_SIG_REC");
    for (int s = NUM_SLOTS; s < 4; s++) begin
      read('h080 + 4 * s, data);
      check(error && data == 0, $sformatf("BIST_SIG_FE%0d of a missing slot: PSLVERR, 0", s));
    end
    signature = bist_sig_rec;
    master.transfer(1, 'h090, ~signature, 4'hF, data, error);
    check(!error, "signature write answers without error");
    expect_read('h090, signature, "signature ignores writes");

    // SLOT session at the longest length, DONE cleared by START, SELF_TEST set while cleared
    start_session(0, 65536, 32'h0, "SLOT session of 65,536 words");
    expect_read('h070, 32'h1, "BIST_STATUS busy, SLOT, done cleared");
    fork
      write('h020, 32'h2);
      begin
        @(negedge clk);
        bist_done = 1;
        bist_end  = 1;
        expected_epoch = (expected_epoch + 1) % 8;
        @(negedge clk);
        bist_done = 0;
        bist_end  = 0;
        bist_busy = 0;
      end
    join
    expect_read('h020, 32'h3, "SELF_TEST set in the clock of its clear stays set");
    expect_read('h070, 32'h2, "BIST_STATUS done, SLOT");

    // ARM and DISARM work again
    write('h200, 32'h0);
    arm_and_check("ARM after a session");
    master.transfer(1, 'h00C, 32'h2, 4'h1, data, error);
    check(!error && master.last_disarm, "DISARM after a session");

    // Reset in a session
    start_session(1, 2, 32'h5, "session cut by reset");
    bist_busy = 0;
    apply_reset(2);
    @(negedge clk);
    expected_epoch = 0;
    refused_flag   = 0;
    refused_addr   = 0;
    expect_read('h070, 0, "BIST_STATUS after reset");
    expect_read('h068, 32'h1_0000, "BIST_LEN after reset");
    expect_read('h06C, 32'h1, "BIST_SEED after reset");
    expect_read('h064, 32'h0, "BIST_CFG after reset");
    write('h024, 32'h0);
    write('h020, 32'h7);
    clear_inputs();
  endtask

  // Transfers with no idle cycle between them, so a commit directly follows its writes.
  int idle_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && !bus.psel) idle_cycles++;
  end

  task automatic test_back_to_back();
    int idle_before;
    idle_before = idle_cycles;
    write('h200, 32'h7);
    arm_and_check("ARM straight after an illegal write");
    write('h200, 32'h1);
    arm_and_check("ARM straight after the repair");
    write('h404, 32'hA5A5_5A5A);
    expect_read('h404, 32'hA5A5_5A5A, "read straight after a write");
    write('h200, 32'h0);
    arm_and_check("ARM straight after a second write");
    check(idle_cycles == idle_before, "transfers ran back to back");
    check_active("after back-to-back commits");
  endtask

  // Bus rules watched on every clock
  int bus_violations = 0;

  always @(posedge clk) begin
    if ((!(bus.psel && bus.penable && !bus.pwrite) && bus.prdata != 0) ||
        (!(bus.psel && bus.penable) && bus.pslverr) || (!rst_n && bus.pready)) begin
      bus_violations++;
      $display("bus rule broken at %0t: psel %0d penable %0d pwrite %0d prdata 0x%08h pslverr %0d",
               $time, bus.psel, bus.penable, bus.pwrite, bus.prdata, bus.pslverr,
               " pready %0d rst_n %0d", bus.pready, rst_n);
    end
  end

  task automatic test_snapshots();
    bit [31:0] data;
    expect_read('h034, 0, "LAST_TS_HI before snapshot");
    expect_read('h038, 0, "LAST_INFO before snapshot");
    expect_read('h044, 0, "REARM_TS_HI before snapshot");

    last_record = '{timestamp: 48'hABCD_1234_5678, state: 3'd6, source: 3'd5, field: SPI_WORD};
    last_valid = 1;
    rearm_ts = 48'h0123_8765_4321;
    rearm_valid = 1;
    #1;
    expect_read('h030, 32'h1234_5678, "LAST_TS_LO live");
    last_record = '{timestamp: 48'h1111_2222_3333, state: 3'd1, source: 3'd2, field: UART_DATA};
    last_valid  = 0;
    expect_read('h034, 32'h0000_ABCD, "LAST_TS_HI from snapshot");
    expect_read('h038, 32'h8000_0856, "LAST_INFO from snapshot");
    expect_read('h040, 32'h8765_4321, "REARM_TS_LO live");
    rearm_ts = 48'hFFFF_0000_0000;
    rearm_valid = 0;
    expect_read('h044, 32'h8000_0123, "REARM_TS_HI from snapshot");
    expect_read('h030, 32'h2222_3333, "second LAST_TS_LO");
    expect_read('h038, 32'h0000_0121, "second LAST_INFO");
    expect_read('h034, 32'h0000_1111, "second LAST_TS_HI");
  endtask

  task automatic test_reset_mid_traffic();
    bit [31:0] data;

    // Reset during an access phase
    clear_inputs();
    write('h504, 32'h1F);
    fork
      master.transfer(1, 'h504, 32'h0, 4'hF, data, error);
      begin
        @(negedge clk);
        #2 rst_n = 0;
      end
    join
    check(!bus.pready, "pready low in reset");
    repeat (2) @(negedge clk);
    check(!bus.pready, "pready stays low in reset");
    ref_map.reset();
    expected_epoch = 0;
    refused_flag   = 0;
    refused_addr   = 0;
    #1 rst_n = 1;

    // Setup in the last reset cycle, access in the first ready cycle
    master.bus.psel    = 1;
    master.bus.penable = 0;
    master.bus.pwrite  = 0;
    master.bus.paddr   = 12'h208;
    @(posedge clk);
    #1;
    check(bus.pready, "pready rises at the first clock after reset");
    @(negedge clk);
    master.bus.penable = 1;
    #4;
    check(!bus.pslverr && bus.prdata == 8, "first access after reset reads the reset value");
    @(negedge clk);
    master.idle();
    test_reset_values();

    // Reset during a setup phase, then a transfer in the first ready cycle
    fork
      master.transfer(1, 'h184, 32'hFFFF, 4'hF, data, error);
      begin
        #1 rst_n = 0;
      end
    join
    #3 rst_n = 1;
    @(posedge clk);
    @(negedge clk);
    write('h184, 32'h5);
    check(!error && master.last_ready, "transfer in the first cycle after reset");
    expect_read('h184, 32'h5, "write in the first cycle after reset");
    ref_map.reset();
    ref_map.write('h184, 32'h5, 4'hF);
  endtask

  task automatic clear_inputs();
    arm_state = ARM_DISARMED;
    seq_state = 0;
    overrun = 0;
    trig_count = 0;
    last_record = '{timestamp: '0, state: '0, source: '0, field: FIELD_NONE};
    last_valid = 0;
    rearm_ts = 0;
    rearm_valid = 0;
    single_trigger = 0;
    slot_run = 0;
    bist_busy = 0;
    bist_done = 0;
    bist_commit = 0;
    bist_end = 0;
    bist_sig_fe = '0;
    bist_sig_rec = 0;
  endtask

  // HEADER TABLE CHECK
  // The table is printed from sw/lvt_regs.h by regs_header_table.c.
  typedef struct {
    int        offset;
    string     access_type;
    bit [31:0] fields;
    bit [31:0] writable;
    bit [31:0] reset;
    string     name;
  } header_reg_t;

  header_reg_t        header_regs                [$];
  int                 header_index               [int];
  string              header_gaps                [int];
  bit                 header_field_defined       [int];
  int                 header_field_offset = -1;
  int                 header_field_shift;
  bit          [31:0] header_field_mask;
  int                 header_ctrl_offset = -1;
  bit          [31:0] header_arm_bit;
  bit          [31:0] header_disarm_bit;
  int                 header_illegal_offset = -1;
  bit          [31:0] header_illegal_value;

  function automatic bit [31:0] byte_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  // TABLE
  task automatic header_load(string path);
    int          fd;
    int          count;
    int          id;
    string       line;
    string       kind;
    string       name;
    header_reg_t entry;

    fd = $fopen(path, "r");
    check(fd != 0, {"header table opens: ", path});
    if (fd == 0) return;

    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      case (kind)
        "REG": begin
          count = $sscanf(
              line,
              "REG %h %s %h %h %h %s",
              entry.offset,
              entry.access_type,
              entry.fields,
              entry.writable,
              entry.reset,
              entry.name
          );
          check(
              count == 6 && (entry.access_type == "RO" || entry.access_type == "RW" ||
                               entry.access_type == "SH" || entry.access_type == "W1" ||
                               entry.access_type == "W1C"),
              {"table line parses: ", line});
          check(!header_index.exists(entry.offset) && !header_gaps.exists(entry.offset), $sformatf(
                "offset 0x%03h listed once", entry.offset));
          header_index[entry.offset] = header_regs.size();
          header_regs.push_back(entry);
        end
        "GAP": begin
          count = $sscanf(line, "GAP %h %s", id, name);
          check(count == 2, {"table line parses: ", line});
          header_gaps[id] = name;
        end
        "FIELD": begin
          count = $sscanf(line, "FIELD %d %s", id, name);
          check(count == 2 && id >= 0 && id < 64, {"table line parses: ", line});
          header_field_defined[id] = 1;
        end
        "FIELDREG": begin
          count = $sscanf(line, "FIELDREG %h %h %h", header_field_offset, header_field_shift,
                          header_field_mask);
          check(count == 3, {"table line parses: ", line});
        end
        "CTRL": begin
          count =
              $sscanf(line, "CTRL %h %h %h", header_ctrl_offset, header_arm_bit, header_disarm_bit);
          check(count == 3, {"table line parses: ", line});
        end
        "ILLEGAL": begin
          count = $sscanf(line, "ILLEGAL %h %h", header_illegal_offset, header_illegal_value);
          check(count == 2, {"table line parses: ", line});
        end
        default: check(0, {"table line parses: ", line});
      endcase
    end
    $fclose(fd);

    check(
        header_regs.size() > 0 && header_field_offset >= 0 && header_ctrl_offset >= 0 &&
          header_illegal_offset >= 0,
        "table has registers, field ids, CTRL and an illegal write");
    $display("header table: %0d registers, %0d missing instances, %0d field ids",
             header_regs.size(), header_gaps.size(), header_field_defined.size());
  endtask

  function automatic int header_offset(string name);
    foreach (header_regs[i]) if (header_regs[i].name == name) return header_regs[i].offset;
    check(0, {"table names ", name});
    return 'hFFC;
  endfunction

  // RESET VALUES
  task automatic header_reset_values(string when);
    bit [31:0] data;
    foreach (header_regs[i]) begin
      read(header_regs[i].offset, data);
      check(!error && data == header_regs[i].reset, $sformatf(
            "%s: %s reads 0x%08h err %0d, header reset 0x%08h",
            when,
            header_regs[i].name,
            data,
            error,
            header_regs[i].reset
            ));
    end
  endtask

  // UNMAPPED ADDRESSES AND MISSING INSTANCES
  task automatic header_unmapped();
    bit [31:0] data;
    int        offset;
    int        gaps_checked;
    gaps_checked = 0;
    for (int word = 0; word < 1024; word++) begin
      offset = 4 * word;
      if (header_index.exists(offset)) continue;
      master.transfer(1, offset | $urandom_range(3), 32'hFFFF_FFFF, 4'hF, data, error);
      check(error && !master.last_commit && !master.last_disarm, $sformatf(
            "write 0x%03h outside the table answers PSLVERR and acts on nothing", offset));
      read(offset | $urandom_range(3), data);
      check(error, $sformatf("read 0x%03h outside the table answers PSLVERR", offset));
      if (header_gaps.exists(offset)) gaps_checked++;
    end
    check(gaps_checked == header_gaps.size(), $sformatf(
          "%0d of %0d missing-instance registers checked", gaps_checked, header_gaps.size()));
  endtask

  // WRITABLE BITS, STROBES AND READ-ONLY REGISTERS
  task automatic header_rw(header_reg_t entry);
    bit [31:0] lane;
    for (int b = 0; b < 4; b++) begin
      lane = byte_mask(4'(1 << b));
      master.transfer(1, entry.offset, 32'h0, 4'hF, rdata, error);
      master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'(1 << b), rdata, error);
      expect_read(entry.offset, entry.writable & lane, $sformatf(
                  "%s ones through strobe %0d", entry.name, b));
      master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
      expect_read(entry.offset, entry.writable, {entry.name, " all ones"});
      master.transfer(1, entry.offset, 32'h0, 4'(1 << b), rdata, error);
      expect_read(entry.offset, entry.writable & ~lane, $sformatf(
                  "%s zeros through strobe %0d", entry.name, b));
    end
    master.transfer(1, entry.offset, 32'h0, 4'h0, rdata, error);
    expect_read(entry.offset, entry.writable & ~byte_mask(4'h8), {entry.name, " no strobe"});
    master.transfer(1, entry.offset, entry.reset, 4'hF, rdata, error);
    expect_read(entry.offset, entry.reset, {entry.name, " back to reset"});
  endtask

  task automatic header_ro(header_reg_t entry);
    bit [31:0] first_read;
    bit [31:0] second_read;
    read(entry.offset, first_read);
    for (int strb = 0; strb < 16; strb++) begin
      master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'(strb), rdata, error);
      check(!error, {entry.name, " write answers without error"});
      master.transfer(1, entry.offset, 32'h0, 4'(strb), rdata, error);
    end
    read(entry.offset, second_read);
    check(!error && second_read == first_read, $sformatf(
          "%s ignores writes: 0x%08h then 0x%08h", entry.name, first_read, second_read));
  endtask

  task automatic header_access_types();
    foreach (header_regs[i]) begin
      case (header_regs[i].access_type)
        "SH", "RW": header_rw(header_regs[i]);
        "RO":       header_ro(header_regs[i]);
        "W1C": begin
          master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
          expect_read(header_regs[i].offset, 0, {header_regs[i].name, " cannot be set by software"
                      });
        end
        default:    ;
      endcase
    end
  endtask

  // CTRL ACTIONS
  task automatic header_ctrl();
    bit [3:0] arm_lanes;
    bit [3:0] disarm_lanes;
    for (int b = 0; b < 4; b++) begin
      arm_lanes[b]    = |(header_arm_bit & byte_mask(4'(1 << b)));
      disarm_lanes[b] = |(header_disarm_bit & byte_mask(4'(1 << b)));
    end
    for (int b = 0; b < 4; b++) begin
      master.transfer(1, header_ctrl_offset, header_arm_bit, 4'(1 << b), rdata, error);
      check(!error && master.last_commit == arm_lanes[b] && !master.last_disarm, $sformatf(
            "ARM bit through strobe %0d: commit %0d", b, master.last_commit));
      master.transfer(1, header_ctrl_offset, header_disarm_bit, 4'(1 << b), rdata, error);
      check(!error && master.last_disarm == disarm_lanes[b] && !master.last_commit, $sformatf(
            "DISARM bit through strobe %0d: disarm %0d", b, master.last_disarm));
    end
    master.transfer(1, header_ctrl_offset, header_arm_bit | header_disarm_bit, 4'hF, rdata, error);
    check(master.last_disarm && !master.last_commit, "ARM with DISARM acts as DISARM");
    expect_read(header_ctrl_offset, 0, "CTRL reads 0");
  endtask

  // W1C BITS SET BY HARDWARE
  task automatic header_set_w1c();
    master.transfer(1, header_illegal_offset, header_illegal_value, 4'hF, rdata, error);
    master.transfer(1, header_ctrl_offset, header_arm_bit, 4'hF, rdata, error);
    check(!master.last_commit, "commit after the illegal write is refused");
    @(negedge clk);
    overrun        = 1;
    single_trigger = 1;
    bist_done      = 1;
    @(negedge clk);
    overrun        = 0;
    single_trigger = 0;
    bist_done      = 0;
  endtask

  task automatic header_w1c();
    bit [31:0] lane;
    header_set_w1c();
    foreach (header_regs[i]) begin
      if (header_regs[i].access_type == "W1C") begin
        expect_read(header_regs[i].offset, header_regs[i].writable, {
                    header_regs[i].name, " set by hardware"});
      end
    end
    expect_read(header_offset("ERROR_ADDR"), header_illegal_offset,
                "ERROR_ADDR names the illegal write");
    foreach (header_regs[i]) begin
      if (header_regs[i].access_type != "W1C") continue;
      for (int b = 0; b < 4; b++) begin
        lane = byte_mask(4'(1 << b));
        header_set_w1c();
        master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'(1 << b), rdata, error);
        expect_read(header_regs[i].offset, header_regs[i].writable & ~lane, $sformatf(
                    "%s ones through strobe %0d clear that byte", header_regs[i].name, b));
      end
      master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
      expect_read(header_regs[i].offset, 0, {header_regs[i].name, " cleared"});
    end
  endtask

  // RESERVED BITS OF READ-ONLY REGISTERS
  // Every status input is driven to ones, so any bit outside the header's fields would show.
  task automatic header_ro_reserved();
    bit [31:0] data;
    arm_state   = ARM_ARMED;
    seq_state   = '1;
    overrun     = 0;
    trig_count  = '1;
    last_record = '1;
    last_valid  = 1;
    rearm_ts    = '1;
    rearm_valid = 1;
    slot_run    = '1;
    read(header_offset("LAST_TS_LO"), data);
    read(header_offset("REARM_TS_LO"), data);
    for (int pass = 0; pass < 2; pass++) begin
      foreach (header_regs[i]) begin
        if (header_regs[i].access_type != "RO") continue;
        read(header_regs[i].offset, data);
        check(!error && (data & ~header_regs[i].fields) == 0, $sformatf(
              "%s reserved bits read 0 (0x%08h, fields 0x%08h)",
              header_regs[i].name,
              data,
              header_regs[i].fields
              ));
      end
      arm_state = ARM_DONE;
    end
    clear_inputs();
  endtask

  // FIELD IDS
  task automatic header_field_ids();
    bit defined;
    for (int id = 0; id < 64; id++) begin
      defined = header_field_defined.exists(id);
      master.transfer(1, header_field_offset, (32'(id) << header_field_shift) & header_field_mask,
                      4'hF, rdata, error);
      master.transfer(1, header_ctrl_offset, header_arm_bit, 4'hF, rdata, error);
      check(master.last_commit == defined, $sformatf(
            "field id %0d: commit %0d, header defines it %0d", id, master.last_commit, defined));
      if (!defined) begin
        expect_read(header_offset("ERROR_ADDR"), header_field_offset, $sformatf(
                    "field id %0d refused at its register", id));
      end
    end
    master.transfer(1, header_field_offset, 32'h0, 4'hF, rdata, error);
  endtask

  task automatic header_check(string path);
    header_load(path);
    if (header_regs.size() == 0) return;
    header_reset_values("after reset");
    header_unmapped();
    header_reset_values("after writes outside the table");
    header_access_types();
    header_ctrl();
    header_ro_reserved();
    apply_reset(2);
    @(negedge clk);
    header_w1c();
    apply_reset(2);
    @(negedge clk);
    header_field_ids();
    apply_reset(2);
    @(negedge clk);
    header_reset_values("after a second reset");
  endtask

  string header_path;

  initial begin
    ref_map = new(
        NUM_CHANNELS,
        SPC,
        NUM_SLOTS,
        NUM_STATES,
        NUM_COUNTERS,
        NUM_TIMERS,
        NUM_CONDITIONS,
        DECISION_LANES
    );
    master = new(bus, probe);
    master.idle();
    bus.paddr  = 0;
    bus.pwdata = 0;
    bus.pprot  = 0;
    clear_inputs();

    repeat (3) @(negedge clk);
    check(!bus.pready && !irq, "outputs low in reset");
    rst_n = 1;
    @(negedge clk);

    if ($value$plusargs("HEADER=%s", header_path)) begin
      header_check(header_path);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    test_reset_values();
    test_access_types();
    test_strobes();
    test_unmapped();
    apply_reset(2);
    @(negedge clk);
    expected_epoch = 0;
    test_commit_rules();
    test_control();
    test_back_to_back();
    test_status();
    test_w1c_collision();
    test_self_test();
    test_snapshots();
    test_reset_mid_traffic();
    check(bus_violations == 0, $sformatf(
          "%0d clocks with read data outside a read, an error outside an access or ready in reset",
          bus_violations
          ));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
