class lvt_model_sequencer;

  int unsigned spc;
  lvt_model_cfg cfg;

  // STATE
  arm_state_e arm;
  int unsigned state;  // keeps the triggering state in holdoff and done, and its value at disarm
  longint entry;  // first sample of the current state
  longint count[MaxCounters];
  longint timeout[MaxTimers];
  longint due[MaxTimers];  // timeouts of the current state, -1 when unbound

  // holdoff
  longint trigger_sample;
  longint holdoff_count;
  bit rearm_known;
  longint rearm_sample;

  // steps per word
  int unsigned steps;
  bit stopped;
  bit reenter;

  // branches taken in the word, re-arm not included
  int unsigned branch_steps;
  int unsigned step_pos[SeqSteps];
  int unsigned step_next[SeqSteps];  // entered state, 0 for a restart
  bit step_trigger[SeqSteps];

  // status
  bit overrun;
  longint unsigned rearms;  // holdoff exits since reset, commits not counted
  bit [TsW-1:0] last_rearm;

  function new(lvt_build_t build);
    spc = build.spc;
    arm = ARM_DISARMED;
    state = 0;
    overrun = 0;
    rearms = 0;
    last_rearm = '0;
    reenter = 0;
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  // ARM CONTROL
  function void arm_from(longint first_sample);
    arm = ARM_ARMED;
    reenter = 0;
    enter(0, first_sample);
  endfunction

  function void disarm();
    arm = ARM_DISARMED;
    reenter = 0;
  endfunction

  function void enter(int unsigned target, longint first_sample);
    state = target;
    entry = first_sample;
    for (int k = 0; k < MaxCounters; k++) begin
      if (cfg.counter_state[k] == target) count[k] = 0;
    end
    for (int k = 0; k < MaxTimers; k++) begin
      if (cfg.timer_state[k] == target) timeout[k] = first_sample + cfg.timer_length[k];
      due[k] = (cfg.timer_state[k] == target) ? timeout[k] : -1;
    end
  endfunction

  function void begin_word(longint base);
    steps = 0;
    stopped = 0;
    branch_steps = 0;
    if (reenter && arm == ARM_ARMED) enter(state, base);
    reenter = 0;
  endfunction

  // Returns 0 and sets overrun when the word has no step left.
  function bit take_step();
    if (steps == SeqSteps) begin
      overrun = 1;
      stopped = 1;
      reenter = 1;
      return 0;
    end
    steps++;
    return 1;
  endfunction

  function void note_step(longint sample, int unsigned branch);
    step_pos[branch_steps] = int'(sample % spc);
    step_trigger[branch_steps] = cfg.branch_action[state][branch] == ACT_TRIGGER;
    case (cfg.branch_action[state][branch])
      ACT_ADVANCE: step_next[branch_steps] = cfg.branch_target[state][branch];
      default: step_next[branch_steps] = 0;
    endcase
    branch_steps++;
  endfunction

  // BRANCH CONDITIONS
  function bit timeout_due(longint sample);
    foreach (due[k]) begin
      if (due[k] == sample) return 1;
    end
    return 0;
  endfunction

  function bit window_holds(int unsigned window, int unsigned timer, longint sample);
    if (window == WIN_NONE) return 1;
    if (cfg.timer_state[timer] != state) return 0;
    if (window == WIN_WITHIN) return sample < timeout[timer];
    return sample >= timeout[timer];
  endfunction

  // ONE SAMPLE
  // Appends the trigger record, if any, to records.
  function void run_sample(longint sample, const ref lvt_model_fire_t fires,
                           ref lvt_exp_record_t records[$]);
    int unsigned kind;
    int unsigned index;
    bit holds;
    lvt_exp_record_t record;

    if (stopped) return;

    // nothing can happen without a firing, a timeout or a re-arm
    if (!fires.any) begin
      case (arm)
        ARM_ARMED: if (!timeout_due(sample)) return;
        ARM_HOLDOFF: if (!(rearm_known && sample == rearm_sample)) return;
        default: return;
      endcase
    end

    // holdoff and re-arm
    if (arm == ARM_HOLDOFF) begin
      if (!rearm_known && fires.fire[cfg.holdoff_cond] && sample > trigger_sample) begin
        holdoff_count++;
        if (holdoff_count == cfg.holdoff_events) begin
          rearm_known  = 1;
          rearm_sample = sample + 1;
          if (rearm_sample < trigger_sample + spc) rearm_sample = trigger_sample + spc;
        end
      end
      if (!rearm_known || sample != rearm_sample) return;
      if (!take_step()) return;
      arm = ARM_ARMED;
      enter(0, sample);
      rearms++;
      last_rearm = TsW'(sample);
    end
    if (arm != ARM_ARMED) return;

    // counters of the current state
    for (int k = 0; k < MaxCounters; k++) begin
      if (cfg.counter_state[k] == state && sample >= entry && fires.fire[cfg.counter_cond[k]])
        count[k]++;
    end

    // first branch that holds
    for (int b = 0; b < NumBranches; b++) begin
      if (!cfg.branch_enable[state][b]) continue;
      kind  = cfg.branch_kind[state][b];
      index = cfg.branch_index[state][b];
      case (kind)
        BR_COND: holds = fires.fire[index];
        BR_COUNTER:
        holds = cfg.counter_state[index] == state && fires.fire[cfg.counter_cond[index]] &&
            count[index] == cfg.counter_limit[index];
        default: holds = cfg.timer_state[index] == state && sample == timeout[index];
      endcase
      if (!holds) continue;
      if (!window_holds(cfg.branch_window[state][b], cfg.branch_window_timer[state][b], sample))
        continue;

      if (!take_step()) return;
      note_step(sample, b);
      case (cfg.branch_action[state][b])
        ACT_ADVANCE: enter(cfg.branch_target[state][b], sample + 1);
        ACT_RESTART: enter(0, sample + 1);
        default: begin
          record.word_index = longint'(sample) / spc;
          record.timestamp = TsW'(sample);
          record.state = StateW'(state);
          case (kind)
            BR_COND: begin
              record.source = SourceW'(fires.source[index]);
              record.field  = FieldW'(fires.field[index]);
            end
            BR_COUNTER: begin
              record.source = SourceW'(fires.source[cfg.counter_cond[index]]);
              record.field  = FieldW'(fires.field[cfg.counter_cond[index]]);
            end
            default: begin
              record.source = SrcTimer0 + SourceW'(index);
              record.field  = FieldW'(TIMER0 + index);
            end
          endcase
          records.push_back(record);
          trigger_sample = sample;
          if (cfg.single_shot) begin
            arm = ARM_DONE;
          end else begin
            arm = ARM_HOLDOFF;
            holdoff_count = 0;
            rearm_known = !cfg.holdoff_by_events;
            rearm_sample = sample + cfg.holdoff_length;
          end
        end
      endcase
      return;
    end
  endfunction

endclass
