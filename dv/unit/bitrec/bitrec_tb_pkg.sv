package bitrec_tb_pkg;
  import lvt_pkg::*;

  localparam longint Never = -(64'sd1 <<< 60);
  localparam longint SpcWatch = 16;  // word length of the boundary count, the large build

  // LINE STREAM
  // A line is a list of transition samples. Reading must advance one sample
  // at a time, so a word costs SPC steps however long the period is.
  class line_stream;
    longint transitions[$];
    bit level;
    longint last_added;

    function new(bit idle);
      level = idle;
      last_added = -1;
    endfunction

    function void toggle_at(longint sample);
      if (sample <= last_added) sample = last_added + 1;
      transitions.push_back(sample);
      last_added = sample;
    endfunction

    // Set the line to value from sample on, adding a transition when needed
    function void drive(longint sample, bit value, ref bit planned);
      if (value != planned) begin
        toggle_at(sample);
        planned = value;
      end
    endfunction

    // True when the line has no transition before sample stop_sample
    function bit quiet_before(longint stop_sample);
      return transitions.size() == 0 || transitions[0] >= stop_sample;
    endfunction

    function void read(longint sample, output bit value, output bit changed);
      changed = 1'b0;
      while (transitions.size() != 0 && transitions[0] <= sample) begin
        void'(transitions.pop_front());
        level   = ~level;
        changed = ~changed;
      end
      value = level;
    endfunction
  endclass

  // CONFIGURATION
  class bitrec_config;
    rand proto_e proto;
    rand bit [24:0] period_int;
    rand bit [7:0] period_frac;
    rand bit [24:0] point_int;
    rand bit [7:0] point_frac;
    rand bit [23:0] sjw;
    rand bit [3:0] data_bits;
    rand parity_e parity;
    rand bit stop2;
    rand bit cpol, cpha, cs_high;
    rand int unsigned range_pick;

    constraint c_proto {proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN, PROTO_SPI};}
    constraint c_range {
      range_pick dist {
        0 := 85,
        1 := 10,
        2 := 5
      };
      range_pick == 0 -> period_int inside {[8 : 200]};
      range_pick == 1 -> period_int inside {[201 : 5000]};
      range_pick == 2 -> period_int inside {[5001 : 300000]};
    }
    constraint c_uart {
      data_bits inside {[5 : 9]};
      parity inside {PARITY_NONE, PARITY_EVEN, PARITY_ODD, PARITY_MARK, PARITY_SPACE};
    }

    // Sample point and SJW depend on the period, so they are drawn here
    function void post_randomize();
      longint period = (longint'(period_int) << 8) | period_frac;
      longint point;
      longint sjw_max;
      case ($urandom_range(
          3
      ))
        0: point = 256 + longint'($urandom_range(int'((period - 257) & 32'h7fffffff)));
        default: point = period * longint'($urandom_range(30, 80)) / 100;
      endcase
      if (point < 256) point = 256;
      if (point >= period) point = period - 1;
      point_int = 25'(point >> 8);
      point_frac = 8'(point);
      sjw_max = (period - 5 * 256) >> 8;
      case ($urandom_range(
          3
      ))
        0: sjw = 0;
        1: sjw = 24'(sjw_max < 3 ? sjw_max : longint'($urandom_range(3)));
        default:
        sjw = 24'(longint'($urandom_range(int'(sjw_max > 64'd1000000 ? 1000000 : sjw_max))));
      endcase
    endfunction

    function longint period_fixed();
      return (longint'(period_int) << 8) | period_frac;
    endfunction

    function longint point_fixed();
      return (longint'(point_int) << 8) | point_frac;
    endfunction

    function int frame_bits();
      if (proto == PROTO_LIN) return 10;
      return 2 + int'(data_bits) + int'(parity != PARITY_NONE) + int'(stop2);
    endfunction

    // Idle wait of a restarted UART and LIN break length, in whole samples
    function longint idle_samples();
      return (longint'(frame_bits()) * period_fixed() + 255) >>> 8;
    endfunction

    function longint break_samples();
      return (11 * period_fixed() + 255) >>> 8;
    endfunction

    function slot_cfg_t packed_cfg();
      slot_cfg_t cfg;
      cfg = '0;
      cfg.proto = proto;
      cfg.period = {period_int, period_frac};
      cfg.sample_point = {point_int, point_frac};
      cfg.sjw = sjw;
      cfg.uart_data_bits = data_bits;
      cfg.uart_parity = parity;
      cfg.uart_stop2 = stop2;
      cfg.spi_word_bits = 6'd8;
      cfg.spi_cpol = cpol;
      cfg.spi_cpha = cpha;
      cfg.spi_cs_high = cs_high;
      return cfg;
    endfunction

    function string describe();
      return $sformatf(
          "%s T=%0d+%0d/256 SP=%0d+%0d/256 SJW=%0d bits=%0d par=%0d stop2=%0d cpol=%0d cpha=%0d csh=%0d",
          proto.name(),
          period_int,
          period_frac,
          point_int,
          point_frac,
          sjw,
          data_bits,
          parity,
          stop2,
          cpol,
          cpha,
          cs_high
      );
    endfunction
  endclass

  // GENERATOR
  class bitrec_generator;
    line_stream lines[NumLines];
    bit planned[NumLines];
    int glitch_permille;
    real jitter;

    function new();
      for (int line = 0; line < NumLines; line++) begin
        lines[line]   = new(1'b1);
        planned[line] = 1'b1;
      end
      glitch_permille = 0;
      jitter = 0.0;
    endfunction

    function longint place(real time_point);
      real shifted = time_point;
      if (jitter > 0.0) shifted += jitter * (2.0 * ($urandom_range(1000) / 1000.0) - 1.0);
      if (shifted < 0.0) shifted = 0.0;
      return longint'($floor(shifted));
    endfunction

    function void glitch(int line, longint from, longint stop_sample);
      longint at;
      int width;
      if (stop_sample - from < 6) return;
      at = from + 1 + longint'($urandom_range(int'(stop_sample - from - 4)));
      width = $urandom_range(1, 2);
      lines[line].toggle_at(at);
      lines[line].toggle_at(at + width);
    endfunction

    // One UART frame from time start with the given bit time, returns its end
    function real uart_frame(real start, real bit_time, int data_bits, parity_e parity, bit stop2,
                             int kind);
      bit bits[$];
      bit ones;
      real edge_time = start;
      bits.push_back(1'b0);
      ones = 1'b0;
      for (int index = 0; index < data_bits; index++) begin
        bit value = (kind == 1) ? 1'b0 : 1'($urandom_range(1));
        bits.push_back(value);
        ones ^= value;
      end
      case (parity)
        PARITY_EVEN: bits.push_back(kind == 1 ? 1'b0 : ones);
        PARITY_ODD: bits.push_back(kind == 1 ? 1'b0 : ~ones);
        PARITY_MARK: bits.push_back(kind == 1 ? 1'b0 : 1'b1);
        PARITY_SPACE: bits.push_back(1'b0);
        default: ;
      endcase
      bits.push_back(kind == 1 ? 1'b0 : 1'b1);
      if (stop2) bits.push_back(1'b1);
      if (kind == 2) begin
        // false start, a short low pulse
        longint at = place(start);
        lines[LineData].drive(at, 1'b0, planned[LineData]);
        lines[LineData].drive(at + longint'($urandom_range(1, 3)), 1'b1, planned[LineData]);
        return start + bit_time;
      end
      foreach (bits[index]) begin
        longint at = place(edge_time);
        lines[LineData].drive(at, bits[index], planned[LineData]);
        if (glitch_permille != 0 && $urandom_range(999) < glitch_permille)
          glitch(LineData, at, longint'($floor(edge_time + bit_time)));
        edge_time += bit_time;
      end
      return edge_time;
    endfunction

    // Bits on the data line from time start, returns the end of the last bit
    function real bit_stream(real start, real bit_time, bit bits[$]);
      real edge_time = start;
      foreach (bits[index]) begin
        lines[LineData].drive(place(edge_time), bits[index], planned[LineData]);
        edge_time += bit_time;
      end
      return edge_time;
    endfunction

    // One SPI transfer from time start, returns its end
    function real spi_frame(real start, real half, int bits, bit cpol, bit cpha, bit cs_high);
      real edge_time = start;
      longint at;
      lines[LineSelect].drive(place(edge_time), cs_high, planned[LineSelect]);
      edge_time += half * (0.5 + $urandom_range(100) / 50.0);
      for (int index = 0; index < bits; index++) begin
        bit value = 1'($urandom_range(1));
        // data is set half a cycle ahead of the sampling edge
        if (!cpha) lines[LineData].drive(place(edge_time - half / 2.0), value, planned[LineData]);
        at = place(edge_time);
        lines[LineClock].drive(at, ~cpol, planned[LineClock]);
        if (cpha) lines[LineData].drive(place(edge_time + half / 2.0), value, planned[LineData]);
        edge_time += half;
        at = place(edge_time);
        lines[LineClock].drive(at, cpol, planned[LineClock]);
        if (glitch_permille != 0 && $urandom_range(999) < glitch_permille)
          glitch(LineClock, at, longint'($floor(edge_time + half)));
        edge_time += half;
      end
      edge_time += half * ($urandom_range(100) / 50.0);
      lines[LineSelect].drive(place(edge_time), ~cs_high, planned[LineSelect]);
      return edge_time + half * $urandom_range(1, 8);
    endfunction
  endclass

  // REFERENCE MODEL
  // Written from the bit recovery rules as a plain loop over absolute sample
  // indices. Times are fixed point with 8 fraction bits.
  typedef struct {
    longint sample;
    bit value;
    bit sof;
  } ref_decision_t;

  typedef struct {
    longint sample;
    marker_kind_e   kind;
  } ref_marker_t;

  class bitrec_ref;
    bitrec_config cfg;
    ref_decision_t decisions[$];
    ref_marker_t markers[$];

    // UART state
    bit hunting;
    bit searching;
    longint hunt_after;
    longint last_decision;
    longint bit_start;
    longint nominal_start;
    longint nominal_decision;
    longint decision_at;
    int bit_index;

    bit sof_next;
    longint high_run;  // CAN: high samples since the last rising edge

    // UART and LIN start candidates in edge order
    longint candidate_edge[$];
    longint candidate_at[$];
    longint spc;  // samples per word, with word 0 from sample 0

    // idle wait and low period of the data line
    bit idle_done;
    bit idle_fresh;
    longint idle_from;
    bit low_valid;
    longint low_from;

    // coverage
    int unsigned resync_inside, clamp_late, clamp_early, floor_raised, false_starts, rate_errors;
    int unsigned cs_asserts, cs_releases, hard_syncs, breaks;
    int unsigned idle_blocked, break_marks, break_misses, can_rehard, boundary_resyncs;
    int unsigned skipped_candidates;

    function new();
      spc = SpcWatch;
      restart();
    endfunction

    function void restart();
      hunting = 1'b1;
      searching = 1'b0;
      hunt_after = Never;
      last_decision = Never;
      bit_index = 0;
      sof_next = 1'b0;
      high_run = 0;
      candidate_edge.delete();
      candidate_at.delete();
      idle_done = 1'b0;
      idle_fresh = 1'b1;
      low_valid = 1'b0;
    endfunction

    // The idle wait counts from the first sample of the restart word. CAN
    // starts a bit at that sample, without a frame-start flag.
    function void restart_from(longint sample);
      restart();
      idle_from  = sample;
      idle_fresh = 1'b0;
      if (cfg != null && cfg.proto == PROTO_CAN) begin
        hunting = 1'b0;
        searching = 1'b0;
        bit_start = sample << 8;
        decision_at = floor_div(bit_start + cfg.point_fixed());
      end
    endfunction

    // UART idle wait and LIN break end, from the line alone
    function void line_watch(longint n, bit level, bit changed);
      if (idle_fresh) begin
        idle_from  = n;
        idle_fresh = 1'b0;
      end
      if (!idle_done) begin
        if (changed && !level && n - idle_from >= cfg.idle_samples()) idle_done = 1'b1;
        else if (changed) begin
          if (!level && hunting && n > hunt_after) idle_blocked++;
          idle_from = n;
        end else if (level && n - idle_from >= cfg.idle_samples()) idle_done = 1'b1;
      end
      if (changed && !level) begin
        low_valid = 1'b1;
        low_from  = n;
      end else if (changed && low_valid) begin
        low_valid = 1'b0;
        if ((n - low_from) * 256 >= 11 * cfg.period_fixed()) begin
          if (cfg.proto == PROTO_LIN) markers.push_back('{sample: n, kind: MARK_BREAK_END});
          break_marks++;
        end else if ((n - low_from) * 256 >= 10 * cfg.period_fixed()) begin
          break_misses++;
        end
      end
    endfunction

    static function longint floor_div(longint value);
      return value >>> 8;
    endfunction

    function longint raise(longint sample);
      if (last_decision != Never && sample < last_decision + DecisionFloor) begin
        floor_raised++;
        return last_decision + DecisionFloor;
      end
      return sample;
    endfunction

    function longint idle_threshold();
      return (cfg.period_fixed() * 19 + 511) >>> 9;
    endfunction

    function void end_window_default();
      bit_start   = nominal_start;
      searching   = 1'b0;
      decision_at = raise(nominal_decision);
    endfunction

    // UART, LIN and CAN
    function void async_sample(longint n, bit level, bit changed);
      longint sjw = longint'(cfg.sjw) << 8;
      bit can = (cfg.proto == PROTO_CAN);
      bit fall = changed && !level;
      bit resync_edge = can ? fall : changed;
      line_watch(n, level, changed);

      // CAN hard sync after ceil(9.5 T) high samples, whatever the bit state
      if (can && fall && high_run >= idle_threshold()) begin
        bit_start = n << 8;
        sof_next = 1'b1;
        searching = 1'b0;
        decision_at = raise(floor_div(bit_start + cfg.point_fixed()));
        can_rehard++;
        fall = 1'b0;
        resync_edge = 1'b0;
      end
      if (can) high_run = !level ? 0 : (high_run < idle_threshold()) ? high_run + 1 : high_run;

      // The first candidate whose start sample reads low starts the frame.
      if (hunting) begin
        while (candidate_at.size() != 0 && candidate_at[0] == n) begin
          if (!level) begin
            hunting = 1'b0;
            bit_index = 0;
            sof_next = 1'b1;
            bit_start = candidate_edge[0] << 8;
            decision_at = n;
            hard_syncs++;
            candidate_edge.delete();
            candidate_at.delete();
            break;
          end
          false_starts++;
          void'(candidate_edge.pop_front());
          void'(candidate_at.pop_front());

          // after a false start only edges of this word and the word before count
          while (candidate_edge.size() != 0 && candidate_edge[0] < n - n % spc - spc) begin
            void'(candidate_edge.pop_front());
            void'(candidate_at.pop_front());
            skipped_candidates++;
          end
        end
      end
      if (hunting) begin
        if (fall && n > hunt_after && (cfg.proto != PROTO_UART || idle_done)) begin
          candidate_edge.push_back(n);
          candidate_at.push_back(raise(floor_div((n << 8) + cfg.point_fixed())));
        end
      end else if (searching) begin
        if (resync_edge && n <= nominal_decision) begin
          longint phase = (n << 8) - nominal_start;
          if (n % SpcWatch == 0 || n % SpcWatch == SpcWatch - 1) boundary_resyncs++;
          if (phase <= sjw && -phase <= sjw) begin
            bit_start = n << 8;
            resync_inside++;
          end else if (phase > 0) begin
            bit_start = nominal_start + sjw;
            clamp_late++;
          end else begin
            bit_start = nominal_start - sjw;
            clamp_early++;
          end
          searching   = 1'b0;
          decision_at = raise(floor_div(bit_start + cfg.point_fixed()));
        end else if (n >= nominal_decision) begin
          end_window_default();
        end
      end

      if (!hunting && !searching && n == decision_at) begin
        decisions.push_back('{sample : n, value: level, sof: sof_next});
        sof_next = 1'b0;
        last_decision = n;
        bit_index++;
        if (!can && bit_index == cfg.frame_bits()) begin
          if (!level) breaks++;
          hunting = 1'b1;
          hunt_after = n;
        end else begin
          nominal_start = bit_start + cfg.period_fixed();
          nominal_decision = floor_div(nominal_start + cfg.point_fixed());
          searching = 1'b1;
          if (nominal_decision <= n) end_window_default();
        end
      end
    endfunction

    // A word that the driver skips holds the data line at one level
    function void quiet_word(longint count, bit level);
      if (cfg == null || cfg.proto != PROTO_CAN) return;
      if (!level) high_run = 0;
      else if (high_run + count < idle_threshold()) high_run += count;
      else high_run = idle_threshold();
    endfunction

    function void spi_sample(longint n, bit clock_level, bit clock_changed, bit data_level,
                             bit select_level, bit select_changed);
      bit active = (select_level == cfg.cs_high);
      if (select_changed) begin
        markers.push_back('{sample : n, kind: active ? MARK_CS_ASSERT : MARK_CS_RELEASE});
        if (active) cs_asserts++;
        else cs_releases++;
      end
      if (clock_changed && clock_level == (cfg.cpol == cfg.cpha) && active) begin
        if (last_decision == Never || n >= last_decision + DecisionFloor) begin
          decisions.push_back('{sample : n, value: data_level, sof: 1'b0});
          last_decision = n;
        end else begin
          markers.push_back('{sample : n, kind: MARK_RATE_ERR});
          rate_errors++;
        end
      end
    endfunction

    // Earliest sample at which a quiet line can still change the state
    function longint next_action();
      if (cfg.proto inside {PROTO_UART, PROTO_LIN} && hunting && candidate_at.size() != 0)
        return candidate_at[0];
      if (!(cfg.proto inside {PROTO_UART, PROTO_LIN, PROTO_CAN}) || hunting) return -Never;
      if (searching) return nominal_decision;
      return decision_at;
    endfunction

    function void sample (longint n, bit level[NumLines], bit changed[NumLines]);
      case (cfg.proto)
        PROTO_UART, PROTO_LIN, PROTO_CAN: async_sample(n, level[LineData], changed[LineData]);
        PROTO_SPI:
        spi_sample(n, level[LineClock], changed[LineClock], level[LineData], level[LineSelect],
                   changed[LineSelect]);
        default: ;
      endcase
    endfunction
  endclass

endpackage
