// Stimulus, reference model and scoreboard of the lvt_tree unit testbench.
package tree_tb_pkg;
  import lvt_pkg::*;

  // WORD AND CONFIGURATION
  class tree_word #(
      int unsigned NS  = 4,
      int unsigned SPC = 16,
      int unsigned NL  = 3
  );
    bit valid;
    bit [EpochW-1:0] epoch;
    bit [NS-1:0] slot_enable;
    fe_lane_t lane[NS][NL];
    fe_marker_t marker[NS][NumMarkers];
    bit qual_valid[NumQualifiers];
    int unsigned qual_pos[NumQualifiers];

    function new();
      valid = 1'b0;
      epoch = '0;
      slot_enable = '1;
      foreach (lane[s, k]) lane[s][k] = '0;
      foreach (marker[s, m]) marker[s][m] = '0;
      foreach (qual_valid[q]) begin
        qual_valid[q] = 1'b0;
        qual_pos[q]   = 0;
      end
    endfunction
  endclass

  class tree_config #(
      int unsigned NS = 4,
      int unsigned NC = 8
  );
    cmp_cfg_t  cmp [NS] [NumComparators];
    cond_cfg_t cond[NC];

    function new();
      foreach (cmp[s, c]) cmp[s][c] = '0;
      foreach (cond[k]) cond[k] = '0;
    endfunction
  endclass

  // Expected outputs of one word, two clocks after it enters
  class tree_result #(
      int unsigned SPC = 16,
      int unsigned NC  = 8
  );
    bit valid;
    bit [EpochW-1:0] epoch;
    bit fire[NC][SPC];
    int unsigned source[NC][SPC];
    int unsigned field[NC][SPC];

    function new();
      valid = 1'b0;
      epoch = '0;
      foreach (fire[k, p]) begin
        fire[k][p]   = 1'b0;
        source[k][p] = 0;
        field[k][p]  = 0;
      end
    endfunction
  endclass

  // REFERENCE MODEL
  // Written from the comparator and condition rules alone. It keeps the whole
  // known value of an instance and reasons on the interval of consistent values.
  class tree_model #(
      int unsigned NS  = 4,
      int unsigned SPC = 16,
      int unsigned NL  = 3,
      int unsigned NC  = 8
  );
    typedef tree_word#(NS, SPC, NL) word_t;
    typedef tree_config#(NS, NC) config_t;
    typedef tree_result#(SPC, NC) result_t;

    bit live[NS][NumComparators];
    longint unsigned value[NS][NumComparators];
    longint unsigned known[NS][NumComparators];
    bit level[NS][NumComparators];
    bit [EpochW-1:0] last_epoch;

    // format of a CAN identifier or an I2C address
    bit gate[NS][NumComparators];  // format known and agreeing
    bit held[NS][NumComparators];  // value decided before the format was known
    bit held_match[NS][NumComparators];
    bit [4:0] prefix[NS][NumComparators];  // first five I2C address bits

    // value bits of the instance against A and B, as the self-test observes them
    bit mismatch[NS][NumComparators];
    bit [1:0] order_low[NS][NumComparators];
    bit [1:0] order_high[NS][NumComparators];
    bit format_seen[NS][NumComparators];  // CAN_ID or I2C_ADDR selected since the restart

    function new();
      reset();
    endfunction

    function void reset();
      foreach (live[s, c]) begin
        live[s][c]  = 1'b0;
        value[s][c] = 0;
        known[s][c] = 0;
        level[s][c] = 1'b0;
        gate[s][c] = 1'b0;
        held[s][c] = 1'b0;
        held_match[s][c] = 1'b0;
        prefix[s][c] = '0;
      end
      clear_observed();
      last_epoch = '0;
    endfunction

    // ORDER CODES AND THE OBSERVED STATE
    localparam bit [1:0] OrderEq = 2'd0;
    localparam bit [1:0] OrderLt = 2'd1;
    localparam bit [1:0] OrderGt = 2'd2;

    function void clear_observed();
      foreach (mismatch[s, c]) begin
        held[s][c] = 1'b0;
        held_match[s][c] = 1'b0;
        mismatch[s][c] = 1'b0;
        order_low[s][c] = OrderEq;
        order_high[s][c] = OrderEq;
        format_seen[s][c] = 1'b0;
      end
    endfunction

    // A selected lane folds its bit into the mismatch and the orders, decided or not.
    function void observe_lane(int unsigned s, int unsigned c, cmp_cfg_t cfg, fe_lane_t ln);
      longint unsigned above = ~((64'd1 << (ln.width_m1 + 1)) - 1) & 64'hFFFF_FFFF;
      bit low_bit = cfg.a[ln.weight];
      bit high_bit = cfg.b[ln.weight];
      if (ln.first) begin
        mismatch[s][c] = (64'(cfg.a & cfg.b) & above) != 0;
        order_low[s][c] = (ln.msb_first && (64'(cfg.a) & above) != 0) ? OrderLt : OrderEq;
        order_high[s][c] = (ln.msb_first && (64'(cfg.b) & above) != 0) ? OrderLt : OrderEq;
      end
      if (ln.value != low_bit && high_bit) mismatch[s][c] = 1'b1;
      if (ln.value != low_bit && (!ln.msb_first || order_low[s][c] == OrderEq)) begin
        order_low[s][c] = ln.value ? OrderGt : OrderLt;
      end
      if (ln.value != high_bit && (!ln.msb_first || order_high[s][c] == OrderEq)) begin
        order_high[s][c] = ln.value ? OrderGt : OrderLt;
      end
    endfunction

    // LIVE at bit 0 up to ORD_HIGH at bits 7:6
    function bit [7:0] observed(int unsigned s, int unsigned c);
      return {order_high[s][c], order_low[s][c], mismatch[s][c], held_match[s][c], held[s][c],
              live[s][c]};
    endfunction

    static function bit selects(cmp_cfg_t cfg, field_id_e id, int unsigned occ);
      if (!cfg.enable || cfg.field == FIELD_NONE || id != cfg.field) return 1'b0;
      return cfg.occ_any || (occ == cfg.occurrence);
    endfunction

    // Decision on the bits known so far. Returns 1 when decided, with the match.
    static function bit judge(cmp_cfg_t cfg, longint unsigned val, longint unsigned kn,
                              int unsigned width, bit msb_first, bit last, output bit match);
      longint unsigned full = 64'hFFFF_FFFF;
      longint unsigned wmask = (width >= 32) ? full : ((64'd1 << width) - 1);
      longint unsigned all_known = (kn | (full & ~wmask)) & full;
      longint unsigned a = 64'(cfg.a);
      longint unsigned b = 64'(cfg.b);
      longint unsigned lo = val & full;
      longint unsigned hi = (val | (full & ~all_known)) & full;
      bit mism = (((val ^ a) & b & all_known) != 0);
      bit every = ((b & ~all_known & full) == 0);
      bit in_iv = (a <= lo) && (hi <= b);
      bit out_iv = (a > b) || (hi < a) || (lo > b);
      bit decided;
      if (cfg.kind == CMP_MASK_EQ || cfg.kind == CMP_MASK_NE) begin
        decided = mism || every || last;
        match   = (cfg.kind == CMP_MASK_EQ) ? !mism : mism;
      end else begin
        decided = msb_first ? (in_iv || out_iv || last) : last;
        match   = (cfg.kind == CMP_IN_RANGE) ? in_iv : !in_iv;
      end
      return decided;
    endfunction

    static function bit has_format(cmp_cfg_t cfg);
      return cfg.field == CAN_ID || cfg.field == I2C_ADDR;
    endfunction

    // Where a lane's bit sits in the value the comparator reads, if at all. A
    // standard CAN identifier is the 11 base bits, and a 10-bit I2C address is
    // read from the lanes of width 10 only.
    static function bit value_bit(cmp_cfg_t cfg, fe_lane_t ln, output int unsigned weight,
                                  output int unsigned width, output bit last);
      weight = ln.weight;
      width  = ln.width_m1 + 1;
      last   = ln.last;
      if (cfg.field == CAN_ID && !cfg.format) begin
        if (ln.weight < 18) return 1'b0;
        weight = ln.weight - 18;
        width  = 11;
        last   = (ln.weight == 18);
      end
      if (cfg.field == I2C_ADDR && cfg.format && ln.width_m1 != 9) return 1'b0;
      return 1'b1;
    endfunction

    static function bit event_matches(cmp_cfg_t cfg);
      bit match;
      void'(judge(cfg, 1, 1, 1, 1'b0, 1'b1, match));
      return match;
    endfunction

    function void step(word_t w, config_t cfg, result_t res);
      bit set_at[NS][NumComparators][SPC];
      bit clr_at[NS][NumComparators][SPC];
      bit lvl_at[NS][NumComparators][SPC];
      bit qual_at[NumQualifiers][SPC];

      if (w.epoch != last_epoch) begin
        foreach (live[s, c]) begin
          live[s][c]  = 1'b0;
          level[s][c] = 1'b0;
        end
        clear_observed();
      end
      foreach (format_seen[s, c]) format_seen[s][c] |= has_format(cfg.cmp[s][c]);
      last_epoch = w.epoch;
      res.valid  = w.valid;
      res.epoch  = w.epoch;
      if (!w.valid) return;

      foreach (set_at[s, c, p]) begin
        set_at[s][c][p] = 1'b0;
        clr_at[s][c][p] = 1'b0;
      end

      // comparators, position by position: markers, then lanes (bit, then error)
      for (int unsigned s = 0; s < NS; s++) begin
        if (!w.slot_enable[s]) continue;
        for (int unsigned p = 0; p < SPC; p++) begin
          for (int unsigned m = 0; m < NumMarkers; m++) begin
            fe_marker_t mk = w.marker[s][m];
            if (!mk.valid || mk.pos != p) continue;
            for (int unsigned c = 0; c < NumComparators; c++) begin
              if (mk.frame_start || mk.abort) begin
                live[s][c] = 1'b0;
                clr_at[s][c][p] = 1'b1;
              end
              if (mk.field != FIELD_NONE && selects(cfg.cmp[s][c], mk.field, 0)) begin
                live[s][c] = 1'b0;
                clr_at[s][c][p] = 1'b1;
                if (event_matches(cfg.cmp[s][c])) set_at[s][c][p] = 1'b1;
              end
            end
          end
          for (int unsigned k = 0; k < NL; k++) begin
            fe_lane_t ln = w.lane[s][k];
            if (ln.pos != p) continue;
            for (int unsigned c = 0; c < NumComparators; c++) begin
              cmp_cfg_t cc = cfg.cmp[s][c];
              if (ln.valid && selects(cc, ln.field, ln.occurrence)) begin
                int unsigned vw;
                int unsigned vwidth;
                bit vlast;
                bit reveal = 1'b0;
                bit ten_bit = 1'b0;
                observe_lane(s, c, cc, ln);
                if (ln.first) begin
                  live[s][c] = 1'b1;
                  value[s][c] = 0;
                  known[s][c] = 0;
                  clr_at[s][c][p] = 1'b1;
                  gate[s][c] = !has_format(cc);
                  held[s][c] = 1'b0;
                  prefix[s][c] = '0;
                end
                if (live[s][c] && !held[s][c] && value_bit(cc, ln, vw, vwidth, vlast)) begin
                  bit match;
                  value[s][c] |= longint'(ln.value) << vw;
                  known[s][c] |= 64'd1 << vw;
                  if (judge(cc, value[s][c], known[s][c], vwidth, ln.msb_first, vlast, match)) begin
                    held[s][c] = 1'b1;
                    held_match[s][c] = match;
                  end
                end
                // The fifth I2C address bit shows a 10-bit address by the prefix 11110.
                if (live[s][c] && cc.field == I2C_ADDR && ln.width_m1 == 6 && ln.weight >= 2) begin
                  prefix[s][c] = {prefix[s][c][3:0], ln.value};
                  if (ln.weight == 2) begin
                    reveal  = 1'b1;
                    ten_bit = (prefix[s][c] == 5'b11110);
                  end
                end
                if (live[s][c] && !gate[s][c] && reveal) begin
                  gate[s][c] = (ten_bit == cc.format);
                  live[s][c] = gate[s][c];
                end
                if (live[s][c] && gate[s][c] && held[s][c]) begin
                  live[s][c] = 1'b0;
                  if (held_match[s][c]) set_at[s][c][p] = 1'b1;
                end
              end
              // The IDE bit of the frame shows the identifier format.
              if (ln.valid && ln.field == CAN_IDE && cc.field == CAN_ID && cc.enable &&
                  live[s][c] && !gate[s][c]) begin
                gate[s][c] = (ln.value == cc.format);
                live[s][c] = gate[s][c];
                if (live[s][c] && held[s][c]) begin
                  live[s][c] = 1'b0;
                  if (held_match[s][c]) set_at[s][c][p] = 1'b1;
                end
              end
              if (ln.err_valid && selects(cc, ln.err_field, 0)) begin
                live[s][c] = 1'b0;
                clr_at[s][c][p] = 1'b1;
                if (event_matches(cc)) set_at[s][c][p] = 1'b1;
              end
            end
          end
        end
      end

      // levels after every position
      for (int unsigned s = 0; s < NS; s++) begin
        for (int unsigned c = 0; c < NumComparators; c++) begin
          for (int unsigned p = 0; p < SPC; p++) begin
            if (set_at[s][c][p]) level[s][c] = 1'b1;
            else if (clr_at[s][c][p]) level[s][c] = 1'b0;
            lvl_at[s][c][p] = level[s][c];
          end
        end
      end

      foreach (qual_at[q, p]) qual_at[q][p] = w.qual_valid[q] && (w.qual_pos[q] == p);

      // conditions
      for (int unsigned k = 0; k < NC; k++) begin
        cond_cfg_t cd = cfg.cond[k];
        for (int unsigned p = 0; p < SPC; p++) begin
          bit has_child = 1'b0;
          bit any_fire = 1'b0;
          bit all_level = 1'b1;
          bit any_level = 1'b0;
          int first_child = -1;
          int unsigned first_field = 0;
          for (int unsigned s = 0; s < NS; s++) begin
            bit t_level;
            bit t_event = 1'b0;
            int lowest = -1;
            if (!cd.slot_mask[s] || cd.cmp_mask[s] == 0) continue;
            has_child = 1'b1;
            t_level   = cd.slot_and[s] ? 1'b1 : 1'b0;
            for (int unsigned c = 0; c < NumComparators; c++) begin
              if (!cd.cmp_mask[s][c]) continue;
              if (cd.slot_and[s]) t_level &= lvl_at[s][c][p];
              else t_level |= lvl_at[s][c][p];
              if (set_at[s][c][p]) begin
                t_event = 1'b1;
                if (lowest < 0) lowest = c;
              end
            end
            all_level &= t_level;
            any_level |= t_level;
            if (t_event && t_level) begin
              any_fire = 1'b1;
              if (first_child < 0) begin
                first_child = s;
                first_field = cfg.cmp[s][lowest].field;
              end
            end
          end
          for (int unsigned q = 0; q < NumQualifiers; q++) begin
            if (!cd.qual_mask[q]) continue;
            has_child = 1'b1;
            all_level &= qual_at[q][p];
            any_level |= qual_at[q][p];
            if (qual_at[q][p]) begin
              any_fire = 1'b1;
              if (first_child < 0) begin
                first_child = 4 + q;
                first_field = QUAL0 + q;
              end
            end
          end
          if (cd.enable && has_child && any_fire && (cd.top_and ? all_level : any_level)) begin
            res.fire[k][p]   = 1'b1;
            res.source[k][p] = first_child;
            res.field[k][p]  = first_field;
          end
        end
      end
    endfunction
  endclass

  // RANDOM STIMULUS
  class tree_gen #(
      int unsigned NS  = 4,
      int unsigned SPC = 16,
      int unsigned NL  = 3,
      int unsigned NC  = 8
  );
    typedef tree_word#(NS, SPC, NL) word_t;
    typedef tree_config#(NS, NC) config_t;

    localparam int unsigned NumFields = 3;
    localparam int unsigned NumErrors = 5;
    field_id_e field_set[NumFields] = '{UART_DATA, UART_PARITY, SPI_WORD};
    field_id_e error_set[NumErrors] = '{
        UART_PARITY_ERR,
        UART_FRAME_ERR,
        UART_BREAK,
        SPI_CS_ABORT,
        BITRATE_ERR
    };

    bit [31:0] pool[6];
    int unsigned bubble_pct;
    int unsigned marker_pct;
    int unsigned error_pct;
    int unsigned epoch_pct;
    int unsigned enable_pct;
    int unsigned qual_pct;
    bit [EpochW-1:0] epoch;
    bit [NS-1:0] slot_enable;

    // open instance per slot
    bit inst_open[NS];
    field_id_e inst_field[NS];
    int unsigned inst_occ[NS];
    int unsigned inst_width[NS];
    bit inst_msb[NS];
    bit [31:0] inst_value[NS];
    int unsigned inst_index[NS];
    int unsigned occ_count[NS][64];

    // lanes of a CAN identifier or an I2C address still to come, per slot
    fe_lane_t script[NS][$];
    int unsigned format_pct;

    function new();
      pool[0] = 32'h12;
      pool[1] = 32'h34;
      for (int i = 2; i < 6; i++) pool[i] = $urandom();
      bubble_pct = $urandom_range(0, 30);
      marker_pct = $urandom_range(2, 25);
      error_pct = $urandom_range(0, 15);
      epoch_pct = $urandom_range(0, 2);
      enable_pct = ($urandom_range(0, 3) == 0) ? 3 : 0;
      qual_pct = $urandom_range(0, 20);
      format_pct = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(10, 40);
      epoch = '0;
      slot_enable = '1;
      foreach (inst_open[s]) begin
        inst_open[s] = 1'b0;
        foreach (occ_count[s][f]) occ_count[s][f] = 0;
      end
    endfunction

    function bit [31:0] pick_value(int unsigned width);
      bit [31:0] v;
      bit [31:0] wmask = (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
      case ($urandom_range(
          0, 3
      ))
        0, 1: v = pool[$urandom_range(0, 5)];
        2: v = pool[$urandom_range(0, 5)] ^ (32'd1 << $urandom_range(0, 31));
        default: v = $urandom();
      endcase
      return v & wmask;
    endfunction

    function int unsigned pick_width();
      case ($urandom_range(
          0, 5
      ))
        0: return 8;
        1: return $urandom_range(1, 4);
        2: return 32;
        default: return $urandom_range(1, 32);
      endcase
    endfunction

    function config_t make_config();
      config_t cfg = new();
      foreach (cfg.cmp[s, c]) begin
        cmp_cfg_t cc = '0;
        int unsigned width = pick_width();
        cc.enable = ($urandom_range(0, 7) != 0);
        cc.kind   = cmp_kind_e'($urandom_range(0, 3));
        if ($urandom_range(0, 4) == 0) cc.field = error_set[$urandom_range(0, NumErrors-1)];
        else cc.field = field_set[$urandom_range(0, NumFields-1)];
        cc.occ_any = $urandom_range(0, 1);
        cc.occurrence = $urandom_range(0, 2);
        cc.format = $urandom_range(0, 1);
        if (format_pct != 0 && $urandom_range(0, 2) == 0) begin
          cc.field = $urandom_range(0, 1) ? CAN_ID : I2C_ADDR;
          if (cc.field == CAN_ID) width = cc.format ? 29 : 11;
          else width = cc.format ? 10 : 7;
          if ($urandom_range(0, 3) == 0) cc.occ_any = 1'b0;
          if (!cc.occ_any && $urandom_range(0, 3) != 0) cc.occurrence = '0;
        end
        if (cc.kind == CMP_MASK_EQ || cc.kind == CMP_MASK_NE) begin
          cc.a = pick_value(width);
          case ($urandom_range(
              0, 5
          ))
            0: cc.b = '0;
            1: cc.b = 32'hFF;
            2: cc.b = '1;
            3: cc.b = 32'd1 << $urandom_range(0, 31);
            default: cc.b = $urandom();
          endcase
        end else begin
          bit [31:0] x = pick_value(width);
          bit [31:0] y = pick_value(width);
          if ($urandom_range(0, 5) == 0) begin
            cc.a = x;
            cc.b = y;
          end else begin
            cc.a = (x < y) ? x : y;
            cc.b = (x < y) ? y : x;
          end
          if ($urandom_range(0, 3) == 0) cc.a = '0;
        end
        cfg.cmp[s][c] = cc;
      end
      foreach (cfg.cond[k]) begin
        cond_cfg_t cd = '0;
        cd.enable = ($urandom_range(0, 9) != 0);
        for (int unsigned s = 0; s < NS; s++) begin
          cd.slot_mask[s] = ($urandom_range(0, 2) != 0);
          cd.cmp_mask[s]  = NumComparators'($urandom_range(0, (1 << NumComparators) - 1));
          cd.slot_and[s]  = $urandom_range(0, 1);
        end
        for (int unsigned q = 0; q < NumQualifiers; q++)
        cd.qual_mask[q] = ($urandom_range(0, 4) == 0);
        cd.top_and  = $urandom_range(0, 1);
        cfg.cond[k] = cd;
      end
      return cfg;
    endfunction

    // positions of n distinct samples, ascending
    function void pick_positions(int unsigned n, ref int unsigned pos[$]);
      bit taken[SPC];
      pos.delete();
      foreach (taken[p]) taken[p] = 1'b0;
      while (pos.size() < n) begin
        int unsigned p = $urandom_range(0, SPC - 1);
        if (!taken[p]) begin
          taken[p] = 1'b1;
          pos.push_back(p);
        end
      end
      pos.sort();
    endfunction

    function void end_frame(int unsigned s, bit new_frame);
      inst_open[s] = 1'b0;
      script[s].delete();
      if (new_frame) foreach (occ_count[s][f]) occ_count[s][f] = 0;
    endfunction

    function fe_lane_t script_lane(field_id_e id, bit value, int unsigned weight,
                                   int unsigned width_m1, bit first, bit last);
      fe_lane_t ln = '0;
      ln.valid = 1'b1;
      ln.field = id;
      ln.value = value;
      ln.weight = WeightW'(weight);
      ln.width_m1 = WeightW'(width_m1);
      ln.first = first;
      ln.last = last;
      ln.msb_first = 1'b1;
      return ln;
    endfunction

    // A CAN identifier with its IDE bit, as the specification lays out the lanes
    function void script_can(int unsigned s);
      bit extended = $urandom_range(0, 1);
      bit [28:0] id = 29'(pick_value(extended ? 29 : 11));
      if (!extended) id = id << 18;
      for (int w = 28; w >= 18; w--) script[s].push_back(script_lane(CAN_ID, id[w], w, 28, w == 28, 1'b0));
      script[s].push_back(script_lane(CAN_IDE, extended, 0, 0, 1'b1, 1'b1));
      if (extended) begin
        for (int w = 17; w >= 0; w--) script[s].push_back(script_lane(CAN_ID, id[w], w, 28, 1'b0, w == 0));
      end
      script[s].push_back(script_lane(CAN_RTR, $urandom_range(0, 1), 0, 0, 1'b1, 1'b1));
    endfunction

    // A 7-bit or 10-bit I2C address, the read bit and the acknowledge
    function void script_i2c(int unsigned s);
      bit ten_bit = $urandom_range(0, 1);
      bit read = $urandom_range(0, 3) == 0;
      bit [9:0] address = 10'(pick_value(ten_bit ? 10 : 7));
      if (!ten_bit) begin
        for (int w = 6; w >= 0; w--) script[s].push_back(script_lane(I2C_ADDR, address[w], w, 6, w == 6, w == 0));
      end else begin
        bit [4:0] prefix = 5'b11110;
        for (int i = 0; i < 5; i++) script[s].push_back(script_lane(I2C_ADDR, prefix[4-i], 6 - i, 6, i == 0, 1'b0));
        for (int w = 9; w >= 8; w--) script[s].push_back(script_lane(I2C_ADDR, address[w], w, 9, 1'b0, 1'b0));
      end
      script[s].push_back(script_lane(I2C_RW, read, 0, 0, 1'b1, 1'b1));
      script[s].push_back(script_lane(I2C_ACK, 1'b0, 0, 0, 1'b1, 1'b1));
      if (ten_bit && !read) begin
        for (int w = 7; w >= 0; w--) script[s].push_back(script_lane(I2C_ADDR, address[w], w, 9, 1'b0, w == 0));
      end
    endfunction

    function fe_lane_t next_bit(int unsigned s);
      fe_lane_t ln = '0;
      int unsigned weight;
      if (!inst_open[s] && script[s].size() == 0 && $urandom_range(0, 99) < format_pct) begin
        if ($urandom_range(0, 1) == 0) script_can(s);
        else script_i2c(s);
      end
      if (script[s].size() != 0) return script[s].pop_front();
      if (!inst_open[s]) begin
        field_id_e f = field_set[$urandom_range(0, NumFields-1)];
        inst_open[s]  = 1'b1;
        inst_field[s] = f;
        inst_occ[s]   = occ_count[s][f];
        if (occ_count[s][f] < 15) occ_count[s][f]++;
        inst_width[s] = pick_width();
        inst_msb[s]   = $urandom_range(0, 1);
        inst_value[s] = pick_value(inst_width[s]);
        inst_index[s] = 0;
      end
      weight = inst_msb[s] ? (inst_width[s] - 1 - inst_index[s]) : inst_index[s];
      ln.valid = 1'b1;
      ln.field = inst_field[s];
      ln.occurrence = OccW'(inst_occ[s]);
      ln.value = inst_value[s][weight];
      ln.weight = WeightW'(weight);
      ln.width_m1 = WeightW'(inst_width[s] - 1);
      ln.first = (inst_index[s] == 0);
      ln.last = (inst_index[s] == inst_width[s] - 1);
      ln.msb_first = inst_msb[s];
      inst_index[s]++;
      if (ln.last) inst_open[s] = 1'b0;
      return ln;
    endfunction

    function word_t make_word();
      word_t w = new();
      if ($urandom_range(0, 99) < epoch_pct)
        epoch = epoch + EpochW'($urandom_range(1, (1 << EpochW) - 1));
      w.epoch = epoch;
      if (enable_pct != 0 && $urandom_range(0, 99) < enable_pct) slot_enable = NS'($urandom());
      w.slot_enable = slot_enable;
      w.valid = ($urandom_range(0, 99) >= bubble_pct);

      // bubbles carry junk that must be ignored
      if (!w.valid) begin
        foreach (w.lane[s, k])
        w.lane[s][k] = fe_lane_t'($bits(fe_lane_t)'({$urandom(), $urandom()}));
        foreach (w.marker[s, m]) w.marker[s][m] = fe_marker_t'($bits(fe_marker_t)'($urandom()));
        foreach (w.qual_valid[q]) begin
          w.qual_valid[q] = $urandom_range(0, 1);
          w.qual_pos[q]   = $urandom_range(0, SPC - 1);
        end
        return w;
      end

      for (int unsigned s = 0; s < NS; s++) begin
        int unsigned lane_pos[$];
        int unsigned mark_pos[$];
        int unsigned num_lanes = $urandom_range(0, NL);
        int unsigned num_marks = 0;
        int unsigned li = 0;
        int unsigned mi = 0;
        if ($urandom_range(0, 3) == 0) num_lanes = NL;

        // An idle slot's decoder is held as well, so its stream pauses. The
        // lanes carry junk that the tree must not see.
        if (!slot_enable[s]) begin
          foreach (w.lane[s][k])
          w.lane[s][k] = fe_lane_t'($bits(fe_lane_t)'({$urandom(), $urandom()}));
          foreach (w.marker[s][m]) w.marker[s][m] = fe_marker_t'($bits(fe_marker_t)'($urandom()));
          continue;
        end

        for (int unsigned m = 0; m < NumMarkers; m++) begin
          if ($urandom_range(0, 99) < marker_pct) num_marks++;
        end
        pick_positions(num_lanes, lane_pos);
        for (int unsigned m = 0; m < num_marks; m++) mark_pos.push_back($urandom_range(0, SPC - 1));
        mark_pos.sort();

        // walk in sample order, markers ahead of lanes at one position
        while (li < num_lanes || mi < num_marks) begin
          if (mi < num_marks && (li >= num_lanes || mark_pos[mi] <= lane_pos[li])) begin
            fe_marker_t mk = '0;
            mk.valid = 1'b1;
            mk.pos   = PosW'(mark_pos[mi]);
            case ($urandom_range(
                0, 4
            ))
              0, 1: begin
                mk.frame_start = 1'b1;
                mk.field = ($urandom_range(0, 3) == 0) ? I2C_START : FIELD_NONE;
                end_frame(s, 1'b1);
              end
              2, 3: begin
                mk.abort = 1'b1;
                mk.field = ($urandom_range(0, 1) == 0) ? SPI_CS_ABORT : BITRATE_ERR;
                if ($urandom_range(0, 4) == 0) mk.field = FIELD_NONE;
                end_frame(s, 1'b0);
              end
              default: begin
                mk.field = error_set[$urandom_range(0, NumErrors-1)];
              end
            endcase
            w.marker[s][mi] = mk;
            mi++;
          end else begin
            fe_lane_t ln = '0;
            bit err = ($urandom_range(0, 99) < error_pct);
            if (!err || $urandom_range(0, 2) != 0) ln = next_bit(s);
            if (err) begin
              ln.err_valid = 1'b1;
              ln.err_field = error_set[$urandom_range(0, NumErrors-1)];
            end
            ln.pos = PosW'(lane_pos[li]);
            w.lane[s][li] = ln;
            li++;
          end
        end
      end

      foreach (w.qual_valid[q]) begin
        w.qual_valid[q] = ($urandom_range(0, 99) < qual_pct);
        w.qual_pos[q]   = $urandom_range(0, SPC - 1);
      end
      return w;
    endfunction
  endclass

  // DIRECTED STREAMS
  // Items are placed by sample time, and the words are cut from the timeline.
  class tree_stream #(
      int unsigned NS  = 4,
      int unsigned SPC = 16,
      int unsigned NL  = 3
  );
    typedef tree_word#(NS, SPC, NL) word_t;

    word_t words[$];
    int unsigned used_lanes[$][NS];
    int unsigned used_marks[$][NS];

    function word_t at(int unsigned t);
      while (words.size() <= t / SPC) begin
        word_t w = new();
        int unsigned none[NS];
        w.valid = 1'b1;
        foreach (none[s]) none[s] = 0;
        words.push_back(w);
        used_lanes.push_back(none);
        used_marks.push_back(none);
      end
      return words[t/SPC];
    endfunction

    function void add_marker(int unsigned s, int unsigned t, bit frame_start, bit abort,
                             field_id_e id);
      word_t w = at(t);
      fe_marker_t mk = '0;
      int unsigned m = used_marks[t/SPC][s];
      mk.valid = 1'b1;
      mk.frame_start = frame_start;
      mk.abort = abort;
      mk.field = id;
      mk.pos = PosW'(t % SPC);
      w.marker[s][m] = mk;
      used_marks[t/SPC][s] = m + 1;
    endfunction

    function void add_qual(int unsigned q, int unsigned t);
      word_t w = at(t);
      w.qual_valid[q] = 1'b1;
      w.qual_pos[q]   = t % SPC;
    endfunction

    // Places bits [0, count) of a field instance every spacing samples from t.
    // Returns the time of the last bit placed.
    function int unsigned add_field(int unsigned s, int unsigned t, int unsigned spacing,
                                    field_id_e id, int unsigned occ, int unsigned width,
                                    bit msb_first, bit [31:0] value, int unsigned count);
      int unsigned last_t = t;
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned tt = t + i * spacing;
        word_t w = at(tt);
        int unsigned k = used_lanes[tt/SPC][s];
        int unsigned weight = msb_first ? (width - 1 - i) : i;
        fe_lane_t ln = '0;
        ln.valid = 1'b1;
        ln.field = id;
        ln.occurrence = OccW'(occ);
        ln.value = value[weight];
        ln.weight = WeightW'(weight);
        ln.width_m1 = WeightW'(width - 1);
        ln.first = (i == 0);
        ln.last = (i == width - 1);
        ln.msb_first = msb_first;
        ln.pos = PosW'(tt % SPC);
        w.lane[s][k] = ln;
        used_lanes[tt/SPC][s] = k + 1;
        last_t = tt;
      end
      return last_t;
    endfunction

    // One lane of any shape, most significant first
    function void add_lane(int unsigned s, int unsigned t, field_id_e id, int unsigned occ, bit value,
                           int unsigned weight, int unsigned width_m1, bit first, bit last);
      word_t w = at(t);
      int unsigned k = used_lanes[t/SPC][s];
      fe_lane_t ln = '0;
      ln.valid = 1'b1;
      ln.field = id;
      ln.occurrence = OccW'(occ);
      ln.value = value;
      ln.weight = WeightW'(weight);
      ln.width_m1 = WeightW'(width_m1);
      ln.first = first;
      ln.last = last;
      ln.msb_first = 1'b1;
      ln.pos = PosW'(t % SPC);
      w.lane[s][k] = ln;
      used_lanes[t/SPC][s] = k + 1;
    endfunction

    // idle words so the pipeline drains
    function void pad(int unsigned count);
      void'(at((words.size() + count) * SPC - 1));
    endfunction
  endclass

endpackage
