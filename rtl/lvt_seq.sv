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
    output logic [NUM_SLOTS-1:0] slot_run_o  // for the word at the outputs
);

  `include "lvt_assert.svh"

  localparam int unsigned CntW = $clog2(SPC + 2);  // 0 to SPC + 1
  localparam int unsigned EntryPosW = PosW + 1;  // entry position 0 to SPC
  localparam int unsigned TargetW = (StateW > CondW) ? StateW : CondW;
  localparam int unsigned EntryW = 1 + PosW + 1 + TargetW;
  localparam int unsigned CondSlots = 2 ** CondW;
  localparam logic [CntW-1:0] LeftNone = CntW'(SPC + 1);
  localparam logic [TimeW-1:0] SpcTime = TimeW'(SPC);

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
  // Both send every slot to IDLE until the next commit.
  logic test_q;
  logic session_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) test_q <= 1'b0;
    else test_q <= test_i;
  end

  assign session_stop = (disarm_i && test_i) || (test_q && !test_i);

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
  counter_cfg_t [NUM_COUNTERS-1:0] counter_cfg_q;
  timer_cfg_t [NUM_TIMERS-1:0] timer_cfg_q;
  logic hold_by_events_q;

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

  // The wide values are kept as a base and a small pending term, and the pending term is
  // folded in during the next word. This keeps the 25-bit and 40-bit arithmetic off the loop.
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_base_q, count_base_d;  // remaining = base - sub
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_sub_q, count_sub_d;
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_left_q, count_left_d;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_rem_q, timer_rem_d;  // samples to the timeout = rem + add
  logic [NUM_TIMERS-1:0][EntryPosW-1:0] timer_add_q, timer_add_d;
  logic [NUM_TIMERS-1:0] timer_passed_q, timer_passed_d;
  logic [NUM_TIMERS-1:0] timer_here_q, timer_here_d;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_pos_q, timer_pos_d;
  logic [TimeW-1:0] hold_rem_q, hold_rem_d;
  logic [PosW-1:0] hold_add_q, hold_add_d;
  logic hold_passed_q, hold_passed_d;
  logic hold_here_q, hold_here_d;
  logic [PosW-1:0] hold_pos_q, hold_pos_d;
  logic [LimitW-1:0] hold_events_q, hold_events_d;  // remaining = events - sub
  logic [CntW-1:0] hold_sub_q, hold_sub_d;
  logic [CntW-1:0] hold_left_q, hold_left_d;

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
        table_hot[s][r].trigger = entry.valid && entry.trigger;
        table_hot[s][r].src_index = CondW'(entry.target);
      end
    end
  end

  // Each lookup is one AND-OR level over the entries, selected by state and entry position.
  function automatic step_t lookup(input logic [NUM_STATES-1:0] state,
                                   input logic [SPC-1:0] entry);
    lookup = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int r = 0; r < SPC; r++) begin
        lookup = lookup | (table_hot[s][r] & {$bits(step_t) {state[s] && entry[r]}});
      end
    end
  endfunction

  // First step of a carried-over state
  step_t first_step;
  logic  first_valid;

  lvt_seq_first #(
      .NUM_STATES(NUM_STATES),
      .NUM_COUNTERS(NUM_COUNTERS),
      .NUM_TIMERS(NUM_TIMERS),
      .NUM_CONDITIONS(NUM_CONDITIONS),
      .SPC(SPC)
  ) u_first (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .state_hot_i(state_q),
      .branch_cfg_i(branch_cfg_q),
      .counter_cfg_i(counter_cfg_q),
      .timer_cfg_i(timer_cfg_q),
      .fire_i(fire_a_q),
      .count_fire_i(count_fire_a_q),
      .count_prefix_i(count_prefix_a_q),
      .count_left_i(count_left_q),
      .timer_here_i(timer_here_q),
      .timer_pos_i(timer_pos_q),
      .timer_passed_i(timer_passed_q),
      .valid_o(first_valid),
      .at_o(first_step.at),
      .trigger_o(first_step.trigger),
      .next_hot_o(first_step.next),
      .src_timer_o(first_step.src_timer),
      .src_index_o(first_step.src_index)
  );

  // Holdoff exit
  // With event holdoff the N-th event at q allows the exit from q + 1, and the time floor
  // (trigger + SPC) is kept in the holdoff timer. An N-th event on the last position exits
  // at sample 0 of the next word through hold_left_q == 0.
  logic hold_exit;
  logic [PosW-1:0] hold_exit_pos;
  logic [SPC-1:0] hold_exit_hot;

  always_comb begin
    logic event_ok;
    logic [EntryPosW-1:0] event_pos;
    logic event_hit;
    logic floor_ok;
    logic [PosW-1:0] floor_pos;

    event_ok  = hold_left_q == '0;
    event_pos = '0;
    for (int p = 0; p < SPC - 1; p++) begin
      event_hit = hold_fire_a_q[p] && (hold_prefix_a_q[p] == hold_left_q) && (hold_left_q != '0);
      event_ok  = event_ok || event_hit;
      event_pos = event_pos | (EntryPosW'(p + 1) & {EntryPosW{event_hit}});
    end
    floor_ok  = hold_passed_q || hold_here_q;
    floor_pos = hold_passed_q ? '0 : hold_pos_q;

    if (hold_by_events_q) begin
      hold_exit = event_ok && floor_ok;
      hold_exit_pos = (event_pos > EntryPosW'(floor_pos)) ? event_pos[PosW-1:0] : floor_pos;
    end else begin
      hold_exit = hold_here_q;
      hold_exit_pos = hold_pos_q;
    end
    for (int p = 0; p < SPC; p++) begin
      hold_exit_hot[p] = hold_exit_pos == PosW'(p);
    end
  end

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

  // STAGE B: SMALL VALUES FOR EVERY ENTRY OR TRIGGER POSITION

  function automatic logic [CntW-1:0] saturate_left(input logic [LimitW-1:0] remaining);
    saturate_left = (remaining > LimitW'(SPC)) ? LeftNone : CntW'(remaining);
  endfunction

  function automatic logic [LimitW-1:0] subtract_floor(input logic [LimitW-1:0] value,
                                                       input logic [CntW-1:0] amount);
    subtract_floor = (value > LimitW'(amount)) ? value - LimitW'(amount) : '0;
  endfunction

  // Left count of limit - amount without a wide subtractor: a limit above 2 * SPC + 1 always
  // leaves more than SPC.
  localparam int unsigned SmallW = CntW + 2;

  function automatic logic [CntW-1:0] left_after(input logic [LimitW-1:0] limit,
                                                 input logic [CntW-1:0] amount);
    logic [SmallW-1:0] low_limit;
    logic [SmallW-1:0] diff;
    low_limit = SmallW'(limit);
    diff = low_limit - SmallW'(amount);
    if (limit > LimitW'(2 * SPC + 1)) begin
      left_after = LeftNone;
    end else if (low_limit <= SmallW'(amount)) begin
      left_after = '0;
    end else if (diff > SmallW'(SPC)) begin
      left_after = LeftNone;
    end else begin
      left_after = CntW'(diff);
    end
  endfunction

  logic [NUM_COUNTERS-1:0][CntW-1:0] count_total;
  logic [NUM_COUNTERS-1:0][SPC:0][CntW-1:0] count_suffix;  // firings at and after the entry
  logic [NUM_COUNTERS-1:0][SPC:0][CntW-1:0] count_entry_left;
  logic [CntW-1:0] hold_total;
  logic [SPC-1:0][CntW-1:0] hold_after;  // firings after the trigger position
  logic [SPC-1:0][CntW-1:0] hold_trig_left;

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_total[k] = count_prefix_a_q[k][SPC-1];
      for (int e = 0; e <= SPC; e++) begin
        if (e == 0) begin
          count_suffix[k][e] = count_total[k];
        end else begin
          count_suffix[k][e] = count_total[k] - count_prefix_a_q[k][e-1];
        end
        count_entry_left[k][e] = left_after(counter_cfg_i[k].limit, count_suffix[k][e]);
      end
    end
    hold_total = hold_prefix_a_q[SPC-1];
    for (int p = 0; p < SPC; p++) begin
      hold_after[p] = hold_total - hold_prefix_a_q[p];
      hold_trig_left[p] = left_after(holdoff_cfg_i.events, hold_after[p]);
    end
  end

  // Timer and holdoff lengths less one word
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_start;
  logic [NUM_TIMERS-1:0][SPC:0] timer_entry_here;
  logic [NUM_TIMERS-1:0][SPC:0][PosW-1:0] timer_entry_pos;
  logic [TimeW-1:0] hold_start;
  logic [SPC-1:0] hold_trig_here;
  logic [SPC-1:0][PosW-1:0] hold_trig_pos;

  always_comb begin
    logic [EntryPosW:0] sum;
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_start[t] = timer_cfg_i[t].length - SpcTime;
      for (int e = 0; e <= SPC; e++) begin
        sum = (EntryPosW + 1)'(timer_start[t]) + (EntryPosW + 1)'(e);
        timer_entry_here[t][e] = (timer_start[t] < SpcTime) && (sum < (EntryPosW + 1)'(SPC));
        timer_entry_pos[t][e] = PosW'(sum);
      end
    end
    hold_start = (holdoff_cfg_i.by_events ? SpcTime : holdoff_cfg_i.length) - SpcTime;
    for (int p = 0; p < SPC; p++) begin
      sum = (EntryPosW + 1)'(hold_start) + (EntryPosW + 1)'(p);
      hold_trig_here[p] = (hold_start < SpcTime) && (sum < (EntryPosW + 1)'(SPC));
      hold_trig_pos[p] = PosW'(sum);
    end
  end

  // Carried values, from registers only
  logic [NUM_COUNTERS-1:0][LimitW-1:0] count_now;  // remaining at the start of the word
  logic [NUM_COUNTERS-1:0][CntW-1:0] count_carry_left;
  logic [NUM_TIMERS-1:0][TimeW-1:0] timer_now;  // samples from the word start to the timeout
  logic [NUM_TIMERS-1:0] timer_carry_passed;
  logic [NUM_TIMERS-1:0] timer_carry_here;
  logic [NUM_TIMERS-1:0][PosW-1:0] timer_carry_pos;
  logic [TimeW-1:0] hold_now;
  logic hold_carry_passed;
  logic hold_carry_here;
  logic [PosW-1:0] hold_carry_pos;
  logic [LimitW-1:0] hold_events_now;
  logic [CntW-1:0] hold_carry_left;

  always_comb begin
    logic [TimeW-1:0] next_rem;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_now[k] = subtract_floor(count_base_q[k], count_sub_q[k]);
      count_carry_left[k] = saturate_left(subtract_floor(count_now[k], count_total[k]));
    end
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_now[t] = timer_rem_q[t] + TimeW'(timer_add_q[t]);
      next_rem = timer_now[t] - SpcTime;
      timer_carry_passed[t] = timer_passed_q[t] || (timer_now[t] < SpcTime);
      timer_carry_here[t] = !timer_carry_passed[t] && (next_rem < SpcTime);
      timer_carry_pos[t] = PosW'(next_rem);
    end
    hold_now = hold_rem_q + TimeW'(hold_add_q);
    next_rem = hold_now - SpcTime;
    hold_carry_passed = hold_passed_q || (hold_now < SpcTime);
    hold_carry_here = !hold_carry_passed && (next_rem < SpcTime);
    hold_carry_pos = PosW'(next_rem);
    hold_events_now = subtract_floor(hold_events_q, hold_sub_q);
    hold_carry_left = saturate_left(subtract_floor(hold_events_now, hold_total));
  end

  // Small values at the final entry and trigger positions
  // Every step picks the values of its own entry position beside the next lookup, and the
  // advance flags then choose among them, latest step last. Only one mux level stays behind
  // the last lookup.
  typedef struct packed {
    logic [EntryPosW-1:0]              entry_pos;
    logic [NUM_COUNTERS-1:0][CntW-1:0] count_sub;
    logic [NUM_COUNTERS-1:0][CntW-1:0] count_left;
    logic [NUM_TIMERS-1:0]             timer_here;
    logic [NUM_TIMERS-1:0][PosW-1:0]   timer_pos;
  } entry_small_t;

  typedef struct packed {
    logic [CntW-1:0] sub;
    logic            here;
    logic [PosW-1:0] pos;
    logic [CntW-1:0] left;
  } hold_small_t;

  function automatic entry_small_t pick_entry(input logic [SPC:0] hot);
    pick_entry = '0;
    for (int e = 0; e <= SPC; e++) begin
      pick_entry.entry_pos = pick_entry.entry_pos | (EntryPosW'(e) & {EntryPosW{hot[e]}});
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        pick_entry.count_sub[k] = pick_entry.count_sub[k] | (count_suffix[k][e] & {CntW{hot[e]}});
        pick_entry.count_left[k] = pick_entry.count_left[k]
            | (count_entry_left[k][e] & {CntW{hot[e]}});
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        pick_entry.timer_here[t] = pick_entry.timer_here[t] | (timer_entry_here[t][e] & hot[e]);
        pick_entry.timer_pos[t] = pick_entry.timer_pos[t]
            | (timer_entry_pos[t][e] & {PosW{hot[e]}});
      end
    end
  endfunction

  function automatic hold_small_t pick_hold(input logic [SPC-1:0] hot);
    pick_hold = '0;
    for (int p = 0; p < SPC; p++) begin
      pick_hold.sub  = pick_hold.sub | (hold_after[p] & {CntW{hot[p]}});
      pick_hold.here = pick_hold.here | (hold_trig_here[p] & hot[p]);
      pick_hold.pos  = pick_hold.pos | (hold_trig_pos[p] & {PosW{hot[p]}});
      pick_hold.left = pick_hold.left | (hold_trig_left[p] & {CntW{hot[p]}});
    end
  endfunction

  entry_small_t [SeqSteps:0] step_entry;
  hold_small_t [SeqSteps:0] step_hold;
  entry_small_t entry_small;
  hold_small_t trig_hold;
  logic entry_based;

  for (genvar i = 0; i <= SeqSteps; i++) begin : g_pick
    assign step_entry[i] = pick_entry({chain[i].at, 1'b0});
    assign step_hold[i]  = pick_hold(chain[i].at);
  end

  always_comb begin
    entry_based = fresh_q || loop_rearm;
    entry_small = pick_entry(loop_rearm ? {1'b0, hold_exit_hot} : (SPC + 1)'(1));
    trig_hold   = '0;
    for (int i = 0; i < SeqSteps; i++) begin
      if (chain_advance[i]) begin
        entry_based = 1'b1;
        entry_small = step_entry[i];
      end
      trig_hold = trig_hold | (step_hold[i] & {$bits(hold_small_t) {chain_trigger[i]}});
    end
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

  // STAGE B: STATE AND REGISTER UPDATE
  // The late loop results only steer the last mux of each register. Counters and timers are
  // loaded in a word that triggers as well, because holdoff ignores them and the re-arm
  // loads them again. The holdoff registers likewise take the trigger values in every armed
  // word.

  localparam logic [NUM_STATES-1:0] StateZero = NUM_STATES'(1);

  logic run_word;
  logic hold_word;
  logic single_shot;

  assign single_shot = single_shot_i && !test_i;

  assign run_word  = word_ok && (arm_q == ARM_ARMED || loop_rearm);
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

  always_comb begin
    count_base_d = count_base_q;
    count_sub_d = count_sub_q;
    count_left_d = count_left_q;
    timer_rem_d = timer_rem_q;
    timer_add_d = timer_add_q;
    timer_passed_d = timer_passed_q;
    timer_here_d = timer_here_q;
    timer_pos_d = timer_pos_q;

    // Counters and timers follow the state that holds at the end of the word
    if (run_word) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (entry_based) begin
          count_base_d[k] = counter_cfg_i[k].limit;
          count_sub_d[k]  = entry_small.count_sub[k];
          count_left_d[k] = entry_small.count_left[k];
        end else begin
          count_base_d[k] = count_now[k];
          count_sub_d[k]  = count_total[k];
          count_left_d[k] = count_carry_left[k];
        end
      end
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (entry_based) begin
          timer_rem_d[t] = timer_start[t];
          timer_add_d[t] = entry_small.entry_pos;
          timer_passed_d[t] = 1'b0;
          timer_here_d[t] = entry_small.timer_here[t];
          timer_pos_d[t] = entry_small.timer_pos[t];
        end else begin
          timer_rem_d[t] = timer_now[t] - SpcTime;
          timer_add_d[t] = '0;
          timer_passed_d[t] = timer_carry_passed[t];
          timer_here_d[t] = timer_carry_here[t];
          timer_pos_d[t] = timer_carry_pos[t];
        end
      end
    end
  end

  always_comb begin
    hold_rem_d = hold_rem_q;
    hold_add_d = hold_add_q;
    hold_passed_d = hold_passed_q;
    hold_here_d = hold_here_q;
    hold_pos_d = hold_pos_q;
    hold_events_d = hold_events_q;
    hold_sub_d = hold_sub_q;
    hold_left_d = hold_left_q;
    if (hold_word) begin
      hold_rem_d = hold_now - SpcTime;
      hold_add_d = '0;
      hold_passed_d = hold_carry_passed;
      hold_here_d = hold_carry_here;
      hold_pos_d = hold_carry_pos;
      hold_events_d = hold_events_now;
      hold_sub_d = hold_total;
      hold_left_d = hold_carry_left;
    end else if (run_word) begin
      hold_rem_d = hold_start;
      hold_add_d = loop_trig_pos;
      hold_passed_d = 1'b0;
      hold_events_d = holdoff_cfg_i.events;
      hold_sub_d = trig_hold.sub;
      hold_here_d = trig_hold.here;
      hold_pos_d = trig_hold.pos;
      hold_left_d = trig_hold.left;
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
      count_base_q <= '0;
      count_sub_q <= '0;
      count_left_q <= '0;
      timer_rem_q <= '0;
      timer_add_q <= '0;
      timer_passed_q <= '0;
      timer_here_q <= '0;
      timer_pos_q <= '0;
      hold_rem_q <= '0;
      hold_add_q <= '0;
      hold_passed_q <= 1'b0;
      hold_here_q <= 1'b0;
      hold_pos_q <= '0;
      hold_events_q <= '0;
      hold_sub_q <= '0;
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
      count_base_q <= count_base_d;
      count_sub_q <= count_sub_d;
      count_left_q <= count_left_d;
      timer_rem_q <= timer_rem_d;
      timer_add_q <= timer_add_d;
      timer_passed_q <= timer_passed_d;
      timer_here_q <= timer_here_d;
      timer_pos_q <= timer_pos_d;
      hold_rem_q <= hold_rem_d;
      hold_add_q <= hold_add_d;
      hold_passed_q <= hold_passed_d;
      hold_here_q <= hold_here_d;
      hold_pos_q <= hold_pos_d;
      hold_events_q <= hold_events_d;
      hold_sub_q <= hold_sub_d;
      hold_left_q <= hold_left_d;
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
  `LVT_ASSERT(ChainStopsAtTrigger, (chain_trigger[SeqSteps-1:0] & chain_advance[SeqSteps-1:0]) == '0)
  `LVT_ASSERT(ChainIsPrefix, (chain_taken[SeqSteps:1] & ~chain_advance[SeqSteps-1:0]) == '0)
  `LVT_ASSERT(FirstValidHasPosition, first_valid == (|first_step.at))
  `LVT_ASSERT(OverrunNeedsFullWord, loop_overrun |-> chain_advance[SeqSteps-2])
  `LVT_ASSERT(TriggerWithValidTag, trigger_o |-> tag_o.valid)
  `LVT_ASSERT(NoResultAfterFlush, commit_i || disarm_i |=> !trigger_o && !rearm_o)

endmodule
