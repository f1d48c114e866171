// Trigger sequencer with its per-slot local controllers.
module lvt_seq
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned SPC = 16,
    parameter int unsigned NUM_STATES = 8,
    parameter int unsigned NUM_COUNTERS = 4,
    parameter int unsigned NUM_TIMERS = 2,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    // The assertion macros use rst_ni in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic commit_i,
    input logic disarm_i,
    input logic [EpochW-1:0] epoch_i,
    input logic single_shot_i,
    input branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_i,
    input counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_i,
    input timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_i,
    input holdoff_cfg_t holdoff_cfg_i,
    input slot_cfg_t [NUM_SLOTS-1:0] slot_cfg_i,
    input cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_i,
    input word_tag_t tag_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_i,
    input field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_i,
    output word_tag_t tag_o,
    output logic trigger_o,
    output logic [PosW-1:0] trig_pos_o,
    output logic [StateW-1:0] trig_state_o,
    output logic [SourceW-1:0] trig_source_o,
    output field_id_e trig_field_o,
    output logic rearm_o,
    output logic [PosW-1:0] rearm_pos_o,
    output arm_state_e arm_state_o,
    output logic [StateW-1:0] state_o,
    output logic overrun_o,
    output logic [NUM_SLOTS-1:0] slot_enable_o
);

  `include "lvt_assert.svh"

  localparam int unsigned CntW = $clog2(SPC + 2);  // 0 to SPC + 1
  localparam int unsigned EntryPosW = PosW + 1;  // entry position 0 to SPC
  localparam int unsigned EntryW = 1 + EntryPosW + 1 + StateW + CondW;
  localparam int unsigned StepW = $clog2(SeqSteps + 1);
  localparam int unsigned CondSlots = 2 ** CondW;
  localparam int unsigned StateSlots = 2 ** StateW;
  localparam int unsigned PosSlots = 2 ** PosW;
  localparam logic [CntW-1:0] LeftNone = CntW'(SPC + 1);
  localparam logic [TimeW-1:0] SpcTime = TimeW'(SPC);

  typedef struct packed {
    logic                 valid;
    logic [EntryPosW-1:0] after;
    logic                 trigger;
    logic [StateW-1:0]    next;
    logic [CondW-1:0]     src_cond;
  } entry_t;

  // SLOT CONTROLLERS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lvt_seq_slot_ctrl #(
        .SLOT(s),
        .NUM_CONDITIONS(NUM_CONDITIONS)
    ) u_slot_ctrl (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .proto_i(slot_cfg_i[s].proto),
        .cond_cfg_i(cond_cfg_i),
        .enable_o(slot_enable_o[s])
    );
  end

  // STAGE A: PREFIX COUNTS AND FIRST-BRANCH TABLE

  logic [CondSlots-1:0][SPC-1:0] fire_pad;
  logic [NUM_COUNTERS-1:0][SPC-1:0] count_fire;
  logic [NUM_COUNTERS-1:0][SPC-1:0][CntW-1:0] count_prefix;
  logic [SPC-1:0] hold_fire;
  logic [SPC-1:0][CntW-1:0] hold_prefix;

  always_comb begin
    fire_pad = '0;
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      fire_pad[c] = fire_i[c];
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_fire[k] = fire_pad[counter_cfg_i[k].cond];
    end
    hold_fire = fire_pad[holdoff_cfg_i.cond];
  end

  // Prefix counts are independent popcounts, to keep a ripple chain out of the table stage.
  for (genvar p = 0; p < SPC; p++) begin : g_prefix
    localparam logic [SPC-1:0] Upto = SPC'((64'd1 << (p + 1)) - 64'd1);
    for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
      assign count_prefix[k][p] = CntW'($countones(count_fire[k] & Upto));
    end
    assign hold_prefix[p] = CntW'($countones(hold_fire & Upto));
  end

  logic [NUM_STATES-1:0][SPC-1:0][EntryW-1:0] table_d;

  lvt_seq_table #(
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .SPC(SPC)
  ) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .branch_cfg_i(branch_cfg_i),
      .counter_cfg_i(counter_cfg_i),
      .timer_cfg_i(timer_cfg_i),
      .fire_i(fire_i),
      .count_fire_i(count_fire),
      .count_prefix_i(count_prefix),
      .entry_o(table_d)
  );

  word_tag_t tag_a_q;
  logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_a_q;
  logic [NUM_COUNTERS-1:0][SPC-1:0] count_fire_a_q;
  logic [NUM_COUNTERS-1:0][SPC-1:0][CntW-1:0] count_prefix_a_q;
  logic [SPC-1:0] hold_fire_a_q;
  logic [SPC-1:0][CntW-1:0] hold_prefix_a_q;
  logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_a_q;
  field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_a_q;
  logic [NUM_STATES-1:0][SPC-1:0][EntryW-1:0] table_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_a_q <= '0;
      fire_a_q <= '0;
      count_fire_a_q <= '0;
      count_prefix_a_q <= '0;
      hold_fire_a_q <= '0;
      hold_prefix_a_q <= '0;
      source_a_q <= '0;
      field_a_q <= {(NUM_CONDITIONS * SPC) {FIELD_NONE}};
      table_a_q <= '0;
    end else begin
      tag_a_q <= tag_i;
      fire_a_q <= fire_i;
      count_fire_a_q <= count_fire;
      count_prefix_a_q <= count_prefix;
      hold_fire_a_q <= hold_fire;
      hold_prefix_a_q <= hold_prefix;
      source_a_q <= source_i;
      field_a_q <= field_i;
      table_a_q <= table_d;
    end
  end

  // STAGE B: SEQUENCER LOOP

  arm_state_e arm_q, arm_d;
  logic [StateW-1:0] state_q, state_d;
  logic fresh_q, fresh_d;  // state entered at sample 0 of the next valid word
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_rem_q, count_rem_d;
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_q, count_left_d;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_rem_q, timer_rem_d;
  logic [NUM_TIMERS-1:0] timer_passed_q, timer_passed_d;
  logic [NUM_TIMERS-1:0] timer_here_q, timer_here_d;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_q, timer_pos_d;
  logic [TimeW-1:0] hold_rem_q, hold_rem_d;
  logic hold_passed_q, hold_passed_d;
  logic hold_here_q, hold_here_d;
  logic [PosW-1:0] hold_pos_q, hold_pos_d;
  logic [LimitW-1:0] hold_events_q, hold_events_d;
  logic [CntW-1:0] hold_left_q, hold_left_d;

  logic word_ok;
  assign word_ok = tag_a_q.valid && (tag_a_q.epoch == epoch_i) && !commit_i && !disarm_i;

  // First step of a carried-over state
  logic first_valid;
  logic [EntryPosW-1:0] first_after;
  logic first_trigger;
  logic [StateW-1:0] first_next;
  logic first_src_timer;
  logic [CondW-1:0] first_src_index;

  lvt_seq_first #(
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .SPC(SPC)
  ) u_first (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_i(state_q),
      .branch_cfg_i(branch_cfg_i),
      .counter_cfg_i(counter_cfg_i),
      .timer_cfg_i(timer_cfg_i),
      .fire_i(fire_a_q),
      .count_fire_i(count_fire_a_q),
      .count_prefix_i(count_prefix_a_q),
      .count_left_i(count_left_q),
      .timer_here_i(timer_here_q),
      .timer_pos_i(timer_pos_q),
      .timer_passed_i(timer_passed_q),
      .valid_o(first_valid),
      .after_o(first_after),
      .trigger_o(first_trigger),
      .next_o(first_next),
      .src_timer_o(first_src_timer),
      .src_index_o(first_src_index)
  );

  // Holdoff exit
  // With event holdoff the N-th event at q allows the exit from q + 1, and the time floor
  // (trigger + SPC) is kept in the holdoff timer. An N-th event on the last position exits
  // at sample 0 of the next word through hold_left_q == 0.
  logic hold_exit;
  logic [PosW-1:0] hold_exit_pos;

  always_comb begin
    logic event_ok;
    logic [EntryPosW-1:0] event_pos;
    logic floor_ok;
    logic [PosW-1:0] floor_pos;

    event_ok  = 1'b0;
    event_pos = '0;
    if (hold_left_q == '0) begin
      event_ok = 1'b1;
    end else begin
      for (int p = SPC - 1; p >= 0; p--) begin
        if (hold_fire_a_q[p] && (hold_prefix_a_q[p] == hold_left_q)) begin
          event_ok  = p < SPC - 1;
          event_pos = EntryPosW'(p + 1);
        end
      end
    end
    floor_ok  = hold_passed_q || hold_here_q;
    floor_pos = hold_passed_q ? '0 : hold_pos_q;

    if (holdoff_cfg_i.by_events) begin
      hold_exit = event_ok && floor_ok;
      hold_exit_pos = (event_pos > EntryPosW'(floor_pos)) ? event_pos[PosW-1:0] : floor_pos;
    end else begin
      hold_exit = hold_here_q;
      hold_exit_pos = hold_pos_q;
    end
  end

  // Loop: first step, then table lookups
  entry_t [StateSlots-1:0][PosSlots-1:0] table_pad;

  always_comb begin
    table_pad = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int r = 0; r < SPC; r++) begin
        table_pad[s][r] = table_a_q[s][r];
      end
    end
  end

  function automatic entry_t lookup(input logic [StateW-1:0] state,
                                    input logic [EntryPosW-1:0] entry_pos);
    if (entry_pos < EntryPosW'(SPC)) begin
      lookup = table_pad[state][entry_pos[PosW-1:0]];
    end else begin
      lookup = '0;
    end
  endfunction

  logic loop_trigger;
  logic [EntryPosW-1:0] loop_trig_after;
  logic [PosW-1:0] loop_trig_pos;
  logic [StateW-1:0] loop_trig_state;
  logic loop_src_timer;
  logic [CondW-1:0] loop_src_index;
  logic loop_rearm;
  logic loop_entered;
  logic [EntryPosW-1:0] loop_entry_pos;
  logic [StateW-1:0] loop_state;
  logic loop_overrun;
  logic [StepW-1:0] loop_steps;
  logic [StepW-1:0] loop_triggers;

  always_comb begin
    logic running;
    entry_t step;
    logic step_timer;
    logic [CondW-1:0] step_index;

    running = 1'b1;
    loop_trigger = 1'b0;
    loop_trig_after = '0;
    loop_trig_state = '0;
    loop_src_timer = 1'b0;
    loop_src_index = '0;
    loop_rearm = 1'b0;
    loop_entered = 1'b0;
    loop_entry_pos = '0;
    loop_state = state_q;
    loop_overrun = 1'b0;
    loop_steps = '0;
    loop_triggers = '0;
    step = '0;
    step_timer = 1'b0;
    step_index = '0;

    // Step 1
    unique case (arm_q)
      ARM_ARMED: begin
        if (fresh_q) begin
          step = lookup(state_q, '0);
          step_index = step.src_cond;
        end else begin
          step.valid = first_valid;
          step.after = first_after;
          step.trigger = first_trigger;
          step.next = first_next;
          step_timer = first_src_timer;
          step_index = first_src_index;
        end
      end
      ARM_HOLDOFF: begin
        running = 1'b0;
        if (hold_exit) begin
          running = 1'b1;
          loop_rearm = 1'b1;
          loop_steps = StepW'(1);
          loop_state = '0;
          loop_entered = 1'b1;
          loop_entry_pos = EntryPosW'(hold_exit_pos);
          step = lookup('0, EntryPosW'(hold_exit_pos));
          step_index = step.src_cond;
        end
      end
      default: running = 1'b0;
    endcase

    // Steps up to SeqSteps, then the overrun probe
    for (int i = 0; i < SeqSteps; i++) begin
      if (running && step.valid) begin
        if (loop_steps == StepW'(SeqSteps)) begin
          loop_overrun = 1'b1;
          running = 1'b0;
        end else begin
          loop_steps = loop_steps + StepW'(1);
          if (step.trigger) begin
            loop_trigger = 1'b1;
            loop_triggers = loop_triggers + StepW'(1);
            loop_trig_after = step.after;
            loop_trig_state = loop_state;
            loop_src_timer = step_timer;
            loop_src_index = step_index;
            running = 1'b0;
          end else begin
            loop_state = step.next;
            loop_entered = 1'b1;
            loop_entry_pos = step.after;
            step = lookup(loop_state, loop_entry_pos);
            step_timer = 1'b0;
            step_index = step.src_cond;
          end
        end
      end else begin
        running = 1'b0;
      end
    end
    if (running && step.valid && (loop_steps == StepW'(SeqSteps))) begin
      loop_overrun = 1'b1;
    end
  end

  assign loop_trig_pos = PosW'(loop_trig_after - EntryPosW'(1));

  // STAGE B: STATE AND WIDE REGISTER UPDATE

  // Word totals and suffix counts
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_total;
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_suffix;  // firings at and after the entry position
  logic [CntW-1:0] hold_total;
  logic [CntW-1:0] hold_after_trigger;  // firings after the trigger position

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_total[k]  = count_prefix_a_q[k][SPC-1];
      count_suffix[k] = count_total[k];
      for (int r = 1; r <= SPC; r++) begin
        if (loop_entered && (loop_entry_pos == EntryPosW'(r))) begin
          count_suffix[k] = count_total[k] - count_prefix_a_q[k][r-1];
        end
      end
    end
    hold_total = hold_prefix_a_q[SPC-1];
    hold_after_trigger = hold_total;
    for (int p = 0; p < SPC; p++) begin
      if (loop_trig_pos == PosW'(p)) hold_after_trigger = hold_total - hold_prefix_a_q[p];
    end
  end

  function automatic logic [CntW-1:0] saturate_left(input logic [LimitW-1:0] remaining);
    saturate_left = (remaining > LimitW'(SPC)) ? LeftNone : CntW'(remaining);
  endfunction

  function automatic logic [LimitW-1:0] subtract_floor(input logic [LimitW-1:0] value,
                                                       input logic [CntW-1:0] amount);
    subtract_floor = (value > LimitW'(amount)) ? value - LimitW'(amount) : '0;
  endfunction

  always_comb begin
    logic armed_after;
    logic entry_based;
    logic [EntryPosW-1:0] entry_pos;
    logic [TimeW-1:0] hold_base;

    arm_d = arm_q;
    state_d = state_q;
    fresh_d = fresh_q;
    count_rem_d = count_rem_q;
    count_left_d = count_left_q;
    timer_rem_d = timer_rem_q;
    timer_passed_d = timer_passed_q;
    timer_here_d = timer_here_q;
    timer_pos_d = timer_pos_q;
    hold_rem_d = hold_rem_q;
    hold_passed_d = hold_passed_q;
    hold_here_d = hold_here_q;
    hold_pos_d = hold_pos_q;
    hold_events_d = hold_events_q;
    hold_left_d = hold_left_q;

    armed_after = 1'b0;
    entry_based = loop_entered || fresh_q;
    entry_pos = loop_entered ? loop_entry_pos : '0;
    hold_base = holdoff_cfg_i.by_events ? SpcTime : holdoff_cfg_i.length;

    if (disarm_i) begin
      arm_d   = ARM_DISARMED;
      state_d = '0;
      fresh_d = 1'b0;
    end else if (commit_i) begin
      arm_d   = ARM_ARMED;
      state_d = '0;
      fresh_d = 1'b1;
    end else if (word_ok) begin
      if (loop_trigger) begin
        arm_d = single_shot_i ? ARM_DONE : ARM_HOLDOFF;
        state_d = '0;
        fresh_d = 1'b0;
        hold_rem_d = hold_base - SpcTime + TimeW'(loop_trig_pos);
        hold_passed_d = 1'b0;
        hold_events_d = subtract_floor(holdoff_cfg_i.events, hold_after_trigger);
      end else if (arm_q == ARM_ARMED || loop_rearm) begin
        armed_after = 1'b1;
        arm_d = ARM_ARMED;
        state_d = loop_state;
        fresh_d = loop_overrun;
      end else if (arm_q == ARM_HOLDOFF) begin
        hold_passed_d = hold_passed_q || (hold_rem_q < SpcTime);
        hold_rem_d = (hold_rem_q < SpcTime) ? '0 : hold_rem_q - SpcTime;
        hold_events_d = subtract_floor(hold_events_q, hold_total);
      end
    end

    // Counters and timers follow the state that holds at the end of the word
    if (armed_after) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (entry_based) begin
          count_rem_d[k] = subtract_floor(counter_cfg_i[k].limit, count_suffix[k]);
        end else begin
          count_rem_d[k] = subtract_floor(count_rem_q[k], count_total[k]);
        end
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (entry_based) begin
          timer_rem_d[t] = timer_cfg_i[t].length - SpcTime + TimeW'(entry_pos);
          timer_passed_d[t] = 1'b0;
        end else begin
          timer_passed_d[t] = timer_passed_q[t] || (timer_rem_q[t] < SpcTime);
          timer_rem_d[t] = (timer_rem_q[t] < SpcTime) ? '0 : timer_rem_q[t] - SpcTime;
        end
      end
    end

    // Small values for the next word
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_left_d[k] = saturate_left(count_rem_d[k]);
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_here_d[t] = !timer_passed_d[t] && (timer_rem_d[t] < SpcTime);
      timer_pos_d[t]  = PosW'(timer_rem_d[t]);
    end
    hold_here_d = !hold_passed_d && (hold_rem_d < SpcTime);
    hold_pos_d  = PosW'(hold_rem_d);
    hold_left_d = saturate_left(hold_events_d);
  end

  // Record source
  logic [CondSlots-1:0][SPC-1:0][SourceW-1:0] source_pad;
  field_id_e [CondSlots-1:0][SPC-1:0] field_pad;
  logic [SourceW-1:0] trig_source_d;
  field_id_e trig_field_d;

  always_comb begin
    source_pad = '0;
    field_pad  = {(CondSlots * SPC) {FIELD_NONE}};
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      source_pad[c] = source_a_q[c];
      field_pad[c]  = field_a_q[c];
    end
    if (loop_src_timer) begin
      trig_source_d = SrcTimer0 + SourceW'(loop_src_index[0]);
      trig_field_d  = loop_src_index[0] ? TIMER1 : TIMER0;
    end else begin
      trig_source_d = source_pad[loop_src_index][loop_trig_pos];
      trig_field_d  = field_pad[loop_src_index][loop_trig_pos];
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= ARM_DISARMED;
      state_q <= '0;
      fresh_q <= 1'b0;
      count_rem_q <= '0;
      count_left_q <= '0;
      timer_rem_q <= '0;
      timer_passed_q <= '0;
      timer_here_q <= '0;
      timer_pos_q <= '0;
      hold_rem_q <= '0;
      hold_passed_q <= 1'b0;
      hold_here_q <= 1'b0;
      hold_pos_q <= '0;
      hold_events_q <= '0;
      hold_left_q <= '0;
      tag_o <= '0;
      trigger_o <= 1'b0;
      trig_pos_o <= '0;
      trig_state_o <= '0;
      trig_source_o <= '0;
      trig_field_o <= FIELD_NONE;
      rearm_o <= 1'b0;
      rearm_pos_o <= '0;
      overrun_o <= 1'b0;
    end else begin
      arm_q <= arm_d;
      state_q <= state_d;
      fresh_q <= fresh_d;
      count_rem_q <= count_rem_d;
      count_left_q <= count_left_d;
      timer_rem_q <= timer_rem_d;
      timer_passed_q <= timer_passed_d;
      timer_here_q <= timer_here_d;
      timer_pos_q <= timer_pos_d;
      hold_rem_q <= hold_rem_d;
      hold_passed_q <= hold_passed_d;
      hold_here_q <= hold_here_d;
      hold_pos_q <= hold_pos_d;
      hold_events_q <= hold_events_d;
      hold_left_q <= hold_left_d;
      tag_o <= tag_a_q;
      trigger_o <= word_ok && loop_trigger;
      rearm_o <= word_ok && loop_rearm;
      overrun_o <= word_ok && loop_overrun;
      if (word_ok && loop_trigger) begin
        trig_pos_o <= loop_trig_pos;
        trig_state_o <= loop_trig_state;
        trig_source_o <= trig_source_d;
        trig_field_o <= trig_field_d;
      end
      if (word_ok && loop_rearm) begin
        rearm_pos_o <= hold_exit_pos;
      end
    end
  end

  assign arm_state_o = arm_q;
  assign state_o = state_q;

  // ASSERTIONS

  `LVT_ASSERT(ArmStateKnown, !$isunknown(arm_q))
  if (NUM_STATES < StateSlots) begin : g_state_range
    `LVT_ASSERT(StateInRange, state_q < StateW'(NUM_STATES))
  end
  `LVT_ASSERT(PseudoStateHoldsZero, arm_q != ARM_ARMED |-> state_q == '0)
  `LVT_ASSERT(TriggerOnlyArmed, word_ok && loop_trigger |-> arm_q == ARM_ARMED || loop_rearm)
  `LVT_ASSERT(OneTriggerPerWord, loop_triggers <= StepW'(1))
  `LVT_ASSERT(StepsPerWord, loop_steps <= StepW'(SeqSteps))
  `LVT_ASSERT(OverrunNeedsFullWord, loop_overrun |-> loop_steps == StepW'(SeqSteps))
  `LVT_ASSERT(TriggerWithValidTag, trigger_o |-> tag_o.valid)
  `LVT_ASSERT(NoResultAfterFlush, commit_i || disarm_i |=> !trigger_o && !rearm_o)

endmodule
