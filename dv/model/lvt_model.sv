class lvt_model;

  lvt_build_t build;
  lvt_model_cfg cfg;
  lvt_model_front front;
  lvt_model_slot slots[MaxSlots];
  lvt_model_qualifier qualifiers[NumQualifiers];
  lvt_model_condition conditions[MaxConditions];
  lvt_model_sequencer sequencer;

  lvt_exp_record_t records[$];

  lvt_model_fire_t fires;

  // word held back for the glitch filter look-ahead
  bit has_pending;
  lvt_word_t pending_word;
  longint unsigned pending_index;
  int unsigned pending_epoch;

  longint unsigned words_pushed;
  int unsigned epoch;
  int unsigned slot_epoch;  // epoch the slots last restarted in
  bit slots_idle;  // after a self-test session, until the next commit

  // slot controllers, RUN bits of the last processed word and where they changed
  bit [MaxSlots-1:0] run_bits;
  bit [MaxSlots-1:0] restart_run;  // slots that the last restart left in RUN
  longint unsigned run_change_word[$];
  bit [MaxSlots-1:0] run_change_bits[$];

  // refused commits
  bit commit_refused;  // sticky ERROR.COMMIT_REFUSED
  bit [11:0] error_addr;  // kept until the next refused commit

  function new(lvt_build_t build);
    bit [31:0] no_regs[int unsigned];
    void'(build_check(build));
    this.build = build;
    cfg = new(build);
    void'(cfg.load(no_regs));
    front = new(build);
    foreach (slots[s]) slots[s] = new(s, build);
    foreach (qualifiers[q]) qualifiers[q] = new(q, build);
    foreach (conditions[k]) conditions[k] = new(k, build);
    sequencer = new(build);
    configure();
    has_pending = 0;
    words_pushed = 0;
    epoch = 0;
    slot_epoch = 0;
    run_bits = '0;
    restart_run = '0;
    commit_refused = 0;
    error_addr = '0;
  endfunction

  static function bit build_check(lvt_build_t build);
    if (build.num_channels > MaxChannels || build.spc > MaxSpc || build.num_slots > MaxSlots ||
        build.num_states > MaxStates || build.num_counters > MaxCounters ||
        build.num_timers > MaxTimers || build.num_conditions > MaxConditions) begin
      $fatal(1, "lvt_model: build exceeds the package limits");
    end
    return 1;
  endfunction

  function void configure();
    foreach (slots[s]) slots[s].configure(cfg);
    foreach (qualifiers[q]) qualifiers[q].configure(cfg);
    foreach (conditions[k]) conditions[k].configure(cfg);
    sequencer.configure(cfg);
  endfunction

  // COMMIT AND DISARM
  function bit commit(bit [31:0] regs[int unsigned], output bit [11:0] err_addr);
    lvt_model_cfg candidate;

    candidate = new(build);
    if (!candidate.load(regs)) begin
      err_addr = candidate.fail_addr;
      commit_refused = 1;
      error_addr = candidate.fail_addr;
      return 0;
    end
    err_addr = '0;
    cfg = candidate;
    configure();
    epoch++;
    slots_idle = 0;
    sequencer.arm_from(longint'(words_pushed) * build.spc);
    return 1;
  endfunction

  function void disarm();
    sequencer.disarm();
  endfunction

  // SELF-TEST SESSION
  // A session starts with a commit that drops every word in flight and ends
  // DISARMED with the active set unchanged. Port words after it belong to
  // the new epoch. Every slot stays IDLE through them until the next commit.
  function void self_test_start();
    epoch++;
    slots_idle = 1;
    restart_run = '0;
    sequencer.disarm();
  endfunction

  // CTRL acts only on a write whose strobe covers byte 0. ARM together with
  // DISARM is a DISARM alone, so it neither checks nor copies the shadows.
  function lvt_ctrl_result_e write_ctrl(bit [31:0] data, bit [3:0] strobe,
                                        bit [31:0] regs[int unsigned], output bit [11:0] err_addr);
    err_addr = '0;
    if (!strobe[0]) return CTRL_NONE;
    if (data[1]) begin
      disarm();
      return CTRL_DISARM;
    end
    if (!data[0]) return CTRL_NONE;
    if (commit(regs, err_addr)) return CTRL_COMMIT;
    return CTRL_REFUSED;
  endfunction

  // W1C of ERROR.COMMIT_REFUSED and ERROR.OVERRUN
  function void clear_errors(bit [1:0] mask);
    if (mask[0]) commit_refused = 0;
    if (mask[1]) sequencer.overrun = 0;
  endfunction

  // SAMPLE WORDS
  function void push_word(lvt_word_t word);
    if (has_pending) process(pending_word, word, pending_index, pending_epoch);
    has_pending   = 1;
    pending_word  = word;
    pending_index = words_pushed;
    pending_epoch = epoch;
    words_pushed++;
  endfunction

  function void process(lvt_word_t word, lvt_word_t next_word, longint unsigned index,
                        int unsigned word_epoch);
    lvt_word_t filtered;
    bit previous[MaxChannels];
    longint base;
    bit slot_events[MaxSlots];
    int qual_pos[NumQualifiers];
    bit qual_fired[NumQualifiers];

    front.filter(word, next_word, cfg, filtered, previous);

    // Words of an older epoch only feed the filter and line history, and the
    // slot controllers keep their state through them. A slot that the last
    // restart made active is in RUN for them, even straight after its RESYNC
    // word, because the controller has left RESYNC by then.
    if (word_epoch != epoch) begin
      note_run(index, restart_run);
      return;
    end
    if (slots_idle) begin
      note_run(index, '0);
      return;
    end
    if (slot_epoch != epoch) begin
      foreach (slots[s]) slots[s].restart();
      foreach (qualifiers[q]) qualifiers[q].restart();
      slot_epoch = epoch;
      restart_run = active_slots();
      note_run(index, '0);
    end else begin
      note_run(index, active_slots());
    end

    base = longint'(index) * build.spc;
    for (int s = 0; s < build.num_slots; s++) begin
      slots[s].run_word(base, filtered, previous);
      slot_events[s] = slots[s].has_events();
    end
    for (int q = 0; q < NumQualifiers; q++) begin
      qualifiers[q].run_word(base, filtered, previous);
      qual_pos[q] = qualifiers[q].event_pos;
    end

    // Conditions only fire with a comparator event, so quiet positions skip the tree.
    sequencer.begin_word(base);
    for (int p = 0; p < build.spc; p++) begin
      fires.any = 0;
      for (int q = 0; q < NumQualifiers; q++) begin
        qual_fired[q] = (qual_pos[q] == p);
        if (qual_fired[q]) fires.any = 1;
      end
      for (int s = 0; s < build.num_slots; s++) begin
        if (!slot_events[s]) continue;
        slots[s].step(p);
        if (slots[s].any_fired()) fires.any = 1;
      end
      if (fires.any) evaluate_conditions(slot_events, qual_fired);
      else foreach (fires.fire[k]) fires.fire[k] = 0;
      sequencer.run_sample(base + p, fires, records);
    end
  endfunction

  function void evaluate_conditions(bit slot_events[MaxSlots], bit qual_fired[NumQualifiers]);
    bit fired[MaxSlots][NumComparators];
    bit level[MaxSlots][NumComparators];

    for (int s = 0; s < MaxSlots; s++) begin
      for (int c = 0; c < NumComparators; c++) begin
        fired[s][c] = (s < build.num_slots && slot_events[s]) ? slots[s].fired[c] : 0;
        level[s][c] = (s < build.num_slots) ? slots[s].level(c) : 0;
      end
    end
    for (int k = 0; k < build.num_conditions; k++) begin
      conditions[k].evaluate(fired, level, qual_fired);
      fires.fire[k]   = conditions[k].fire;
      fires.source[k] = conditions[k].source;
      fires.field[k]  = conditions[k].field;
    end
  endfunction

  // FIELD LOG
  // Every completed field instance and every error of the slots, from the
  // next processed word on. The test empties the queues as it reads them.
  function void log_fields(bit enable);
    foreach (slots[s]) slots[s].log_enable = enable;
  endfunction

  function void take_field_log(int unsigned slot, ref lvt_model_field_t entries[$]);
    entries = slots[slot].field_log;
    slots[slot].field_log.delete();
  endfunction

  // STATUS
  // The last pushed word waits for its look-ahead, so status covers the words
  // before it.
  function bit [1:0] arm_state();
    return sequencer.arm;
  endfunction

  // STATUS[6:4] reads 0 outside ARMED, whatever state triggered
  function bit [2:0] seq_state();
    if (sequencer.arm != ARM_ARMED) return '0;
    return StateW'(sequencer.state);
  endfunction

  // SLOT CONTROLLERS
  // A slot is active under the active set when its protocol is on and an
  // enabled condition takes it with a nonempty comparator mask.
  function bit [MaxSlots-1:0] active_slots();
    bit [MaxSlots-1:0] active;
    active = '0;
    for (int s = 0; s < build.num_slots; s++) begin
      if (cfg.proto[s] == PROTO_OFF) continue;
      for (int k = 0; k < build.num_conditions; k++) begin
        if (cfg.cond_enable[k] && cfg.cond_slot_mask[k][s] && cfg.cond_cmp_mask[k][s] != 0)
          active[s] = 1;
      end
    end
    return active;
  endfunction

  // The first word of an epoch is the RESYNC (or IDLE) word, so no slot is in
  // RUN for it. Active slots run from the next word of the same epoch on.
  function void note_run(longint unsigned index, bit [MaxSlots-1:0] bits);
    if (bits == run_bits && run_change_word.size() != 0) return;
    run_bits = bits;
    run_change_word.push_back(index);
    run_change_bits.push_back(bits);
  endfunction

  // STATUS[11:8] for the last processed word, which is the word before the
  // last pushed one. STATUS shows it from the clock in which the sequencer
  // drives that word's result (10 clocks after the pushed word is accepted)
  // until the next word's result replaces it. After a drain the testbench
  // reads STATUS and compares with slot_run() directly.
  function bit [MaxSlots-1:0] slot_run();
    return run_bits;
  endfunction

  // STATUS[11:8] for the result of accepted word index (0 before any word
  // is processed), for a testbench that samples STATUS at a known word
  function bit [MaxSlots-1:0] slot_run_for(longint unsigned index);
    for (int i = run_change_word.size() - 1; i >= 0; i--) begin
      if (run_change_word[i] <= index) return run_change_bits[i];
    end
    return '0;
  endfunction

  function bit overrun_seen();
    return sequencer.overrun;
  endfunction

  function bit commit_refused_seen();
    return commit_refused;
  endfunction

  function bit [11:0] last_error_addr();
    return error_addr;
  endfunction

  function longint unsigned rearm_count();
    return sequencer.rearms;
  endfunction

  function bit [47:0] last_rearm_ts();
    return sequencer.last_rearm;
  endfunction

endclass
