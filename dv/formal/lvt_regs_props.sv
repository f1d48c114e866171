// Properties of lvt_regs at its ports, for the formal harness and for simulation.
module lvt_regs_props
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
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [31:0] prdata_o,
    input logic        pready_o,
    input logic        pslverr_o,

    // Self-test handshake
    input logic bist_start_o,
    input logic bist_busy_i,
    input logic bist_commit_i,
    input logic bist_end_i,

    // Active configuration
    input logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_o,
    input qual_cfg_t    [ NumQualifiers-1:0]                     qual_cfg_o,
    input slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_cfg_o,
    input cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    input cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_o,
    input branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_o,
    input counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_o,
    input timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_o,
    input holdoff_cfg_t                                          holdoff_cfg_o,
    input logic                                                  single_shot_o,

    // Control
    input logic [EpochW-1:0] epoch_o,
    input logic              commit_o,
    input logic              disarm_o
);

  // REGISTER MAP
  // Bits that the register map defines at a word address, and whether the build has that
  // address at all. Written from the specification's register map, not from the RTL package.
  function automatic logic [32:0] map_entry(logic [11:0] addr);
    logic [11:0] word;
    logic [31:0] mask;
    logic hit;
    int unsigned index;
    int unsigned offset;
    word = {addr[11:2], 2'b00};
    mask = '0;
    hit  = 1'b0;
    if (word < 12'h100) begin
      hit = 1'b1;
      case (word)
        12'h000, 12'h004, 12'h008, 12'h028, 12'h030, 12'h040, 12'h06C, 12'h090: mask = '1;
        12'h00C, 12'h060: mask = '0;
        12'h010, 12'h064: mask = 32'h1;
        12'h014: begin
          mask = 32'h1073;
          for (int s = 0; s < NUM_SLOTS; s++) mask[8+s] = 1'b1;
        end
        12'h018: mask = 32'h3;
        12'h01C: mask = 32'hFFF;
        12'h020, 12'h024: mask = 32'h7;
        12'h034: mask = 32'hFFFF;
        12'h038: mask = 32'h8000_3F77;
        12'h044: mask = 32'h8000_FFFF;
        12'h068: mask = 32'h1_FFFF;
        12'h070: mask = 32'h7;
        default: begin
          hit = 1'b0;
          if (word >= 12'h080 && word < 12'h090 && 32'(word[3:2]) < NUM_SLOTS) begin
            hit  = 1'b1;
            mask = '1;
          end
        end
      endcase
    end else if (word < 12'h180) begin
      index = 32'(word[6:2]);
      hit   = index < NUM_CHANNELS;
      mask  = 32'h1F;
    end else if (word < 12'h1C0) begin
      offset = 32'(word[4:0]);
      hit = 1'b1;
      case (offset)
        0: mask = 32'h0031_F1F3;
        4: begin
          mask = '0;
          for (int c = 0; c < NUM_CHANNELS; c++) mask[c] = 1'b1;
        end
        8: mask = 32'hFFFF;
        12, 16: mask = '1;
        default: hit = 1'b0;
      endcase
    end else if (word < 12'h200) begin
      hit = 1'b0;
    end else if (word < 12'h300) begin
      index = 32'(word[7:6]);
      offset = 32'(word[5:0]);
      hit = index < NUM_SLOTS;
      case (offset)
        'h00: mask = 32'h7;
        'h04: mask = 32'h001F_1F1F;
        'h08, 'h0C: mask = 32'h01FF_FFFF;
        'h10: mask = 32'hFFFF;
        'h14: mask = 32'hFF_FFFF;
        'h18: mask = 32'h17F;
        'h1C: mask = 32'hF3F;
        'h20: mask = 32'h1;
        default: hit = 1'b0;
      endcase
    end else if (word < 12'h400) begin
      hit = 1'b0;
    end else if (word < 12'h500) begin
      index = 32'(word[7:6]);
      offset = 32'(word[3:0]);
      hit = index < NUM_SLOTS;
      case (offset)
        'h0: mask = 32'h01F1_3F07;
        'h4, 'h8: mask = '1;
        default: hit = 1'b0;
      endcase
    end else if (word < 12'h580) begin
      index = 32'(word[6:4]);
      offset = 32'(word[3:0]);
      hit = index < NUM_CONDITIONS;
      case (offset)
        'h0: begin
          mask = 32'h303;
          for (int s = 0; s < NUM_SLOTS; s++) mask[4+s] = 1'b1;
        end
        'h4: begin
          mask = '0;
          for (int s = 0; s < NUM_SLOTS; s++) mask[8*s+:5] = 5'h1F;
        end
        default: hit = 1'b0;
      endcase
    end else if (word < 12'h600) begin
      hit = 1'b0;
    end else if (word < 12'h680) begin
      index = 32'(word[6:4]);
      hit   = index < NUM_STATES;
      mask  = 32'h0073_1377;
    end else if (word < 12'h700) begin
      hit = 1'b0;
    end else if (word < 12'h740) begin
      index = 32'(word[5:4]);
      offset = 32'(word[3:0]);
      hit = index < NUM_COUNTERS;
      case (offset)
        'h0: mask = 32'h77;
        'h4: mask = 32'h01FF_FFFF;
        default: hit = 1'b0;
      endcase
    end else if (word < 12'h760) begin
      index = 32'(word[4]);
      offset = 32'(word[3:0]);
      hit = index < NUM_TIMERS;
      case (offset)
        'h0: mask = 32'h7;
        'h4: mask = '1;
        'h8: mask = 32'hFF;
        default: hit = 1'b0;
      endcase
    end else if (word >= 12'h780 && word < 12'h790) begin
      hit = 1'b1;
      case (word[3:0])
        4'h0: mask = 32'h71;
        4'h4: mask = '1;
        4'h8: mask = 32'hFF;
        default: mask = 32'h01FF_FFFF;
      endcase
    end
    return {hit, hit ? mask : 32'h0};
  endfunction

  logic [32:0] entry;
  logic        mapped;
  logic [31:0] defined;
  logic        access;
  logic        read_access;
  logic        read_done;
  logic        done;
  logic        write_done;
  logic        ctrl_write;
  logic        arm_write;
  logic        disarm_write;
  logic        error_allowed;

  assign entry         = map_entry(paddr_i);
  assign mapped        = entry[32];
  assign defined       = entry[31:0];
  assign access        = psel_i && penable_i;
  assign read_access   = access && !pwrite_i;
  assign read_done     = read_access && pready_o;
  assign done          = access && pready_o;
  assign write_done    = access && pwrite_i && pready_o;
  assign ctrl_write    = write_done && paddr_i[11:2] == 10'h003 && pstrb_i[0];
  assign arm_write     = ctrl_write && pwdata_i[0] && !pwdata_i[1] && !bist_busy_i;
  assign disarm_write  = ctrl_write && pwdata_i[1] && !bist_busy_i;
  // Refusals of a CTRL or BIST_CTRL write are the only errors on a mapped address.
  assign error_allowed = pwrite_i && (paddr_i[11:2] == 10'h003 || paddr_i[11:2] == 10'h018);

  // SHADOW MODEL
  // A few shadow registers from different groups, written through APB with byte strobes.
  logic [31:0] mode_q, holdoff_ctrl_q, holdoff_lo_q, holdoff_hi_q, holdoff_events_q;
  logic [31:0] branch_q, counter_ctrl_q, counter_limit_q;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe,
                                        logic [31:0] mask);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return value & mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= '0;
      holdoff_ctrl_q <= '0;
      holdoff_lo_q <= 32'd16;
      holdoff_hi_q <= '0;
      holdoff_events_q <= 32'd1;
      branch_q <= '0;
      counter_ctrl_q <= '0;
      counter_limit_q <= 32'd1;
    end else if (write_done) begin
      case ({
        paddr_i[11:2], 2'b00
      })
        12'h010: mode_q <= merge(mode_q, pwdata_i, pstrb_i, defined);
        12'h780: holdoff_ctrl_q <= merge(holdoff_ctrl_q, pwdata_i, pstrb_i, defined);
        12'h784: holdoff_lo_q <= merge(holdoff_lo_q, pwdata_i, pstrb_i, defined);
        12'h788: holdoff_hi_q <= merge(holdoff_hi_q, pwdata_i, pstrb_i, defined);
        12'h78C: holdoff_events_q <= merge(holdoff_events_q, pwdata_i, pstrb_i, defined);
        12'h600: branch_q <= merge(branch_q, pwdata_i, pstrb_i, defined);
        12'h700: counter_ctrl_q <= merge(counter_ctrl_q, pwdata_i, pstrb_i, defined);
        12'h704: counter_limit_q <= merge(counter_limit_q, pwdata_i, pstrb_i, defined);
        default: ;
      endcase
    end
  end

  logic [31:0] shadow_read;
  logic        shadow_known;

  always_comb begin
    shadow_known = 1'b1;
    case ({
      paddr_i[11:2], 2'b00
    })
      12'h010: shadow_read = mode_q;
      12'h780: shadow_read = holdoff_ctrl_q;
      12'h784: shadow_read = holdoff_lo_q;
      12'h788: shadow_read = holdoff_hi_q;
      12'h78C: shadow_read = holdoff_events_q;
      12'h600: shadow_read = branch_q;
      12'h700: shadow_read = counter_ctrl_q;
      12'h704: shadow_read = counter_limit_q;
      default: begin
        shadow_read  = '0;
        shadow_known = 1'b0;
      end
    endcase
  end

  // Active values that a commit must copy from the shadows
  holdoff_cfg_t expect_holdoff;
  branch_cfg_t expect_branch;
  logic [StateW-1:0] expect_counter_state;
  logic [CondW-1:0] expect_counter_cond;
  logic [LimitW-1:0] expect_counter_limit;

  always_comb begin
    expect_holdoff.by_events = holdoff_ctrl_q[0];
    expect_holdoff.cond = holdoff_ctrl_q[6:4];
    expect_holdoff.length = {holdoff_hi_q[7:0], holdoff_lo_q};
    expect_holdoff.events = holdoff_events_q[24:0];
    expect_branch.enable = branch_q[0];
    expect_branch.kind = branch_kind_e'(branch_q[2:1]);
    expect_branch.index = branch_q[6:4];
    expect_branch.window = window_e'(branch_q[9:8]);
    expect_branch.window_timer = branch_q[12];
    expect_branch.action = action_e'(branch_q[17:16]);
    expect_branch.target = branch_q[22:20];
    expect_counter_state = counter_ctrl_q[2:0];
    expect_counter_cond = counter_ctrl_q[6:4];
    expect_counter_limit = counter_limit_q[24:0];
  end

  // Whole active set, to see any change
  typedef struct packed {
    logic [NUM_CHANNELS-1:0][GlitchW-1:0]          glitch;
    qual_cfg_t [NumQualifiers-1:0]                 qual;
    slot_cfg_t [NUM_SLOTS-1:0]                     slot;
    cmp_cfg_t [NUM_SLOTS-1:0][NumComparators-1:0]  cmp;
    cond_cfg_t [NUM_CONDITIONS-1:0]                cond;
    branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch;
    counter_cfg_t [NUM_COUNTERS-1:0]               counter;
    timer_cfg_t [NUM_TIMERS-1:0]                   timer;
    holdoff_cfg_t                                  holdoff;
    logic                                          single_shot;
  } active_t;

  active_t active;
  logic [$bits(active_t)-2:0] active_rest;

  assign active = '{
          glitch: glitch_o,
          qual: qual_cfg_o,
          slot: slot_cfg_o,
          cmp: cmp_cfg_o,
          cond: cond_cfg_o,
          branch: branch_cfg_o,
          counter: counter_cfg_o,
          timer: timer_cfg_o,
          holdoff: holdoff_cfg_o,
          single_shot: single_shot_o
      };
  assign active_rest = active[$bits(active_t)-1:1];

  // History for the one-clock checks
  logic started_q;
  logic copy_q;
  logic step_q;
  active_t active_q;
  logic [$bits(active_t)-2:0] active_rest_q;
  logic [EpochW-1:0] epoch_q;
  holdoff_cfg_t expect_holdoff_q;
  branch_cfg_t expect_branch_q;
  logic [StateW-1:0] expect_counter_state_q;
  logic [CondW-1:0] expect_counter_cond_q;
  logic [LimitW-1:0] expect_counter_limit_q;
  logic expect_single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      copy_q <= 1'b0;
      step_q <= 1'b0;
      active_q <= '0;
      active_rest_q <= '0;
      epoch_q <= '0;
      expect_holdoff_q <= '0;
      expect_branch_q <= '0;
      expect_counter_state_q <= '0;
      expect_counter_cond_q <= '0;
      expect_counter_limit_q <= '0;
      expect_single_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      copy_q <= commit_o && !bist_commit_i;
      step_q <= commit_o;
      active_q <= active;
      active_rest_q <= active_rest;
      epoch_q <= epoch_o;
      expect_holdoff_q <= expect_holdoff;
      expect_branch_q <= expect_branch;
      expect_counter_state_q <= expect_counter_state;
      expect_counter_cond_q <= expect_counter_cond;
      expect_counter_limit_q <= expect_counter_limit;
      expect_single_q <= mode_q[0];
    end
  end

`ifdef FORMAL
  // FORMAL
  always_comb begin
    // Reset takes no transfer
    if (!rst_ni) begin
      assert (!pready_o);
      assert (!commit_o);
      assert (!disarm_o);
      assert (!bist_start_o);
    end

    // Handshake
    if (rst_ni && started_q) assert (pready_o);
    if (!read_access) assert (prdata_o == '0);
    if (!access) assert (!pslverr_o);
    if (done && !mapped) assert (pslverr_o);
    if (done && mapped && !error_allowed) assert (!pslverr_o);

    // Commit only from an ARM write or a session
    if (commit_o) assert (bist_commit_i || arm_write);
    if (disarm_o) assert (bist_end_i || disarm_write);
    if (commit_o) assert (!disarm_o);

    // Active set
    if (started_q && !copy_q) assert (active.single_shot == active_q.single_shot);
    if (started_q && !copy_q) assert (active_rest == active_rest_q);
    if (started_q && step_q) assert (epoch_o != epoch_q);
`ifdef LVT_FV_SHADOW
    // Stored values, which k-induction cannot bound without the register contents
    if (read_done && mapped) assert ((prdata_o & ~defined) == '0);
    if (read_done && paddr_i[11:2] == 10'h000) assert (prdata_o == 32'h4C56_5401);
    if (read_done && shadow_known) assert (prdata_o == shadow_read);
    if (started_q && copy_q) begin
      assert (holdoff_cfg_o == expect_holdoff_q);
      assert (branch_cfg_o[0][0] == expect_branch_q);
      assert (counter_cfg_o[0].state == expect_counter_state_q);
      assert (counter_cfg_o[0].cond == expect_counter_cond_q);
      assert (counter_cfg_o[0].limit == expect_counter_limit_q);
      assert (single_shot_o == expect_single_q);
    end
`endif
  end

`else
  // SIMULATION
  p_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> pready_o)
  else $error("%m: wait state out of reset");

  p_rdata_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_access |-> prdata_o == '0)
  else $error("%m: read data outside a read access");

  p_error_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> !pslverr_o)
  else $error("%m: PSLVERR outside an access");

  p_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done && !mapped |-> pslverr_o)
  else $error("%m: unmapped address %h without PSLVERR", paddr_i);

  p_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && mapped && !error_allowed |-> !pslverr_o)
  else $error("%m: PSLVERR on mapped address %h", paddr_i);

  p_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_done && mapped |-> (prdata_o & ~defined) == '0)
  else $error("%m: reserved bits set in a read of %h", paddr_i);

  p_shadow_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_done && shadow_known |-> prdata_o == shadow_read)
  else $error("%m: shadow read of %h differs", paddr_i);

  p_commit_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o |-> bist_commit_i || arm_write)
  else $error("%m: commit without an ARM write");

  p_disarm_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disarm_o |-> bist_end_i || disarm_write)
  else $error("%m: disarm without a DISARM write");

  p_active_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && !(commit_o && !bist_commit_i) |=> active_rest == $past(
      active_rest
  ))
  else $error("%m: active set changed without a commit");

  p_mode_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && !(commit_o && !bist_commit_i)
      |=> single_shot_o == $past(
      single_shot_o
  ))
  else $error("%m: active MODE changed without a commit");

  p_active_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_o && !bist_commit_i |=> holdoff_cfg_o == $past(
      expect_holdoff
  ) && branch_cfg_o[0][0] == $past(
      expect_branch
  ) && single_shot_o == $past(
      mode_q[0]
  ) && counter_cfg_o[0].limit == $past(
      expect_counter_limit
  ))
  else $error("%m: commit did not copy the shadows");

  p_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o |=> epoch_o != $past(epoch_o))
  else $error("%m: commit without a new epoch");
`endif

endmodule
