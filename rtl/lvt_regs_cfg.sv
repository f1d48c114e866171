// Shadow and active configuration registers with their APB decode.
module lvt_regs_cfg
  import lvt_pkg::*;
  import lvt_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 16,
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_STATES     = 8,
    parameter int unsigned NUM_COUNTERS   = 4,
    parameter int unsigned NUM_TIMERS     = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus side
    input  logic                 write_en_i,
    input  logic [WordAddrW-1:0] word_addr_i,
    input  logic [         31:0] wdata_i,
    input  logic [          3:0] strb_i,
    input  logic                 commit_i,
    output logic                 hit_o,
    output logic [         31:0] rdata_o,
    output logic                 legal_o,
    output logic [    AddrW-1:0] fail_addr_o,

    // Active configuration
    output logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_o,
    output qual_cfg_t    [ NumQualifiers-1:0]                     qual_cfg_o,
    output slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_cfg_o,
    output cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_o,
    output cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_cfg_o,
    output branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_cfg_o,
    output counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_cfg_o,
    output timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_cfg_o,
    output holdoff_cfg_t                                          holdoff_cfg_o
);

  `include "lvt_assert.svh"

  // CONSTANTS
  localparam logic [MaxChannels-1:0] ChannelMask = MaxChannels'((1 << NUM_CHANNELS) - 1);
  localparam logic [MaxSlots-1:0] SlotMask = MaxSlots'((1 << NUM_SLOTS) - 1);

  localparam logic [PeriodW-1:0] PeriodReset = {PeriodIntW'(8), FracW'(0)};
  localparam logic [PeriodW-1:0] SampleReset = {PeriodIntW'(4), FracW'(0)};
  localparam logic [TimeW-1:0] LengthReset = TimeW'(16);

  localparam slot_cfg_t SlotReset = '{
      proto: PROTO_OFF,
      line_channel: '0,
      line_invert: '0,
      period: PeriodReset,
      sample_point: SampleReset,
      sjw: SjwW'(1),
      uart_data_bits: 4'd8,
      uart_parity: PARITY_NONE,
      uart_stop2: 1'b0,
      spi_word_bits: 6'd8,
      spi_msb_first: 1'b0,
      spi_cpol: 1'b0,
      spi_cpha: 1'b0,
      spi_cs_high: 1'b0,
      lin_enhanced: 1'b0,
      can_reserved: 1'b0
  };

  localparam qual_cfg_t QualReset = '{
      kind: QUAL_OFF,
      clock_channel: '0,
      clock_falling: 1'b0,
      data_mask: '0,
      setup: '0,
      hold: '0,
      pulse_channel: '0,
      pulse_low: 1'b0,
      pulse_mode: PULSE_LESS,
      pulse_min: '0,
      pulse_max: '0
  };

  localparam cmp_cfg_t CmpReset = '{
      enable: 1'b0,
      kind: CMP_MASK_EQ,
      field: FIELD_NONE,
      occ_any: 1'b0,
      occurrence: '0,
      format: 1'b0,
      a: '0,
      b: '0
  };

  localparam branch_cfg_t BranchReset = '{
      enable: 1'b0,
      kind: BR_COND,
      index: '0,
      window: WIN_NONE,
      window_timer: 1'b0,
      action: ACT_ADVANCE,
      target: '0
  };

  localparam counter_cfg_t CounterReset = '{state: '0, cond: '0, limit: LimitW'(1)};
  localparam timer_cfg_t TimerReset = '{state: '0, length: LengthReset};
  localparam holdoff_cfg_t HoldoffReset = '{
      by_events: 1'b0,
      cond: '0,
      length: LengthReset,
      events: LimitW'(1)
  };


  // SHADOW AND ACTIVE STATE
  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_sh_d;
  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_sh_q;
  logic         [  NUM_CHANNELS-1:0][       GlitchW-1:0] glitch_act_q;
  qual_cfg_t    [ NumQualifiers-1:0]                     qual_sh_d;
  qual_cfg_t    [ NumQualifiers-1:0]                     qual_sh_q;
  qual_cfg_t    [ NumQualifiers-1:0]                     qual_act_q;
  slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_sh_d;
  slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_sh_q;
  slot_cfg_t    [     NUM_SLOTS-1:0]                     slot_act_q;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_sh_d;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_sh_q;
  cmp_cfg_t     [     NUM_SLOTS-1:0][NumComparators-1:0] cmp_act_q;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_sh_d;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_sh_q;
  cond_cfg_t    [NUM_CONDITIONS-1:0]                     cond_act_q;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_sh_d;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_sh_q;
  branch_cfg_t  [    NUM_STATES-1:0][   NumBranches-1:0] branch_act_q;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_sh_d;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_sh_q;
  counter_cfg_t [  NUM_COUNTERS-1:0]                     counter_act_q;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_sh_d;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_sh_q;
  timer_cfg_t   [    NUM_TIMERS-1:0]                     timer_act_q;
  holdoff_cfg_t                                          holdoff_sh_d;
  holdoff_cfg_t                                          holdoff_sh_q;
  holdoff_cfg_t                                          holdoff_act_q;

  // RANGE CHECK
  lvt_regs_check #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .SPC           (SPC),
      .NUM_SLOTS     (NUM_SLOTS),
      .NUM_STATES    (NUM_STATES),
      .NUM_COUNTERS  (NUM_COUNTERS),
      .NUM_TIMERS    (NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .glitch_i     (glitch_sh_q),
      .qual_cfg_i   (qual_sh_q),
      .slot_cfg_i   (slot_sh_q),
      .cmp_cfg_i    (cmp_sh_q),
      .branch_cfg_i (branch_sh_q),
      .counter_cfg_i(counter_sh_q),
      .timer_cfg_i  (timer_sh_q),
      .holdoff_cfg_i(holdoff_sh_q),
      .legal_o      (legal_o),
      .fail_addr_o  (fail_addr_o)
  );

  // ADDRESS DECODE
  logic [  NUM_CHANNELS-1:0]                                  glitch_hit;
  logic [ NumQualifiers-1:0][      QualRegs-1:0]              qual_hit;
  logic [     NUM_SLOTS-1:0][      SlotRegs-1:0]              slot_hit;
  logic [     NUM_SLOTS-1:0][NumComparators-1:0][CmpRegs-1:0] cmp_hit;
  logic [NUM_CONDITIONS-1:0][      CondRegs-1:0]              cond_hit;
  logic [    NUM_STATES-1:0][   NumBranches-1:0]              branch_hit;
  logic [  NUM_COUNTERS-1:0][   CounterRegs-1:0]              counter_hit;
  logic [    NUM_TIMERS-1:0][     TimerRegs-1:0]              timer_hit;
  logic [   HoldoffRegs-1:0]                                  holdoff_hit;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      glitch_hit[ch] = word_addr_i == word_of(GlitchBase + GlitchStride * ch);
    end
    for (int q = 0; q < NumQualifiers; q++) begin
      for (int r = 0; r < QualRegs; r++) begin
        qual_hit[q][r] = word_addr_i == word_of(QualBase + QualStride * q + 4 * r);
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int r = 0; r < SlotRegs; r++) begin
        slot_hit[s][r] = word_addr_i == word_of(SlotBase + SlotStride * s + 4 * r);
      end
      for (int c = 0; c < NumComparators; c++) begin
        for (int r = 0; r < CmpRegs; r++) begin
          cmp_hit[s][c][r] = word_addr_i ==
              word_of(CmpBase + CmpSlotStride * s + CmpStride * c + 4 * r);
        end
      end
    end
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      for (int r = 0; r < CondRegs; r++) begin
        cond_hit[k][r] = word_addr_i == word_of(CondBase + CondStride * k + 4 * r);
      end
    end
    for (int st = 0; st < NUM_STATES; st++) begin
      for (int b = 0; b < NumBranches; b++) begin
        branch_hit[st][b] = word_addr_i ==
            word_of(BranchBase + BranchStateStride * st + BranchStride * b);
      end
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      for (int r = 0; r < CounterRegs; r++) begin
        counter_hit[k][r] = word_addr_i == word_of(CounterBase + CounterStride * k + 4 * r);
      end
    end
    for (int k = 0; k < NUM_TIMERS; k++) begin
      for (int r = 0; r < TimerRegs; r++) begin
        timer_hit[k][r] = word_addr_i == word_of(TimerBase + TimerStride * k + 4 * r);
      end
    end
    for (int r = 0; r < HoldoffRegs; r++) begin
      holdoff_hit[r] = word_addr_i == word_of(HoldoffBase + 4 * r);
    end
  end

  assign hit_o = |{glitch_hit, qual_hit, slot_hit, cmp_hit, cond_hit, branch_hit, counter_hit,
                   timer_hit, holdoff_hit};

  // READ
  always_comb begin
    rdata_o = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (glitch_hit[ch]) rdata_o = rdata_o | 32'(glitch_sh_q[ch]);
    end
    for (int q = 0; q < NumQualifiers; q++) begin
      for (int r = 0; r < QualRegs; r++) begin
        if (qual_hit[q][r]) rdata_o = rdata_o | qual_image(qual_sh_q[q], r);
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int r = 0; r < SlotRegs; r++) begin
        if (slot_hit[s][r]) rdata_o = rdata_o | slot_image(slot_sh_q[s], r);
      end
      for (int c = 0; c < NumComparators; c++) begin
        for (int r = 0; r < CmpRegs; r++) begin
          if (cmp_hit[s][c][r]) rdata_o = rdata_o | cmp_image(cmp_sh_q[s][c], r);
        end
      end
    end
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      for (int r = 0; r < CondRegs; r++) begin
        if (cond_hit[k][r]) rdata_o = rdata_o | cond_image(cond_sh_q[k], r);
      end
    end
    for (int st = 0; st < NUM_STATES; st++) begin
      for (int b = 0; b < NumBranches; b++) begin
        if (branch_hit[st][b]) rdata_o = rdata_o | branch_image(branch_sh_q[st][b]);
      end
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      for (int r = 0; r < CounterRegs; r++) begin
        if (counter_hit[k][r]) rdata_o = rdata_o | counter_image(counter_sh_q[k], r);
      end
    end
    for (int k = 0; k < NUM_TIMERS; k++) begin
      for (int r = 0; r < TimerRegs; r++) begin
        if (timer_hit[k][r]) rdata_o = rdata_o | timer_image(timer_sh_q[k], r);
      end
    end
    for (int r = 0; r < HoldoffRegs; r++) begin
      if (holdoff_hit[r]) rdata_o = rdata_o | holdoff_image(holdoff_sh_q, r);
    end
  end

  // SHADOW WRITES
  // The read word of the addressed register is its current image, so one byte merge
  // serves every register.
  logic [31:0] merged;

  assign merged = merge(rdata_o, wdata_i, strb_i);

  always_comb begin
    glitch_sh_d  = glitch_sh_q;
    qual_sh_d    = qual_sh_q;
    slot_sh_d    = slot_sh_q;
    cmp_sh_d     = cmp_sh_q;
    cond_sh_d    = cond_sh_q;
    branch_sh_d  = branch_sh_q;
    counter_sh_d = counter_sh_q;
    timer_sh_d   = timer_sh_q;
    holdoff_sh_d = holdoff_sh_q;

    if (write_en_i) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (glitch_hit[ch]) glitch_sh_d[ch] = merged[GlitchW-1:0];
      end
      for (int q = 0; q < NumQualifiers; q++) begin
        for (int r = 0; r < QualRegs; r++) begin
          if (qual_hit[q][r]) qual_sh_d[q] = qual_write(qual_sh_q[q], r, merged, ChannelMask);
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int r = 0; r < SlotRegs; r++) begin
          if (slot_hit[s][r]) slot_sh_d[s] = slot_write(slot_sh_q[s], r, merged);
        end
        for (int c = 0; c < NumComparators; c++) begin
          for (int r = 0; r < CmpRegs; r++) begin
            if (cmp_hit[s][c][r]) cmp_sh_d[s][c] = cmp_write(cmp_sh_q[s][c], r, merged);
          end
        end
      end
      for (int k = 0; k < NUM_CONDITIONS; k++) begin
        for (int r = 0; r < CondRegs; r++) begin
          if (cond_hit[k][r]) cond_sh_d[k] = cond_write(cond_sh_q[k], r, merged, SlotMask);
        end
      end
      for (int st = 0; st < NUM_STATES; st++) begin
        for (int b = 0; b < NumBranches; b++) begin
          if (branch_hit[st][b]) branch_sh_d[st][b] = branch_write(merged);
        end
      end
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        for (int r = 0; r < CounterRegs; r++) begin
          if (counter_hit[k][r]) counter_sh_d[k] = counter_write(counter_sh_q[k], r, merged);
        end
      end
      for (int k = 0; k < NUM_TIMERS; k++) begin
        for (int r = 0; r < TimerRegs; r++) begin
          if (timer_hit[k][r]) timer_sh_d[k] = timer_write(timer_sh_q[k], r, merged);
        end
      end
      for (int r = 0; r < HoldoffRegs; r++) begin
        if (holdoff_hit[r]) holdoff_sh_d = holdoff_write(holdoff_sh_q, r, merged);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        glitch_sh_q[ch]  <= '0;
        glitch_act_q[ch] <= '0;
      end
      for (int q = 0; q < NumQualifiers; q++) begin
        qual_sh_q[q]  <= QualReset;
        qual_act_q[q] <= QualReset;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_sh_q[s]  <= SlotReset;
        slot_act_q[s] <= SlotReset;
        for (int c = 0; c < NumComparators; c++) begin
          cmp_sh_q[s][c]  <= CmpReset;
          cmp_act_q[s][c] <= CmpReset;
        end
      end
      for (int k = 0; k < NUM_CONDITIONS; k++) begin
        cond_sh_q[k]  <= '0;
        cond_act_q[k] <= '0;
      end
      for (int st = 0; st < NUM_STATES; st++) begin
        for (int b = 0; b < NumBranches; b++) begin
          branch_sh_q[st][b]  <= BranchReset;
          branch_act_q[st][b] <= BranchReset;
        end
      end
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        counter_sh_q[k]  <= CounterReset;
        counter_act_q[k] <= CounterReset;
      end
      for (int k = 0; k < NUM_TIMERS; k++) begin
        timer_sh_q[k]  <= TimerReset;
        timer_act_q[k] <= TimerReset;
      end
      holdoff_sh_q  <= HoldoffReset;
      holdoff_act_q <= HoldoffReset;
    end else begin
      glitch_sh_q  <= glitch_sh_d;
      qual_sh_q    <= qual_sh_d;
      slot_sh_q    <= slot_sh_d;
      cmp_sh_q     <= cmp_sh_d;
      cond_sh_q    <= cond_sh_d;
      branch_sh_q  <= branch_sh_d;
      counter_sh_q <= counter_sh_d;
      timer_sh_q   <= timer_sh_d;
      holdoff_sh_q <= holdoff_sh_d;

      // Commit copies the shadows as they stand before this clock's write.
      if (commit_i) begin
        glitch_act_q  <= glitch_sh_q;
        qual_act_q    <= qual_sh_q;
        slot_act_q    <= slot_sh_q;
        cmp_act_q     <= cmp_sh_q;
        cond_act_q    <= cond_sh_q;
        branch_act_q  <= branch_sh_q;
        counter_act_q <= counter_sh_q;
        timer_act_q   <= timer_sh_q;
        holdoff_act_q <= holdoff_sh_q;
      end
    end
  end

  // OUTPUTS
  assign glitch_o      = glitch_act_q;
  assign qual_cfg_o    = qual_act_q;
  assign slot_cfg_o    = slot_act_q;
  assign cmp_cfg_o     = cmp_act_q;
  assign cond_cfg_o    = cond_act_q;
  assign branch_cfg_o  = branch_act_q;
  assign counter_cfg_o = counter_act_q;
  assign timer_cfg_o   = timer_act_q;
  assign holdoff_cfg_o = holdoff_act_q;

  // ASSERTIONS
  `LVT_ASSERT(a_commit_legal, commit_i |-> legal_o)
  `LVT_ASSERT(a_hit_in_config_space, hit_o |-> word_addr_i >= word_of(GlitchBase))
  `LVT_ASSERT(a_one_register_hit, $onehot0({glitch_hit, qual_hit, slot_hit, cmp_hit, cond_hit,
                                            branch_hit, counter_hit, timer_hit, holdoff_hit}))
  `LVT_ASSERT(a_active_holds, !$past(commit_i) |-> slot_act_q == $past(slot_act_q))

endmodule
