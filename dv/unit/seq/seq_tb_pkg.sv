// Configuration, stimulus and sample-by-sample reference model of the sequencer testbench.
package seq_tb_pkg;
  import lvt_pkg::*;

  typedef struct {
    bit trigger;
    int trig_pos;
    int trig_state;
    int trig_source;
    int trig_field;
    bit rearm;
    int rearm_pos;
    bit overrun;
    int arm;
    int state;
  } seq_result_t;

  // CONFIGURATION
  class seq_cfg #(
      int NS  = 8,
      int NK  = 4,
      int NT  = 2,
      int NC  = 8,
      int SPC = 16
  );
    branch_cfg_t branch[NS][NumBranches];
    counter_cfg_t counter[NK];
    timer_cfg_t timer[NT];
    holdoff_cfg_t holdoff;
    bit single_shot;

    // Knobs drawn once per configuration
    rand int unsigned branch_enable_pct;
    rand int unsigned trigger_pct;
    rand int unsigned window_pct;
    rand int unsigned limit_style;
    rand int unsigned length_style;
    rand int unsigned holdoff_style;
    rand bit single_shot_knob;

    constraint c_knobs {
      branch_enable_pct inside {[30 : 100]};
      trigger_pct inside {[5 : 50]};
      window_pct inside {[0 : 60]};
      limit_style < 4;
      length_style < 4;
      holdoff_style < 6;
      single_shot_knob dist {
        1 := 1,
        0 := 6
      };
    }

    static function longint unsigned pick_limit(int unsigned style);
      unique case (style)
        0: return longint'($urandom_range(1, 3));
        1: return longint'($urandom_range(1, 2 * SPC));
        2: return longint'($urandom_range(1, 6 * SPC));
        default: return ($urandom_range(0, 3) == 0) ? 64'd16777216 : longint'($urandom_range(1, 5));
      endcase
    endfunction

    static function longint unsigned pick_length(int unsigned style);
      unique case (style)
        0: return longint'(SPC);
        1: return longint'($urandom_range(SPC, 3 * SPC));
        2: return longint'($urandom_range(SPC, 20 * SPC));
        default:
        return ($urandom_range(
            0, 3
        ) == 0) ? 64'hFF_FFFF_FFFF : longint'($urandom_range(
            SPC, 2 * SPC
        ));
      endcase
    endfunction

    function void post_randomize();
      for (int s = 0; s < NS; s++) begin
        for (int b = 0; b < NumBranches; b++) begin
          int unsigned roll;
          branch[s][b] = '0;
          branch[s][b].enable = $urandom_range(0, 99) < branch_enable_pct;
          roll = $urandom_range(0, 99);
          if (roll < 55) begin
            branch[s][b].kind  = BR_COND;
            branch[s][b].index = CondW'($urandom_range(0, NC - 1));
          end else if (roll < 80) begin
            branch[s][b].kind  = BR_COUNTER;
            branch[s][b].index = CondW'($urandom_range(0, NK - 1));
          end else begin
            branch[s][b].kind  = BR_TIMEOUT;
            branch[s][b].index = CondW'($urandom_range(0, NT - 1));
          end
          if ($urandom_range(0, 99) < window_pct) begin
            branch[s][b].window = ($urandom_range(0, 1) == 0) ? WIN_WITHIN : WIN_AFTER;
            branch[s][b].window_timer = 1'($urandom_range(0, NT - 1));
          end
          roll = $urandom_range(0, 99);
          if (roll < trigger_pct) branch[s][b].action = ACT_TRIGGER;
          else if (roll < trigger_pct + (100 - trigger_pct) / 4) branch[s][b].action = ACT_RESTART;
          else branch[s][b].action = ACT_ADVANCE;
          branch[s][b].target = StateW'($urandom_range(0, NS - 1));
        end
      end
      for (int k = 0; k < NK; k++) begin
        counter[k].state = StateW'($urandom_range(0, NS - 1));
        counter[k].cond  = CondW'($urandom_range(0, NC - 1));
        counter[k].limit = LimitW'(pick_limit(limit_style));
      end
      for (int t = 0; t < NT; t++) begin
        timer[t].state  = StateW'($urandom_range(0, NS - 1));
        timer[t].length = TimeW'(pick_length(length_style));
      end
      bind_to_users();
      holdoff = '0;
      holdoff.cond = CondW'($urandom_range(0, NC - 1));
      holdoff.by_events = holdoff_style >= 3;
      unique case (holdoff_style)
        0: holdoff.length = TimeW'(SPC);
        1: holdoff.length = TimeW'($urandom_range(SPC, 4 * SPC));
        2: holdoff.length = TimeW'($urandom_range(SPC, 30 * SPC));
        default: holdoff.length = TimeW'($urandom_range(SPC, 4 * SPC));
      endcase
      holdoff.events = LimitW'($urandom_range(1, (holdoff_style == 5) ? 3 * SPC : 4));
      single_shot = single_shot_knob;
    endfunction

    // Bind most counters and timers to a state that uses them, or they would rarely matter
    function void bind_to_users();
      for (int k = 0; k < NK; k++) begin
        int users[$];
        for (int s = 0; s < NS; s++) begin
          for (int b = 0; b < NumBranches; b++) begin
            if (branch[s][b].kind == BR_COUNTER && int'(branch[s][b].index) == k)
              users.push_back(s);
          end
        end
        if (users.size() > 0 && $urandom_range(0, 9) < 8) begin
          counter[k].state = StateW'(users[$urandom_range(0, users.size()-1)]);
        end
      end
      for (int t = 0; t < NT; t++) begin
        int users[$];
        for (int s = 0; s < NS; s++) begin
          for (int b = 0; b < NumBranches; b++) begin
            if ((branch[s][b].kind == BR_TIMEOUT && int'(branch[s][b].index) == t)
                || (branch[s][b].window != WIN_NONE && int'(branch[s][b].window_timer) == t)) begin
              users.push_back(s);
            end
          end
        end
        if (users.size() > 0 && $urandom_range(0, 9) < 8) begin
          timer[t].state = StateW'(users[$urandom_range(0, users.size()-1)]);
        end
      end
    endfunction

    function void clear();
      for (int s = 0; s < NS; s++) begin
        for (int b = 0; b < NumBranches; b++) branch[s][b] = '0;
      end
      for (int k = 0; k < NK; k++) begin
        counter[k] = '0;
        counter[k].limit = LimitW'(1);
      end
      for (int t = 0; t < NT; t++) begin
        timer[t] = '0;
        timer[t].length = TimeW'(SPC);
      end
      holdoff = '0;
      holdoff.length = TimeW'(SPC);
      holdoff.events = LimitW'(1);
      single_shot = 0;
    endfunction

    function void set_branch(int s, int b, branch_kind_e kind, int index, action_e action,
                             int target = 0, window_e window = WIN_NONE, int window_timer = 0);
      branch[s][b] = '0;
      branch[s][b].enable = 1'b1;
      branch[s][b].kind = kind;
      branch[s][b].index = CondW'(index);
      branch[s][b].action = action;
      branch[s][b].target = StateW'(target);
      branch[s][b].window = window;
      branch[s][b].window_timer = 1'(window_timer);
    endfunction
  endclass

  // ONE WORD OF TREE OUTPUT
  class seq_word #(
      int NC  = 8,
      int SPC = 16
  );
    bit valid;
    bit [EpochW-1:0] epoch;
    bit fire[NC][SPC];
    int source[NC][SPC];
    int field[NC][SPC];

    function void randomize_word(int unsigned density_pct[NC]);
      for (int c = 0; c < NC; c++) begin
        for (int p = 0; p < SPC; p++) begin
          fire[c][p]   = $urandom_range(0, 99) < density_pct[c];
          source[c][p] = int'($urandom_range(0, 7));
          field[c][p]  = int'($urandom_range(0, 63));
        end
      end
    endfunction

    function void clear();
      for (int c = 0; c < NC; c++) begin
        for (int p = 0; p < SPC; p++) begin
          fire[c][p]   = 0;
          source[c][p] = c % 8;
          field[c][p]  = (c * 7 + p) % 64;
        end
      end
    endfunction
  endclass

  // REFERENCE MODEL
  // Walks every accepted sample of the current arming in order, on absolute sample indices.
  class seq_model #(
      int NS  = 8,
      int NK  = 4,
      int NT  = 2,
      int NC  = 8,
      int SPC = 16
  );
    typedef seq_cfg#(NS, NK, NT, NC, SPC) cfg_t;
    typedef seq_word#(NC, SPC) word_t;

    cfg_t cfg;
    int arm;
    int state;
    longint now;  // absolute index of the next sample of this arming
    longint active_from;
    longint count[NK];
    longint hold_trigger;
    longint hold_events;
    longint rearm_at;  // -1 while unknown

    // Coverage tallies
    int taken_by_kind[3];
    int taken_in_window[3];
    int trigger_by_kind[3];
    int rearm_by_events;
    int rearm_by_time;
    int words_by_steps[SeqSteps+1];

    function new();
      arm = int'(ARM_DISARMED);
      state = 0;
      now = 0;
      active_from = 0;
      rearm_at = -1;
    endfunction

    function string tallies();
      return $sformatf(
          {
            "taken cond/counter/timeout %0d/%0d/%0d, window none/within/after %0d/%0d/%0d, ",
            "triggers cond/counter/timeout %0d/%0d/%0d, re-arms time/events %0d/%0d, ",
            "words with 0 to 4 steps %0d/%0d/%0d/%0d/%0d"
          },
          taken_by_kind[0],
          taken_by_kind[1],
          taken_by_kind[2],
          taken_in_window[0],
          taken_in_window[1],
          taken_in_window[2],
          trigger_by_kind[0],
          trigger_by_kind[1],
          trigger_by_kind[2],
          rearm_by_time,
          rearm_by_events,
          words_by_steps[0],
          words_by_steps[1],
          words_by_steps[2],
          words_by_steps[3],
          words_by_steps[4]
      );
    endfunction

    function void enter(int next_state, longint from);
      state = next_state;
      active_from = from;
      for (int k = 0; k < NK; k++) count[k] = 0;
    endfunction

    function void commit(cfg_t next_cfg);
      cfg = next_cfg;
      arm = int'(ARM_ARMED);
      now = 0;
      enter(0, 0);
    endfunction

    function void reset();
      arm = int'(ARM_DISARMED);
      state = 0;
      now = 0;
      rearm_at = -1;
    endfunction

    function void disarm();
      arm   = int'(ARM_DISARMED);
      state = 0;
    endfunction

    function longint timeout_of(int t);
      return active_from + longint'(cfg.timer[t].length);
    endfunction

    function bit branch_holds(branch_cfg_t br, word_t w, int p, longint sample);
      bit cond_ok;
      bit window_ok;
      int idx;
      if (!br.enable) return 0;
      idx = int'(br.index);
      unique case (br.kind)
        BR_COND: cond_ok = idx < NC && w.fire[idx][p];
        BR_COUNTER:
        cond_ok = idx < NK && int'(cfg.counter[idx].state) == state
            && w.fire[cfg.counter[idx].cond][p] && count[idx] == longint'(cfg.counter[idx].limit);
        BR_TIMEOUT:
        cond_ok = idx < NT && int'(cfg.timer[idx].state) == state && sample == timeout_of(idx);
        default: cond_ok = 0;
      endcase
      unique case (br.window)
        WIN_NONE: window_ok = 1;
        WIN_WITHIN:
        window_ok = int'(br.window_timer) < NT && int'(cfg.timer[br.window_timer].state) == state
            && sample < timeout_of(br.window_timer);
        WIN_AFTER:
        window_ok = int'(br.window_timer) < NT && int'(cfg.timer[br.window_timer].state) == state
            && sample >= timeout_of(br.window_timer);
        default: window_ok = 0;
      endcase
      return cond_ok && window_ok;
    endfunction

    function seq_result_t step_word(word_t w);
      seq_result_t res;
      int taken;
      bit stopped;
      res = '{default: 0};
      taken = 0;
      stopped = 0;
      for (int p = 0; p < SPC && !stopped; p++) begin
        longint sample;
        sample = now + p;

        // Holdoff and re-arm
        if (arm == int'(ARM_HOLDOFF)) begin
          if (rearm_at >= 0 && sample == rearm_at) begin
            taken++;
            arm = int'(ARM_ARMED);
            enter(0, sample);
            res.rearm = 1;
            res.rearm_pos = p;
            if (cfg.holdoff.by_events) rearm_by_events++;
            else rearm_by_time++;
          end else if (cfg.holdoff.by_events && sample > hold_trigger
                       && w.fire[cfg.holdoff.cond][p]) begin
            hold_events++;
            if (hold_events == longint'(cfg.holdoff.events)) begin
              rearm_at = (sample + 1 > hold_trigger + SPC) ? sample + 1 : hold_trigger + SPC;
            end
          end
        end

        if (arm == int'(ARM_ARMED)) begin
          // Count first, so the firing that reaches the limit is seen at its own sample
          for (int k = 0; k < NK; k++) begin
            if (int'(cfg.counter[k].state) == state && w.fire[cfg.counter[k].cond][p]
                && sample >= active_from) begin
              count[k]++;
            end
          end
          for (int b = 0; b < NumBranches; b++) begin
            branch_cfg_t br;
            br = cfg.branch[state][b];
            if (branch_holds(br, w, p, sample)) begin
              if (taken == SeqSteps) begin
                res.overrun = 1;
                stopped = 1;
                enter(state, now + SPC);
                break;
              end
              taken++;
              taken_by_kind[br.kind]++;
              taken_in_window[br.window]++;
              if (br.action == ACT_TRIGGER) trigger_by_kind[br.kind]++;
              unique case (br.action)
                ACT_TRIGGER: begin
                  int src_cond;
                  res.trigger = 1;
                  res.trig_pos = p;
                  res.trig_state = state;
                  if (br.kind == BR_TIMEOUT) begin
                    res.trig_source = 6 + int'(br.index);
                    res.trig_field  = int'(TIMER0) + int'(br.index);
                  end else begin
                    src_cond = (br.kind == BR_COUNTER) ? int'(cfg.counter[br.index].cond)
                        : int'(br.index);
                    res.trig_source = w.source[src_cond][p];
                    res.trig_field = w.field[src_cond][p];
                  end
                  hold_trigger = sample;
                  hold_events = 0;
                  rearm_at = cfg.holdoff.by_events ? -1 : sample + longint'(cfg.holdoff.length);
                  arm = cfg.single_shot ? int'(ARM_DONE) : int'(ARM_HOLDOFF);
                  state = 0;
                end
                ACT_ADVANCE: enter(int'(br.target), sample + 1);
                default: enter(0, sample + 1);
              endcase
              break;
            end
          end
        end
      end
      now += SPC;
      words_by_steps[taken]++;
      res.arm   = arm;
      res.state = (arm == int'(ARM_ARMED)) ? state : 0;
      return res;
    endfunction
  endclass

  // SLOT CONTROLLER REFERENCE
  // Steps once per clock on the word at the bitrec input. A commit is taken in the clock after
  // its ARM write, with the activity of the committed configuration.
  class slot_model #(
      int NSL = 4
  );
    localparam int RunLag = 7;  // bitrec input to sequencer outputs

    typedef enum int {
      IDLE,
      RESYNC,
      RUN,
      TEST
    } state_t;

    state_t state[NSL];  // state of the last word at the bitrec input
    bit waiting[NSL];  // the next word of the current epoch restarts the slot
    bit active[NSL];
    bit word_run[NSL];  // the last valid word was in RUN
    bit run_history[$];  // run bits of earlier clocks, newest last, NSL per clock
    bit enable[NSL];
    bit restart[NSL];
    bit run[NSL];
    bit test_before;
    bit session_disarm_before;  // DISARM during a session, one clock old

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < NSL; s++) begin
        state[s] = IDLE;
        waiting[s] = 0;
        active[s] = 0;
        word_run[s] = 0;
        enable[s] = 0;
        restart[s] = 0;
        run[s] = 0;
      end
      run_history.delete();
      repeat (RunLag * NSL) run_history.push_back(0);
      test_before = 0;
      session_disarm_before = 0;
    endfunction

    // Outputs of this clock from the word at the bitrec input, then the commit of this clock.
    // Every slot, active or not, restarts at the first word of the epoch that a commit opens.
    // An active slot is in RESYNC for that word and in RUN from the next valid word on, and a
    // bubble is no word, so it changes no state. During a self-test session the restart goes to
    // TEST. The end of a session (a DISARM while it runs, taken in the clock after its write,
    // or the session flag falling) idles every slot at once, and every slot restarts, still
    // idle, at the next word of the current epoch. The run output of a clock is the RUN state
    // of the last valid word that had reached the bitrec input RunLag clocks before.
    function void step(bit commit, bit new_active[NSL], bit line_valid, bit line_current,
                       bit test = 0, bit disarm = 0);
      bit session_end;
      session_end = session_disarm_before || (test_before && !test);
      session_disarm_before = disarm && test;
      test_before = test;
      for (int s = 0; s < NSL; s++) begin
        run[s] = run_history[s];
      end
      repeat (NSL) void'(run_history.pop_front());
      for (int s = 0; s < NSL; s++) begin
        restart[s] = 0;
        if (line_valid) begin
          if (waiting[s] && line_current) begin
            waiting[s] = 0;
            restart[s] = 1;
            if (test) state[s] = TEST;
            else if (active[s]) state[s] = RESYNC;
            else state[s] = IDLE;
          end else if (state[s] == RESYNC) begin
            state[s] = RUN;
          end
          word_run[s] = state[s] == RUN;
        end
        if (session_end) begin
          waiting[s] = 1;
          active[s] = 0;
          restart[s] = 0;
          state[s] = IDLE;
          word_run[s] = 0;
        end
        enable[s] = state[s] != IDLE;
        run_history.push_back(word_run[s]);
        if (commit) begin
          waiting[s] = 1;
          active[s]  = new_active[s];
        end
      end
    endfunction
  endclass

endpackage
