// Trigger sequencer with its per-slot local controllers.
module lvt_seq
  import lvt_pkg::*;
  import lvt_bist_pkg::RecMisrW;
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
    input logic test_i,  // self-test session running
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
    input word_tag_t line_tag_i,  // word on the bitrec input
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
    output logic step_overrun_o,  // word at the outputs would take more than SeqSteps branches
    output logic [NUM_SLOTS-1:0] slot_enable_o,  // for the word on the bitrec input
    output logic [NUM_SLOTS-1:0] slot_restart_o,  // for the word on the bitrec input
    output logic [NUM_SLOTS-1:0] slot_run_o,  // for the word at the outputs
    output logic [RecMisrW-1:0] test_obs_o  // self-test observation fold of the word at the outputs
);

  `include "lvt_assert.svh"

  localparam int unsigned CntW = $clog2(SPC + 2);  // 0 to SPC + 1
  localparam int unsigned TargetW = (StateW > CondW) ? StateW : CondW;
  localparam int unsigned EntryW = 1 + PosW + 1 + TargetW;
  localparam int unsigned CondSlots = 2 ** CondW;

  typedef struct packed {
    logic               valid;
    logic [PosW-1:0]    pos;
    logic               trigger;
    logic [TargetW-1:0] target;   // next state, or the source condition of a trigger
  } entry_t;

  // SLOT CONTROLLERS
  // The command goes out one clock after the ARM write, when the committed configuration is
  // the active one. ARM together with DISARM commits nothing.
  logic slot_commit_q;
  logic [NUM_SLOTS-1:0] slot_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_commit_q <= 1'b0;
    else slot_commit_q <= commit_i && !disarm_i;
  end

  // A session ends with a disarm while test_i is high, or at the latest when test_i falls.
  // Both send every slot to IDLE until the next commit, and every slot restarts, still idle,
  // at the next word of the current epoch. The disarm is taken a clock late, which keeps the
  // APB inputs out of the slot restart and bit recovery. It comes in the last clock of the
  // session, and the first word from the sample port reaches bit recovery four clocks after
  // the stop at the earliest.
  logic test_q;
  logic session_disarm_q;
  logic session_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q           <= 1'b0;
      session_disarm_q <= 1'b0;
    end else begin
      test_q           <= test_i;
      session_disarm_q <= disarm_i && test_i;
    end
  end

  assign session_stop = session_disarm_q || (test_q && !test_i);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_active[s] = 1'b0;
      for (int k = 0; k < NUM_CONDITIONS; k++) begin
        slot_active[s] = slot_active[s] || (cond_cfg_i[k].enable && cond_cfg_i[k].slot_mask[s]
            && (|cond_cfg_i[k].cmp_mask[s]));
      end
      slot_active[s] = slot_active[s] && (slot_cfg_i[s].proto != PROTO_OFF);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lvt_seq_slot_ctrl u_slot_ctrl (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .commit_i(slot_commit_q),
        .active_i(slot_active[s]),
        .test_i(test_i),
        .stop_i(session_stop),
        .epoch_i(epoch_i),
        .line_tag_i(line_tag_i),
        .enable_o(slot_enable_o[s]),
        .restart_o(slot_restart_o[s]),
        .run_o(slot_run_o[s])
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

  // The loop reads its configuration from a local copy, one clock behind the active set, so
  // that no configuration wire enters the loop late. Words of a new epoch reach the loop
  // many clocks after the commit, so they always see the copy of their own configuration.
  branch_cfg_t [NUM_STATES-1:0][NumBranches-1:0] branch_cfg_q;
  lvt_seq_pkg::branch_sel_t [NUM_STATES-1:0][NumBranches-1:0] branch_sel_d, branch_sel_q;
  counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_q;
  timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_q;
  logic hold_by_events_q;

  // The action and target of a branch are not operands, so their bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lvt_seq_pkg::branch_sel_t decode_branch(input branch_cfg_t branch);
    /* verilator lint_on UNUSEDSIGNAL */
    decode_branch = '0;
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      decode_branch.cond[c] = branch.enable && branch.kind == BR_COND && branch.index == CondW'(c);
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      decode_branch.counter[k] = branch.enable && branch.kind == BR_COUNTER
          && branch.index == CondW'(k);
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      decode_branch.timeout[t] = branch.enable && branch.kind == BR_TIMEOUT
          && branch.index == CondW'(t);
      decode_branch.window_in[t] = branch.window == WIN_WITHIN && branch.window_timer == 1'(t);
      decode_branch.window_after[t] = branch.window == WIN_AFTER && branch.window_timer == 1'(t);
    end
    decode_branch.no_window = branch.window == WIN_NONE;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int b = 0; b < NumBranches; b++) begin
        branch_sel_d[s][b] = decode_branch(branch_cfg_i[s][b]);
      end
    end
  end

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
      branch_cfg_q <= '0;
      branch_sel_q <= '0;
      counter_cfg_q <= '0;
      timer_cfg_q <= '0;
      hold_by_events_q <= 1'b0;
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
      branch_cfg_q <= branch_cfg_i;
      branch_sel_q <= branch_sel_d;
      counter_cfg_q <= counter_cfg_i;
      timer_cfg_q <= timer_cfg_i;
      hold_by_events_q <= holdoff_cfg_i.by_events;
    end
  end

  // STAGE B: SEQUENCER LOOP

  // Steps carry one-hot positions and states, so the next lookup needs no decoder. A step
  // with no branch has no position bit, and a trigger enters no state, which ends the chain.
  typedef struct packed {
    logic [SPC-1:0]        at;         // branch position
    logic [NUM_STATES-1:0] next;       // entered state
    logic                  trigger;
    logic                  src_timer;
    logic [CondW-1:0]      src_index;
  } step_t;

  arm_state_e arm_q, arm_d;
  logic [NUM_STATES-1:0] state_q, state_d;  // one-hot
  logic fresh_q, fresh_d;  // state entered at sample 0 of the next valid word

  // Counter, timer and holdoff registers, in lvt_seq_count
  logic run_word;
  logic hold_word;
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_q;
  logic [NUM_TIMERS-1:0] timer_passed_q;
  logic [NUM_TIMERS-1:0] timer_here_q;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_q;
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_now;  // values at the start of the word
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_now;
  logic [TimeW-1:0] hold_now;
  logic [LimitW-1:0] hold_events_now;
  logic [NUM_COUNTERS-1:0][SPC:0][CntW-1:0] entry_left;  // per entry position of the word
  logic [SPC-1:0][CntW-1:0] trig_left;  // per trigger position of the word

  logic word_ok;
  assign word_ok = tag_a_q.valid && (tag_a_q.epoch == epoch_i) && !commit_i && !disarm_i;

  // Table entries in one-hot form
  // The decoders sit between the table register and the lookups, off the loop path.
  step_t [NUM_STATES-1:0][SPC-1:0] table_hot;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int r = 0; r < SPC; r++) begin
        entry_t entry;
        entry = table_a_q[s][r];
        table_hot[s][r] = '0;
        for (int p = 0; p < SPC; p++) begin
          table_hot[s][r].at[p] = entry.valid && (entry.pos == PosW'(p));
        end
        for (int n = 0; n < NUM_STATES; n++) begin
          table_hot[s][r].next[n] = entry.valid && !entry.trigger
              && (StateW'(entry.target) == StateW'(n));
        end
        table_hot[s][r].trigger   = entry.valid && entry.trigger;
        table_hot[s][r].src_index = CondW'(entry.target);
      end
    end
  end

  // Each lookup is one AND-OR level over the entries, selected by state and entry position.
  function automatic step_t lookup(input logic [NUM_STATES-1:0] state, input logic [SPC-1:0] entry);
    lookup = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int r = 0; r < SPC; r++) begin
        lookup = lookup | (table_hot[s][r] & {$bits(step_t) {state[s] && entry[r]}});
      end
    end
  endfunction

  // First step of a carried-over state
  // The first step is formed for every state in parallel, with the state as a constant, and
  // the registered state only picks among them. The branch select and everything behind it
  // then stay off the loop path.
  step_t [NUM_STATES-1:0] state_first;
  logic [NUM_STATES-1:0] state_first_valid;
  step_t first_step;
  logic first_valid;

  for (genvar s = 0; s < NUM_STATES; s++) begin : g_first
    lvt_seq_first #(
        .NUM_STATES(NUM_STATES),
        .NUM_COUNTERS(NUM_COUNTERS),
        .NUM_TIMERS(NUM_TIMERS),
        .NUM_CONDITIONS(NUM_CONDITIONS),
        .SPC(SPC)
    ) u_first (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .state_hot_i(NUM_STATES'(1) << s),
        .branch_cfg_i(branch_cfg_q),
        .branch_sel_i(branch_sel_q),
        .counter_cfg_i(counter_cfg_q),
        .timer_cfg_i(timer_cfg_q),
        .fire_i(fire_a_q),
        .count_fire_i(count_fire_a_q),
        .count_prefix_i(count_prefix_a_q),
        .count_left_i(count_left_q),
        .timer_here_i(timer_here_q),
        .timer_pos_i(timer_pos_q),
        .timer_passed_i(timer_passed_q),
        .valid_o(state_first_valid[s]),
        .at_o(state_first[s].at),
        .trigger_o(state_first[s].trigger),
        .next_hot_o(state_first[s].next),
        .src_timer_o(state_first[s].src_timer),
        .src_index_o(state_first[s].src_index)
    );
  end

  always_comb begin
    first_step  = '0;
    first_valid = 1'b0;
    for (int s = 0; s < NUM_STATES; s++) begin
      first_step  = first_step | (state_first[s] & {$bits(step_t) {state_q[s]}});
      first_valid = first_valid | (state_first_valid[s] && state_q[s]);
    end
  end

  // Holdoff exit, from the holdoff registers
  logic hold_exit;
  logic [PosW-1:0] hold_exit_pos;
  logic [SPC-1:0] hold_exit_hot;

  // Loop: the first step from registered values, then table lookups
  logic loop_rearm;
  step_t [SeqSteps:0] chain;
  logic [SeqSteps:1] chain_taken;
  logic [SeqSteps:0] chain_advance;
  logic [SeqSteps:0] chain_trigger;
  logic [SeqSteps:0][NUM_STATES-1:0] chain_state;  // state in which the step is taken

  step_t chain_start;

  always_comb begin
    loop_rearm = (arm_q == ARM_HOLDOFF) && hold_exit;
    if (arm_q == ARM_ARMED && !fresh_q) begin
      chain_start = first_step;
    end else begin
      chain_start = lookup(state_q, (arm_q == ARM_ARMED) ? SPC'(1) : hold_exit_hot);
    end
  end

  assign chain[0] = (arm_q == ARM_ARMED || loop_rearm) ? chain_start : '0;

  assign chain_state[0] = state_q;

  // A re-arm is the first taken branch of its word, so it leaves one step less for the table.
  logic loop_overrun;
  step_t [SeqSteps:1] found;

  for (genvar i = 0; i <= SeqSteps; i++) begin : g_chain
    if (i > 0) begin : g_lookup
      assign found[i] = lookup(chain[i-1].next, {chain[i-1].at[SPC-2:0], 1'b0});
      assign chain_state[i] = chain[i-1].next;
    end
    if (i == SeqSteps) begin : g_over
      assign chain[i] = '0;
      assign loop_overrun = (|found[i].at) || (loop_rearm && (|found[i-1].at));
    end else if (i == SeqSteps - 1) begin : g_room
      assign chain[i] = loop_rearm ? '0 : found[i];
    end else if (i > 0) begin : g_step
      assign chain[i] = found[i];
    end

    if (i > 0) begin : g_taken
      assign chain_taken[i] = |chain[i].at;
    end
    assign chain_advance[i] = |chain[i].next;
    assign chain_trigger[i] = chain[i].trigger;
  end

  // Loop results
  logic loop_trigger;
  logic [SPC-1:0] loop_trig_at;
  logic [PosW-1:0] loop_trig_pos;
  logic [NUM_STATES-1:0] loop_trig_state;
  logic loop_src_timer;
  logic [CondW-1:0] loop_src_index;
  logic [NUM_STATES-1:0] loop_state;

  always_comb begin
    loop_trigger = |chain_trigger;
    loop_trig_at = '0;
    loop_trig_state = '0;
    loop_src_timer = 1'b0;
    loop_src_index = '0;
    loop_state = state_q;
    for (int i = 0; i < SeqSteps; i++) begin
      loop_trig_at = loop_trig_at | (chain[i].at & {SPC{chain_trigger[i]}});
      loop_trig_state = loop_trig_state | (chain_state[i] & {NUM_STATES{chain_trigger[i]}});
      loop_src_timer = loop_src_timer | (chain[i].src_timer & chain_trigger[i]);
      loop_src_index = loop_src_index | (chain[i].src_index & {CondW{chain_trigger[i]}});
      if (chain_advance[i]) loop_state = chain[i].next;
    end
    loop_trig_pos = '0;
    for (int p = 0; p < SPC; p++) begin
      loop_trig_pos = loop_trig_pos | (PosW'(p) & {PosW{loop_trig_at[p]}});
    end
  end

  // STAGE B: COUNTERS, TIMERS AND HOLDOFF
  logic [SeqSteps:0][SPC-1:0] chain_at;

  for (genvar i = 0; i <= SeqSteps; i++) begin : g_chain_at
    assign chain_at[i] = chain[i].at;
  end

  lvt_seq_count #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .SPC(SPC)
  ) u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .counter_cfg_i(counter_cfg_i),
      .timer_cfg_i(timer_cfg_i),
      .holdoff_cfg_i(holdoff_cfg_i),
      .count_prefix_i(count_prefix_a_q),
      .hold_prefix_i(hold_prefix_a_q),
      .hold_fire_i(hold_fire_a_q),
      .hold_by_events_i(hold_by_events_q),
      .run_word_i(run_word),
      .hold_word_i(hold_word),
      .fresh_i(fresh_q),
      .rearm_i(loop_rearm),
      .trig_pos_i(loop_trig_pos),
      .chain_at_i(chain_at),
      .chain_advance_i(chain_advance),
      .chain_trigger_i(chain_trigger),
      .count_left_o(count_left_q),
      .timer_passed_o(timer_passed_q),
      .timer_here_o(timer_here_q),
      .timer_pos_o(timer_pos_q),
      .hold_exit_o(hold_exit),
      .hold_exit_pos_o(hold_exit_pos),
      .hold_exit_hot_o(hold_exit_hot),
      .count_now_o(count_now),
      .timer_now_o(timer_now),
      .hold_now_o(hold_now),
      .hold_events_now_o(hold_events_now),
      .entry_left_o(entry_left),
      .trig_left_o(trig_left)
  );

  // STAGE B: STATE UPDATE
  // Counters and timers are loaded in a word that triggers as well, because holdoff ignores
  // them and the re-arm loads them again. The holdoff registers likewise take the trigger
  // values in every armed word.

  localparam logic [NUM_STATES-1:0] StateZero = NUM_STATES'(1);

  logic single_shot;

  assign single_shot = single_shot_i && !test_i;

  assign run_word = word_ok && (arm_q == ARM_ARMED || loop_rearm);
  assign hold_word = word_ok && (arm_q == ARM_HOLDOFF) && !loop_rearm;

  always_comb begin
    arm_d   = arm_q;
    state_d = state_q;
    fresh_d = fresh_q;
    if (disarm_i) begin
      arm_d   = ARM_DISARMED;
      state_d = StateZero;
      fresh_d = 1'b0;
    end else if (commit_i) begin
      arm_d   = ARM_ARMED;
      state_d = StateZero;
      fresh_d = 1'b1;
    end else if (run_word) begin
      arm_d   = loop_trigger ? (single_shot ? ARM_DONE : ARM_HOLDOFF) : ARM_ARMED;
      state_d = loop_trigger ? StateZero : loop_state;
      fresh_d = loop_overrun;
    end
  end

  // Record source
  logic [CondSlots-1:0][SPC-1:0][SourceW-1:0] source_pad;
  field_id_e [CondSlots-1:0][SPC-1:0] field_pad;
  logic [StateW-1:0] trig_state_d;
  logic [SourceW-1:0] trig_source_d;
  field_id_e trig_field_d;

  always_comb begin
    logic [CondSlots-1:0][SourceW-1:0] source_at;
    logic [CondSlots-1:0][ FieldW-1:0] field_at;
    source_pad = '0;
    field_pad  = {(CondSlots * SPC) {FIELD_NONE}};
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      source_pad[c] = source_a_q[c];
      field_pad[c]  = field_a_q[c];
    end
    source_at = '0;
    field_at  = '0;
    for (int p = 0; p < SPC; p++) begin
      for (int c = 0; c < CondSlots; c++) begin
        source_at[c] = source_at[c] | (source_pad[c][p] & {SourceW{loop_trig_at[p]}});
        field_at[c]  = field_at[c] | (field_pad[c][p] & {FieldW{loop_trig_at[p]}});
      end
    end
    if (loop_src_timer) begin
      trig_source_d = SrcTimer0 + SourceW'(loop_src_index[0]);
      trig_field_d  = loop_src_index[0] ? TIMER1 : TIMER0;
    end else begin
      trig_source_d = source_at[loop_src_index];
      trig_field_d  = field_id_e'(field_at[loop_src_index]);
    end
    trig_state_d = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      trig_state_d = trig_state_d | (StateW'(s) & {StateW{loop_trig_state[s]}});
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= ARM_DISARMED;
      state_q <= StateZero;
      fresh_q <= 1'b0;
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
      tag_o <= tag_a_q;
      trigger_o <= run_word && loop_trigger;
      rearm_o <= word_ok && loop_rearm;
      overrun_o <= run_word && loop_overrun;
      if (run_word && loop_trigger) begin
        trig_pos_o <= loop_trig_pos;
        trig_state_o <= trig_state_d;
        trig_source_o <= trig_source_d;
        trig_field_o <= trig_field_d;
      end
      if (word_ok && loop_rearm) begin
        rearm_pos_o <= hold_exit_pos;
      end
    end
  end

  // SELF-TEST OBSERVATION
  logic [SeqSteps-1:0][SPC-1:0] step_at;
  logic [SeqSteps-1:0][NUM_STATES-1:0] step_next;
  logic [SeqSteps-1:0] step_trigger;
  logic [NUM_COUNTERS-1:0][StateW-1:0] counter_state;
  logic [NUM_TIMERS-1:0][StateW-1:0] timer_state;

  always_comb begin
    for (int i = 0; i < SeqSteps; i++) begin
      step_at[i] = chain[i].at;
      step_next[i] = chain[i].next;
      step_trigger[i] = chain[i].trigger;
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_state[k] = counter_cfg_q[k].state;
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_state[t] = timer_cfg_q[t].state;
    end
  end

  lvt_seq_observe #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .SPC(SPC),
      .FOLD_W(RecMisrW)
  ) u_observe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_i(test_i),
      .step_at_i(step_at),
      .step_next_i(step_next),
      .step_trigger_i(step_trigger),
      .table_i(table_a_q),
      .arm_i(arm_q),
      .fresh_i(fresh_q),
      .state_hot_i(state_q),
      .counter_state_i(counter_state),
      .timer_state_i(timer_state),
      .hold_by_events_i(hold_by_events_q),
      .count_now_i(count_now),
      .timer_now_i(timer_now),
      .hold_now_i(hold_now),
      .hold_events_now_i(hold_events_now),
      .fire_i(fire_a_q),
      .source_i(source_a_q),
      .field_i(field_a_q),
      .entry_left_i(entry_left),
      .trig_left_i(trig_left),
      .fold_o(test_obs_o)
  );

  assign arm_state_o    = arm_q;
  assign step_overrun_o = overrun_o;

  always_comb begin
    state_o = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      state_o = state_o | (StateW'(s) & {StateW{state_q[s]}});
    end
  end

  // ASSERTIONS

  `LVT_ASSERT(ArmStateKnown, !$isunknown(arm_q))
  `LVT_ASSERT(OneState, $onehot(state_q))
  `LVT_ASSERT(PseudoStateHoldsZero, arm_q != ARM_ARMED |-> state_q == StateZero)
  `LVT_ASSERT(TriggerOnlyArmed, word_ok && loop_trigger |-> arm_q == ARM_ARMED || loop_rearm)
  `LVT_ASSERT(OneTriggerPerWord, $onehot0(chain_trigger))
  `LVT_ASSERT(TriggerAtOnePosition, loop_trigger |-> $onehot(loop_trig_at))
  `LVT_ASSERT(ChainStopsAtTrigger,
              (chain_trigger[SeqSteps-1:0] & chain_advance[SeqSteps-1:0]) == '0)
  `LVT_ASSERT(ChainIsPrefix, (chain_taken[SeqSteps:1] & ~chain_advance[SeqSteps-1:0]) == '0)
  `LVT_ASSERT(FirstValidHasPosition, first_valid == (|first_step.at))
  `LVT_ASSERT(OverrunNeedsFullWord, loop_overrun |-> chain_advance[SeqSteps-2])
  `LVT_ASSERT(TriggerWithValidTag, trigger_o |-> tag_o.valid)
  `LVT_ASSERT(NoResultAfterFlush, commit_i || disarm_i |=> !trigger_o && !rearm_o)
  `LVT_ASSERT(SessionStopAfterDisarm, disarm_i && test_i |=> session_stop)
  `LVT_ASSERT(SessionEndsAfterDisarm, disarm_i && test_i |=> !test_i)
  `LVT_ASSERT(SessionStopOnlyAfterEnd, session_stop |-> $past(test_i) && !test_i)

endmodule
