// PATTERN GENERATOR
class lvt_model_lfsr;

  localparam bit [31:0] Taps = 32'h8020_0003;
  localparam bit [31:0] Golden = 32'h9E37_79B9;

  bit [31:0] state;

  static function bit [31:0] step(bit [31:0] value);
    return (value >> 1) ^ (value[0] ? Taps : 32'h0);
  endfunction

  static function bit [31:0] advance(bit [31:0] value);
    for (int k = 0; k < 32; k++) value = step(value);
    return value;
  endfunction

  static function bit [31:0] constant(int unsigned index);
    return 32'(Golden * (index + 1));
  endfunction

  static function bit [31:0] start_value(bit [31:0] seed, int unsigned index);
    bit [31:0] value;
    value = seed ^ constant(index);
    return (value == 0) ? constant(index) : value;
  endfunction

  function new(bit [31:0] seed, int unsigned index);
    state = start_value(seed, index);
  endfunction

  // one word R, then 32 steps
  function bit [31:0] next();
    bit [31:0] word;
    word  = state;
    state = advance(state);
    return word;
  endfunction

endclass


// COMPRESSOR
class lvt_model_misr;

  localparam int unsigned MaxWidth = 256;
  localparam bit [31:0] SignaturePoly = 32'h04C1_1DB7;

  int unsigned width;
  bit [MaxWidth-1:0] state;

  function new(int unsigned width);
    this.width = width;
    state = '0;
  endfunction

  function bit [MaxWidth-1:0] keep_mask();
    return (MaxWidth'(1) << width) - 1;
  endfunction

  function void take(bit [MaxWidth-1:0] vector);
    bit feedback;
    feedback = state[width-1];
    state = ((state << 1) ^ (feedback ? MaxWidth'('h1B) : '0) ^ vector) & keep_mask();
  endfunction

  // shift-out into the 32-bit signature register, most significant bit first
  function bit [31:0] signature();
    bit [31:0] value;
    bit top;
    value = '0;
    for (int k = int'(width) - 1; k >= 0; k--) begin
      top   = value[31];
      value = {value[30:0], state[k]};
      if (top) value ^= SignaturePoly;
    end
    return value;
  endfunction

endclass


// SELF-TEST SESSIONS
class lvt_model_bist;

  localparam int unsigned PeriodWords = 512;
  localparam int unsigned MaxLength = 65536;
  localparam int unsigned LaneBits = $bits(fe_lane_t);
  localparam int unsigned MarkerBits = $bits(fe_marker_t);
  localparam int unsigned RecordWidth = 96;
  localparam int unsigned MaskSets = 8;
  localparam int unsigned ObservationMax = 4096;
  localparam int unsigned TableEntryBits = 9;
  localparam int unsigned CountBits = 25;
  localparam int unsigned TimeBits = 40;
  localparam int unsigned ConditionBits = 1 + SourceW + FieldW;

  // generator indices
  localparam int unsigned GenLine = 0;
  localparam int unsigned GenField = 4;
  localparam int unsigned GenQual = 8;
  localparam int unsigned GenConfig = 9;

  lvt_build_t build;
  int unsigned lanes_per_word;
  int unsigned lane_spacing;  // S

  // Lanes are placed by the decision that made them. A testbench may set
  // this to pack used lanes from lane 0 instead, to tell the two readings
  // apart on a mismatch.
  bit compact_lanes;

  // results of the last sessions
  bit [31:0] sig_fe[MaxSlots];
  bit [31:0] sig_rec;
  longint unsigned tree_words;  // valid words of the last TREE session
  int unsigned tree_periods;
  longint unsigned tree_triggers;
  longint unsigned tree_rearms;
  longint unsigned tree_overruns;  // words with more than SeqSteps branches
  longint tree_first_overrun;  // session word of the first, -1 for none
  longint unsigned tree_references;  // field generator instances with a reference
  longint unsigned tree_events;  // comparator events
  longint unsigned tree_fold_words;  // words with a nonzero observation fold
  longint unsigned tree_steps;  // branches taken, re-arms not counted
  longint unsigned tree_table_entries;  // first-branch entries with VALID
  longint unsigned tree_held_words;  // words with a counter, timer or holdoff value
  longint unsigned slot_lanes[MaxSlots];  // used lanes of the last SLOT session
  longint unsigned slot_markers[MaxSlots];

  // Lanes beyond DECISION_LANES, and a second lane from one decision, are
  // counted here and left out of the vector, so a signature after a nonzero
  // count is not exact.
  longint unsigned unplaced_lanes;

  // TREE session state
  lvt_model_cfg test_cfg;
  lvt_model_slot slots[MaxSlots];
  lvt_model_condition conditions[MaxConditions];
  lvt_model_sequencer sequencer;
  lvt_model_fire_t fires;
  bit open[MaxSlots];  // field generator instance
  int unsigned open_entry[MaxSlots];
  int unsigned open_occurrence[MaxSlots];
  int unsigned open_count[MaxSlots];
  bit open_reference[MaxSlots];
  bit [31:0] open_value[MaxSlots];  // reference value of the open instance
  bit [31:0] test_x0[MaxSlots][NumComparators];  // first word of each comparator

  // Q[5] gives the occurrence of every instance opened in the word. A
  // testbench may set this to take it only for instances with a reference,
  // the other reading of the field generator table.
  bit occurrence_with_reference_only;

  function new(lvt_build_t build);
    this.build = build;
    lanes_per_word = build.decision_lanes;
    lane_spacing = build.spc / build.decision_lanes;
    compact_lanes = 0;
    occurrence_with_reference_only = 0;
    foreach (sig_fe[s]) sig_fe[s] = '0;
    sig_rec = '0;
  endfunction

  function int unsigned fe_width();
    return LaneBits * lanes_per_word + NumMarkers * MarkerBits;
  endfunction

  function int unsigned config_words();
    return NumComparators * 3 * build.num_slots + build.num_conditions +
        NumBranches * build.num_states + build.num_counters + build.num_timers + 1;
  endfunction

  // FIELD-EVENT VECTOR
  static function fe_lane_t clean_lane(fe_lane_t lane);
    fe_lane_t result;
    result = lane;
    if (!lane.valid) begin
      result.field = FIELD_NONE;
      result.occurrence = '0;
      result.value = 0;
      result.weight = '0;
      result.width_m1 = '0;
      result.first = 0;
      result.last = 0;
      result.msb_first = 0;
    end
    if (!lane.err_valid) result.err_field = FIELD_NONE;
    if (!lane.valid && !lane.err_valid) result.pos = '0;
    return result;
  endfunction

  static function fe_marker_t clean_marker(fe_marker_t marker);
    return marker.valid ? marker : '0;
  endfunction

  // {marker[1], marker[0], lane[L-1], ..., lane[0]}
  function bit [lvt_model_misr::MaxWidth-1:0] fe_vector(const ref fe_lane_t lanes[$],
                                                        const ref int unsigned lane_index[$],
                                                        const ref fe_marker_t markers[$]);
    bit [lvt_model_misr::MaxWidth-1:0] vector;
    fe_lane_t placed[MaxSpc];
    fe_marker_t marker;
    int unsigned index;

    foreach (placed[i]) placed[i] = '0;
    foreach (lanes[i]) begin
      index = compact_lanes ? i : lane_index[i];
      if (index >= lanes_per_word || placed[index].valid || placed[index].err_valid) begin
        unplaced_lanes++;
        continue;
      end
      placed[index] = lanes[i];
    end

    vector = '0;
    for (int i = 0; i < lanes_per_word; i++) begin
      vector[LaneBits*i+:LaneBits] = clean_lane(placed[i]);
    end
    for (int m = 0; m < NumMarkers; m++) begin
      marker = (m < markers.size()) ? clean_marker(markers[m]) : '0;
      vector[LaneBits*lanes_per_word+MarkerBits*m+:MarkerBits] = marker;
    end
    return vector;
  endfunction

  // words of a SLOT session printed word by word, none when debug_to < 0
  longint debug_from = 0;
  longint debug_to = -1;
  int unsigned debug_slot;

  function void show_word(int unsigned s, int unsigned w, lvt_model_slot slot,
                          const ref bit level[NumLines][MaxSpc]);
    string text;
    text = "";
    for (int line = 0; line < NumLines; line++) begin
      text = {text, " "};
      for (int p = 0; p < build.spc; p++) text = {text, level[line][p] ? "1" : "0"};
    end
    $display("model slot %0d word %0d lines%s", s, w, text);
    $display(
        "  bit timing: hunting %0d next start %0d/256 nominal %0d/256 window end %0d next decision %0d resynced %0d recessive run %0d",
        slot.bitrec.hunting, slot.bitrec.next_start - longint'(w) * build.spc * 256,
        slot.bitrec.nominal_start - longint'(w) * build.spc * 256,
        slot.bitrec.window_end - longint'(w) * build.spc,
        slot.bitrec.next_decision - longint'(w) * build.spc, slot.bitrec.resynced,
        slot.bitrec.recessive_run);
    foreach (slot.bitrec.false_starts[i]) begin
      $display("  false start pos %0d, idle wait %0d", slot.bitrec.false_starts[i] - w * build.spc,
               slot.bitrec.idle_wait);
    end
    foreach (slot.decisions[i]) begin
      $display("  decision pos %0d value %0d sof %0d", slot.decisions[i].sample - w * build.spc,
               slot.decisions[i].value, slot.decisions[i].sof);
    end
    foreach (slot.bit_markers[i]) begin
      $display("  line marker pos %0d kind %0d", slot.bit_markers[i].sample - w * build.spc,
               slot.bit_markers[i].kind);
    end
    foreach (slot.lanes[i]) $display("  lane %0d: %p", slot.lane_decision[i], slot.lanes[i]);
    foreach (slot.markers[i]) $display("  marker %p", slot.markers[i]);
  endfunction

  // SLOT SESSION
  // The slots decode the generator lines under the active configuration,
  // each from its restart state at the first word of the session.
  function void slot_session(lvt_model_cfg cfg, bit [31:0] seed, int unsigned length);
    lvt_model_lfsr generators[MaxSlots];
    lvt_model_misr misrs[MaxSlots];
    lvt_model_slot slot;
    bit level[NumLines][MaxSpc];
    bit previous[NumLines];
    bit [31:0] word;
    int unsigned position;
    int unsigned lane_index[$];

    unplaced_lanes = 0;
    for (int s = 0; s < build.num_slots; s++) begin
      generators[s] = new(seed, GenLine + s);
      misrs[s] = new(fe_width());
      slot_lanes[s] = 0;
      slot_markers[s] = 0;
      slot = new(s, build);
      slot.configure(cfg);
      slot.restart();
      for (int line = 0; line < NumLines; line++) previous[line] = 1;

      for (int unsigned w = 0; w < length; w++) begin
        word = generators[s].next();
        for (int line = 0; line < NumLines; line++) begin
          position = word[4+4*line+:4] % build.spc;
          for (int p = 0; p < build.spc; p++) begin
            level[line][p] = (word[2*line] && word[2*line+1] && p >= position) ?
                !previous[line] : previous[line];
          end
        end
        slot.decode_lines(longint'(w) * build.spc, level, previous);
        if (s == debug_slot && longint'(w) >= debug_from && longint'(w) <= debug_to)
          show_word(s, w, slot, level);
        for (int line = 0; line < NumLines; line++) previous[line] = level[line][build.spc-1];
        lane_index = slot.lane_decision;
        misrs[s].take(fe_vector(slot.lanes, lane_index, slot.markers));
        slot_lanes[s] += slot.lanes.size();
        slot_markers[s] += (slot.markers.size() > NumMarkers) ? NumMarkers : slot.markers.size();
      end
      sig_fe[s] = misrs[s].signature();
    end
    for (int s = build.num_slots; s < MaxSlots; s++) sig_fe[s] = '0;
  endfunction

  // TEST CONFIGURATION
  static function field_id_e test_field(int unsigned index);
    field_id_e table_fields[16] = '{
        UART_DATA,
        SPI_WORD,
        I2C_DATA,
        LIN_PID,
        CAN_DLC,
        CAN_CRC,
        UART_PARITY,
        SPI_WORD,
        I2C_START,
        SPI_CS_ABORT,
        UART_FRAME_ERR,
        CAN_STUFF_ERR,
        LIN_CHECKSUM_ERR,
        BITRATE_ERR,
        CAN_ID,
        I2C_ADDR
    };
    return table_fields[index%16];
  endfunction

  static function bit [31:0] test_mask(bit [1:0] code);
    case (code)
      2'd0: return 32'hF;
      2'd1: return 32'hFF;
      2'd2: return 32'hFFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  static function int unsigned no_three(bit [1:0] code);
    return (code == 2'd3) ? 0 : code;
  endfunction

  // sparse mask of the mask kinds, X2 ANDed with its first count rotations
  static function bit [31:0] sparse_mask(bit [31:0] x2, bit [1:0] count);
    bit [31:0] result;
    result = '1;
    for (int j = 1; j <= count; j++) result &= (x2 >> (8 * j)) | (x2 << (32 - 8 * j));
    return result;
  endfunction

  // one high bit for a short limit or length, H(n)
  static function longint high_bit(bit [31:0] x, int unsigned n);
    if (x[22] && x[23] && x[29:24] < n) return longint'(1) << x[29:24];
    return 0;
  endfunction

  // DETERMINISTIC TEST CONFIGURATIONS
  typedef enum int unsigned {
    ITEM_CMP_X0,
    ITEM_CMP_X1,
    ITEM_CMP_X2,
    ITEM_CONDITION,
    ITEM_BRANCH,
    ITEM_COUNTER,
    ITEM_TIMER,
    ITEM_HOLDOFF
  } item_e;

  // Mask pair (A, O) of set j for an item, typed from the specification
  static function void mask_pair(int unsigned set, item_e item, output bit [31:0] keep,
                                 output bit [31:0] force_on);
    bit [31:0] cmp_keep[MaskSets] = '{
        32'hFFFF_CF73,
        32'hFFFF_CF73,
        32'hFFFF_CF73,
        32'hFFFF_CF73,
        32'hFFFF_FF7F,
        32'hFFFF_FF7F,
        32'hFFFF_FF7F,
        32'hFFFF_FF7F
    };
    bit [31:0] cmp_force[MaskSets] = '{
        32'h0000_C101,
        32'h0000_C101,
        32'h0000_C101,
        32'h0000_C101,
        32'h0001_0109,
        32'h0001_0109,
        32'h0001_0109,
        32'h0001_0109
    };
    bit [31:0] cond_keep[MaskSets] = '{
        32'hFFFF_C3FB,
        32'hFFFF_C3FB,
        32'hFFFF_C3FB,
        32'hFFFF_C3FB,
        32'hFFFF_FCFB,
        32'hFFFF_FCFB,
        32'hFFFF_FCFB,
        32'hFFFF_FCFB
    };
    bit [31:0] cond_force[MaskSets] = '{
        32'h0000_03F1,
        32'h0000_03F1,
        32'h0000_03F1,
        32'h0000_03F1,
        32'h0000_00F1,
        32'h0000_00F1,
        32'h0000_00F1,
        32'h0000_00F1
    };
    bit [31:0] branch_keep[MaskSets] = '{
        32'hFFFF_CCF3,
        32'hFFFF_DFF7,
        32'hFFFF_EFFF,
        32'hFFFF_FFFF,
        32'hFFFF_CCF3,
        32'hFFFF_DFF7,
        32'hFFFF_EFFF,
        32'hFFFF_FFFF
    };
    bit [31:0] branch_force[MaskSets] = '{
        32'h0000_0001,
        32'h0000_0001,
        32'h0000_0001,
        32'h0000_1001,
        32'h0000_0001,
        32'h0000_0001,
        32'h0000_0001,
        32'h0000_1001
    };
    bit odd;

    odd = set[0];
    keep = 32'hFFFF_FFFF;
    force_on = '0;
    case (item)
      ITEM_CMP_X0: begin
        keep = cmp_keep[set];
        force_on = cmp_force[set];
      end
      ITEM_CONDITION: begin
        keep = cond_keep[set];
        force_on = cond_force[set];
      end
      ITEM_BRANCH: begin
        keep = branch_keep[set];
        force_on = branch_force[set];
      end
      ITEM_COUNTER: begin
        keep = odd ? 32'hDFFF_F3FF : 32'hFFBF_F3FF;
        force_on = odd ? 32'h00C0_0000 : 32'h0000_0000;
      end
      ITEM_TIMER: begin
        keep = odd ? 32'hDFFF_0FFF : 32'hFFBF_0FFF;
        force_on = odd ? 32'h00C0_0000 : 32'h0000_0000;
      end
      ITEM_HOLDOFF: begin
        keep = odd ? 32'hDFF3_0FFF : 32'hFF93_0FFF;
        force_on = odd ? 32'h00E0_0000 : 32'h0000_0000;
      end
      default: ;
    endcase
  endfunction

  // item that configuration word n goes to
  function item_e word_item(int unsigned n);
    int unsigned first;
    first = NumComparators * 3 * build.num_slots;
    if (n < first) return item_e'(ITEM_CMP_X0 + n % 3);
    first += build.num_conditions;
    if (n < first) return ITEM_CONDITION;
    first += NumBranches * build.num_states;
    if (n < first) return ITEM_BRANCH;
    first += build.num_counters;
    if (n < first) return ITEM_COUNTER;
    first += build.num_timers;
    if (n < first) return ITEM_TIMER;
    return ITEM_HOLDOFF;
  endfunction

  // An odd period replaces each word X by (X & A) | O of set (p >> 1) mod 8
  function void mask_words(int unsigned period, ref bit [31:0] words[$]);
    bit [31:0] keep;
    bit [31:0] force_on;
    if (!period[0]) return;
    foreach (words[n]) begin
      mask_pair((period >> 1) % MaskSets, word_item(n), keep, force_on);
      words[n] = (words[n] & keep) | force_on;
    end
  endfunction

  // Decodes one test configuration from its generator words, in the order
  // comparators, conditions, branches, counters, timers, holdoff.
  function lvt_model_cfg decode_config(const ref bit [31:0] words[$]);
    lvt_model_cfg cfg;
    int unsigned next;
    bit [31:0] x;
    bit [31:0] x1;
    bit [31:0] x2;
    bit [31:0] mask;
    int unsigned count;

    cfg  = new(build);
    next = 0;

    // instances of the build lack nothing below; the rest stay off
    for (int s = 0; s < MaxSlots; s++) begin
      cfg.proto[s] = PROTO_OFF;
      for (int c = 0; c < NumComparators; c++) cfg.cmp_enable[s][c] = 0;
    end
    for (int k = 0; k < MaxConditions; k++) begin
      cfg.cond_enable[k] = 0;
      cfg.cond_slot_mask[k] = '0;
      cfg.cond_qual_mask[k] = '0;
      for (int s = 0; s < MaxSlots; s++) begin
        cfg.cond_cmp_mask[k][s] = '0;
        cfg.cond_slot_and[k][s] = 0;
      end
    end
    for (int st = 0; st < MaxStates; st++) begin
      for (int b = 0; b < NumBranches; b++) cfg.branch_enable[st][b] = 0;
    end
    for (int k = 0; k < MaxCounters; k++) cfg.counter_state[k] = MaxStates;
    for (int k = 0; k < MaxTimers; k++) cfg.timer_state[k] = MaxStates;
    foreach (test_x0[s, c]) test_x0[s][c] = '0;

    // comparators
    for (int s = 0; s < build.num_slots; s++) begin
      for (int c = 0; c < NumComparators; c++) begin
        x  = words[next];
        x1 = words[next+1];
        x2 = words[next+2];
        next += 3;
        mask = test_mask(x[13:12]);
        test_x0[s][c] = x;
        cfg.cmp_enable[s][c] = x[0] | x[1];
        cfg.cmp_kind[s][c] = x[3:2];
        cfg.cmp_field[s][c] = test_field(x[7:4]);
        cfg.cmp_occ_any[s][c] = x[8] | x[18];
        cfg.cmp_occurrence[s][c] = {x[10] & x[17], x[9]};
        cfg.cmp_format[s][c] = x[11];
        cfg.cmp_a[s][c] = x1 & mask;
        cfg.cmp_b[s][c] = x2 & mask;
        if (x[3:2] inside {CMP_MASK_EQ, CMP_MASK_NE}) begin
          cfg.cmp_b[s][c] &= sparse_mask(x2, x[15:14]);
        end else if (x[16] && cfg.cmp_a[s][c] > cfg.cmp_b[s][c]) begin
          cfg.cmp_b[s][c] = x1 & mask;
          cfg.cmp_a[s][c] = x2 & mask;
        end
      end
    end

    // conditions
    for (int k = 0; k < build.num_conditions; k++) begin
      x = words[next++];
      cfg.cond_enable[k] = x[0] | x[1];
      cfg.cond_top_and[k] = x[2] & x[3];
      cfg.cond_qual_mask[k] = x[9:8];
      for (int s = 0; s < build.num_slots; s++) begin
        cfg.cond_slot_mask[k][s] = x[4+s];
        cfg.cond_slot_and[k][s]  = x[10+s] & x[14+s%2];
        cfg.cond_cmp_mask[k][s]  = x[16+4*s+:4];
      end
    end

    // branches
    for (int st = 0; st < build.num_states; st++) begin
      for (int b = 0; b < NumBranches; b++) begin
        x = words[next++];
        cfg.branch_enable[st][b] = x[0] | x[1];
        cfg.branch_kind[st][b] = no_three(x[3:2]);
        case (cfg.branch_kind[st][b])
          BR_COND: count = build.num_conditions;
          BR_COUNTER: count = build.num_counters;
          default: count = build.num_timers;
        endcase
        cfg.branch_index[st][b] = x[6:4] % count;
        cfg.branch_window[st][b] = no_three(x[9:8]);
        cfg.branch_window_timer[st][b] = x[10] % build.num_timers;
        cfg.branch_action[st][b] = no_three(x[13:12]);
        cfg.branch_target[st][b] = x[18:16] % build.num_states;
      end
    end

    // counters, timers and holdoff
    for (int k = 0; k < build.num_counters; k++) begin
      x = words[next++];
      cfg.counter_state[k] = x[2:0] % build.num_states;
      cfg.counter_cond[k] = x[6:4] % build.num_conditions;
      cfg.counter_limit[k] = longint'(x[11:8]) + 1 + high_bit(x, 24);
    end
    for (int k = 0; k < build.num_timers; k++) begin
      x = words[next++];
      cfg.timer_state[k] = x[2:0] % build.num_states;
      cfg.timer_length[k] = longint'(build.spc) + x[15:8] + high_bit(x, 39);
    end
    x = words[next++];
    cfg.holdoff_by_events = x[0];
    cfg.holdoff_cond = x[6:4] % build.num_conditions;
    cfg.holdoff_length = longint'(build.spc) + x[15:8] + (x[21] ? high_bit(x, 39) : 0);
    cfg.holdoff_events = longint'(x[19:16]) + 1 + (x[21] ? high_bit(x, 24) : 0);
    cfg.single_shot = 0;

    if (next != config_words()) $error("lvt_model_bist: %0d configuration words used", next);
    return cfg;
  endfunction

  // FIELD GENERATOR
  // Instance table: field, width and bit order of entries 0 to 7
  static function field_id_e entry_field(int unsigned entry);
    field_id_e fields[8] = '{
        UART_DATA,
        SPI_WORD,
        I2C_DATA,
        LIN_PID,
        CAN_DLC,
        CAN_CRC,
        UART_PARITY,
        SPI_WORD
    };
    return fields[entry];
  endfunction

  static function int unsigned entry_width(int unsigned entry);
    int unsigned widths[8] = '{8, 32, 8, 8, 4, 15, 1, 12};
    return widths[entry];
  endfunction

  static function bit entry_msb_first(int unsigned entry);
    bit orders[8] = '{0, 1, 1, 0, 1, 1, 0, 0};
    return orders[entry];
  endfunction

  static function field_id_e error_field(int unsigned index);
    field_id_e errors[4] = '{UART_FRAME_ERR, CAN_STUFF_ERR, LIN_CHECKSUM_ERR, BITRATE_ERR};
    return errors[index];
  endfunction

  // One field-event word of slot s from generator words R and Q
  function void field_word(int unsigned s, bit [31:0] r, bit [31:0] q, ref fe_lane_t lanes[$],
                           ref fe_marker_t markers[$]);
    int unsigned used;
    int unsigned g0;
    int unsigned pos;
    int unsigned width;
    int unsigned applied;
    int unsigned marker_pos[NumMarkers];
    int unsigned reference_index;
    bit [31:0] x0;
    bit flip;
    fe_lane_t lane;
    fe_marker_t marker;

    lanes.delete();
    markers.delete();
    used = (r[1:0] + 1 < lanes_per_word) ? r[1:0] + 1 : lanes_per_word;
    reference_index = q[3:2];
    x0 = test_x0[s][reference_index];
    g0 = (r[23:22] < lanes_per_word - 1) ? r[23:22] : lanes_per_word - 1;

    // markers
    if (r[20] && r[21]) begin
      marker = '0;
      marker.valid = 1;
      marker.frame_start = r[24];
      marker.abort = !r[24];
      marker.field = !r[25] ? FIELD_NONE : (r[24] ? I2C_START : SPI_CS_ABORT);
      marker.pos = PosW'(g0 * lane_spacing);
      markers.push_back(marker);
      if (g0 < lanes_per_word - 1 && r[26]) begin
        marker = '0;
        marker.valid = 1;
        marker.frame_start = r[27];
        marker.abort = !r[27];
        marker.field = FIELD_NONE;
        marker.pos = PosW'((lanes_per_word - 1) * lane_spacing);
        markers.push_back(marker);
      end
    end
    foreach (markers[m]) marker_pos[m] = markers[m].pos;

    // lanes in order, each marker closing the instance before the lanes at
    // or after its position
    applied = 0;
    for (int i = 0; i < used; i++) begin
      pos = i * lane_spacing + r[14+2*i+:2];
      while (applied < markers.size() && marker_pos[applied] <= pos) begin
        open[s] = 0;
        applied++;
      end
      lane = '0;
      if (!open[s]) begin
        open[s] = 1;
        open_reference[s] = q[0] | q[1];
        open_entry[s] = (open_reference[s] && !x0[7]) ? x0[6:4] : r[30:28];
        open_occurrence[s] = r[31];
        if (q[5] && (open_reference[s] || !occurrence_with_reference_only))
          open_occurrence[s] = test_cfg.cmp_occurrence[s][reference_index];
        open_value[s] = q[4] ? test_cfg.cmp_b[s][reference_index] :
            test_cfg.cmp_a[s][reference_index];
        open_count[s] = 0;
        lane.first = 1;
        if (open_reference[s]) tree_references++;
      end
      width = entry_width(open_entry[s]);
      lane.valid = 1;
      lane.field = entry_field(open_entry[s]);
      lane.occurrence = OccW'(open_occurrence[s]);
      lane.weight =
          WeightW'(entry_msb_first(open_entry[s]) ? width - 1 - open_count[s] : open_count[s]);
      flip = q[8+3*i] & q[9+3*i] & q[10+3*i] & r[2+i];
      lane.value = open_reference[s] ? open_value[s][lane.weight] ^ flip : r[2+i];
      lane.width_m1 = WeightW'(width - 1);
      lane.msb_first = entry_msb_first(open_entry[s]);
      open_count[s]++;
      if (open_count[s] == width) begin
        lane.last = 1;
        open[s]   = 0;
      end
      if (r[5+i] && r[8+i] && r[11+i]) begin
        lane.err_valid = 1;
        lane.err_field = error_field({r[2+i], r[31]});
      end
      lane.pos = PosW'(pos);
      lanes.push_back(lane);
    end
    if (applied < markers.size()) open[s] = 0;
  endfunction

  // OBSERVATION POINTS
  // Values at the first sample S of the word, taken before the word runs
  typedef struct {
    bit [CountBits-1:0] count[MaxCounters];
    bit [TimeBits-1:0]  timer[MaxTimers];
    bit [TimeBits-1:0]  hold_time;
    bit [CountBits-1:0] hold_events;
  } word_start_t;

  bit [MaxSpc-1:0] fire_map[MaxConditions];  // fire bits of the word
  bit [MaxSpc-1:0] fire_any;
  bit [SourceW-1:0] source_map[MaxConditions][MaxSpc];  // 0 where the condition does not fire
  bit [FieldW-1:0] field_map[MaxConditions][MaxSpc];

  function word_start_t start_values(bit first_word, longint base);
    word_start_t start;
    longint remaining;
    longint length;

    foreach (start.count[k]) start.count[k] = '0;
    foreach (start.timer[t]) start.timer[t] = '0;
    start.hold_time   = '0;
    start.hold_events = '0;

    // counters and timers of the state, not in the first word of the period
    // or in the word after a word over SeqSteps branches
    if (sequencer.arm == ARM_ARMED && !first_word && !sequencer.reenter) begin
      for (int k = 0; k < build.num_counters; k++) begin
        if (test_cfg.counter_state[k] != sequencer.state) continue;
        remaining = test_cfg.counter_limit[k] - sequencer.count[k];
        start.count[k] = (remaining > 0) ? CountBits'(remaining) : '0;
      end
      for (int t = 0; t < build.num_timers; t++) begin
        if (test_cfg.timer_state[t] == sequencer.state)
          start.timer[t] = TimeBits'(sequencer.timeout[t] - base);
      end
    end

    if (sequencer.arm == ARM_HOLDOFF) begin
      length = test_cfg.holdoff_by_events ? longint'(build.spc) : test_cfg.holdoff_length;
      start.hold_time = TimeBits'(sequencer.trigger_sample + length - base);
      if (test_cfg.holdoff_by_events) begin
        remaining = test_cfg.holdoff_events - sequencer.holdoff_count;
        start.hold_events = (remaining > 0) ? CountBits'(remaining) : '0;
      end
    end
    return start;
  endfunction

  // First branch of state s entered at position r, as {VALID, POS, TRIG,
  // TARGET}. Timers of s start at r, so WITHIN holds and AFTER and timeouts
  // do not.
  function bit [TableEntryBits-1:0] first_branch(int unsigned s, int unsigned r);
    int unsigned count[MaxCounters];
    int unsigned index;
    int unsigned target;
    bit holds;
    bit trigger;

    foreach (count[k]) count[k] = 0;
    for (int unsigned p = r; p < build.spc; p++) begin
      // counters and branches move only where a condition fires
      if (!fire_any[p]) continue;
      for (int k = 0; k < build.num_counters; k++) begin
        if (test_cfg.counter_state[k] == s && fire_map[test_cfg.counter_cond[k]][p]) count[k]++;
      end
      for (int b = 0; b < NumBranches; b++) begin
        if (!test_cfg.branch_enable[s][b]) continue;
        index = test_cfg.branch_index[s][b];
        case (test_cfg.branch_kind[s][b])
          BR_COND: holds = fire_map[index][p];
          BR_COUNTER:
          holds = test_cfg.counter_state[index] == s &&
              fire_map[test_cfg.counter_cond[index]][p] &&
              count[index] == test_cfg.counter_limit[index];
          default: holds = 0;
        endcase
        case (test_cfg.branch_window[s][b])
          WIN_NONE: ;
          WIN_WITHIN: holds &= test_cfg.timer_state[test_cfg.branch_window_timer[s][b]] == s;
          default: holds = 0;
        endcase
        if (!holds) continue;

        trigger = test_cfg.branch_action[s][b] == ACT_TRIGGER;
        case (test_cfg.branch_action[s][b])
          ACT_ADVANCE: target = test_cfg.branch_target[s][b];
          ACT_TRIGGER:
          target = (test_cfg.branch_kind[s][b] == BR_COUNTER) ? test_cfg.counter_cond[index] :
              index;
          default: target = 0;
        endcase
        return {1'b1, PosW'(p), trigger, StateW'(target)};
      end
    end
    return '0;
  endfunction

  // Fold F of the observation vector O of the word that has just run
  function bit [RecordWidth-1:0] observation_fold(const ref word_start_t start);
    bit [ObservationMax-1:0] vector;
    bit [RecordWidth-1:0] fold;
    int unsigned at;
    int unsigned held;
    bit held_values;

    vector = '0;
    at = 0;

    // steps
    for (int i = 0; i < SeqSteps; i++) begin
      if (i < sequencer.branch_steps) begin
        vector[at+sequencer.step_pos[i]] = 1;
        if (sequencer.step_trigger[i]) vector[at+build.spc+build.num_states] = 1;
        else vector[at+build.spc+sequencer.step_next[i]] = 1;
      end
      at += build.spc + build.num_states + 1;
    end

    // first-branch table, position fastest
    fire_any = '0;
    for (int k = 0; k < build.num_conditions; k++) fire_any |= fire_map[k];
    for (int s = 0; s < build.num_states; s++) begin
      for (int r = 0; r < build.spc; r++) begin
        if (fire_any != 0) vector[at+:TableEntryBits] = first_branch(s, r);
        if (vector[at+TableEntryBits-1]) tree_table_entries++;
        at += TableEntryBits;
      end
    end

    // counters, timers and holdoff
    held = at;
    for (int k = 0; k < build.num_counters; k++) begin
      vector[at+:CountBits] = start.count[k];
      at += CountBits;
    end
    for (int t = 0; t < build.num_timers; t++) begin
      vector[at+:TimeBits] = start.timer[t];
      at += TimeBits;
    end
    vector[at+:TimeBits] = start.hold_time;
    at += TimeBits;
    vector[at+:CountBits] = start.hold_events;
    at += CountBits;
    held_values = ((vector >> held) & ((ObservationMax'(1) << (at - held)) - 1)) != 0;

    // conditions, position fastest
    for (int k = 0; k < build.num_conditions; k++) begin
      for (int p = 0; p < build.spc; p++) begin
        vector[at+:ConditionBits] = {field_map[k][p], source_map[k][p], fire_map[k][p]};
        at += ConditionBits;
      end
    end
    observation_bits = at;
    tree_steps += sequencer.branch_steps;
    if (held_values) tree_held_words++;

    fold = '0;
    for (int unsigned i = 0; i < at; i++) fold[i%RecordWidth] ^= vector[i];
    if (fold != 0) tree_fold_words++;
    return fold;
  endfunction

  int unsigned observation_bits;  // length of O in the build

  // TREE SESSION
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

  // The sequencer result of one word as the record MISR takes it
  function bit [RecordWidth-1:0] tree_word(int unsigned word, bit [31:0] field_r[MaxSlots],
                                           bit [31:0] field_q[MaxSlots], bit [31:0] qual_r);
    lvt_exp_record_t records[$];
    fe_lane_t lanes[$];
    fe_marker_t markers[$];
    bit slot_events[MaxSlots];
    bit qual_fired[NumQualifiers];
    int qual_pos[NumQualifiers];
    bit [MaxSpc-1:0] fold;
    bit [MaxSpc-1:0] event_fold;
    bit [MaxSpc-1:0] level_fold;
    bit [SourceW-1:0] source_fold;
    bit [FieldW-1:0] field_fold;
    bit fold_bit;
    longint base;
    longint unsigned rearms_before;
    bit [RecordWidth-1:0] result;
    word_start_t start;

    base  = longint'(word) * build.spc;
    start = start_values(word == 0, base);
    foreach (fire_map[k]) fire_map[k] = '0;
    for (int s = 0; s < build.num_slots; s++) begin
      field_word(s, field_r[s], field_q[s], lanes, markers);
      slots[s].load_field_events(lanes, markers);
      slot_events[s] = slots[s].has_events();
    end
    for (int q = 0; q < NumQualifiers; q++) begin
      qual_pos[q] = (qual_r[2*q] || qual_r[2*q+1]) ? int'(qual_r[4+4*q+:4] % build.spc) : -1;
    end

    rearms_before = sequencer.rearms;
    sequencer.begin_word(base);
    fold = '0;
    event_fold = '0;
    level_fold = '0;
    source_fold = '0;
    field_fold = '0;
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
      fold_bit = 0;
      for (int k = 0; k < build.num_conditions; k++) begin
        fire_map[k][p]   = fires.fire[k];
        source_map[k][p] = fires.fire[k] ? SourceW'(fires.source[k]) : '0;
        field_map[k][p]  = fires.fire[k] ? FieldW'(fires.field[k]) : '0;
        fold_bit ^= fires.fire[k];
        if (fires.fire[k]) begin
          source_fold ^= SourceW'(fires.source[k]);
          field_fold ^= FieldW'(fires.field[k]);
        end
      end
      fold[p] = fold_bit;

      // comparator folds, levels after the clears and sets at p
      for (int s = 0; s < build.num_slots; s++) begin
        for (int c = 0; c < NumComparators; c++) begin
          if (slot_events[s] && slots[s].fired[c]) begin
            event_fold[p] ^= 1'b1;
            tree_events++;
          end
          level_fold[p] ^= slots[s].level(c);
        end
      end
      sequencer.run_sample(base + p, fires, records);
    end

    result = '0;
    result[1:0] = sequencer.arm;
    if (sequencer.arm == ARM_ARMED) result[4:2] = StateW'(sequencer.state);
    if (records.size() > 1) $error("lvt_model_bist: %0d triggers in one word", records.size());
    if (records.size() > 0) begin
      result[5] = 1;
      result[9:6] = PosW'(records[0].timestamp % build.spc);
      result[12:10] = records[0].state;
      result[15:13] = records[0].source;
      result[21:16] = records[0].field;
      tree_triggers++;
    end
    if (sequencer.rearms != rearms_before) begin
      result[22] = 1;
      result[26:23] = PosW'(sequencer.last_rearm % build.spc);
      tree_rearms++;
    end
    if (sequencer.stopped) begin
      result[27] = 1;
      if (tree_overruns == 0) tree_first_overrun = tree_words;
      tree_overruns++;
    end
    result[43:28] = fold;
    result[46:44] = source_fold;
    result[52:47] = field_fold;
    result[68:53] = event_fold;
    result[84:69] = level_fold;
    return result ^ observation_fold(start);
  endfunction

  function void tree_session(bit [31:0] seed, int unsigned length);
    lvt_model_lfsr field_generators[MaxSlots];
    lvt_model_lfsr qual_generator;
    lvt_model_lfsr config_generator;
    lvt_model_misr misr;
    bit [31:0] words[$];
    bit [31:0] field_r[MaxSlots];
    bit [31:0] field_q[MaxSlots];
    int unsigned remaining;
    int unsigned period_length;

    for (int s = 0; s < build.num_slots; s++) begin
      field_generators[s] = new(seed, GenField + s);
      slots[s] = new(s, build);
    end
    qual_generator   = new(seed, GenQual);
    config_generator = new(seed, GenConfig);
    foreach (conditions[k]) conditions[k] = new(k, build);
    sequencer = new(build);
    misr = new(RecordWidth);
    tree_words = 0;
    tree_periods = 0;
    tree_triggers = 0;
    tree_rearms = 0;
    tree_overruns = 0;
    tree_first_overrun = -1;
    tree_references = 0;
    tree_events = 0;
    tree_fold_words = 0;
    tree_steps = 0;
    tree_table_entries = 0;
    tree_held_words = 0;

    remaining = length;
    while (remaining > 0) begin
      // commit of the period's test configuration
      words.delete();
      for (int n = 0; n < config_words(); n++) words.push_back(config_generator.next());
      mask_words(tree_periods, words);
      test_cfg = decode_config(words);
      for (int s = 0; s < build.num_slots; s++) begin
        slots[s].configure(test_cfg);
        slots[s].restart();
        open[s] = 0;
      end
      foreach (conditions[k]) conditions[k].configure(test_cfg);
      sequencer.configure(test_cfg);
      sequencer.arm_from(0);
      tree_periods++;

      period_length = (remaining < PeriodWords) ? remaining : PeriodWords;
      for (int unsigned w = 0; w < period_length; w++) begin
        for (int s = 0; s < build.num_slots; s++) begin
          field_r[s] = field_generators[s].next();
          field_q[s] = field_generators[s].next();
        end
        misr.take(lvt_model_misr::MaxWidth'(tree_word(w, field_r, field_q, qual_generator.next())));
        tree_words++;
      end
      remaining -= period_length;
    end
    sig_rec = misr.signature();
  endfunction

endclass
