// Stimulus configuration and reference model of the sample front end.
package tb_front_pkg;

  localparam int MaxCh = 16;
  localparam int MaxSpc = 16;
  localparam int MaxSlots = 4;
  localparam int Lines = 3;
  localparam int Quals = 2;

  typedef bit [MaxSpc-1:0] word_t[MaxCh];

  // CONFIGURATION
  // Drawn with $urandom once per commit. Run lengths shape the stimulus and
  // are not seen by the design.
  class front_cfg;
    int id;
    int nc;
    int spc;
    int ns;
    int glitch[MaxCh];
    int line_ch[MaxSlots][Lines];
    bit line_inv[MaxSlots][Lines];
    int q_kind[Quals];
    int q_clock[Quals];
    bit q_falling[Quals];
    bit [MaxCh-1:0] q_mask[Quals];
    int q_setup[Quals];
    int q_hold[Quals];
    int q_pulse[Quals];
    bit q_low[Quals];
    int q_mode[Quals];
    longint q_min[Quals];
    longint q_max[Quals];
    int run[MaxCh];

    function new(int id, int nc, int spc, int ns);
      this.id  = id;
      this.nc  = nc;
      this.spc = spc;
      this.ns  = ns;
      draw();
    endfunction

    function int pick_margin();
      case ($urandom_range(
          0, 9
      ))
        0, 1: return 0;
        2: return 255;
        3: return $urandom_range(0, 255);
        4, 5, 6: return $urandom_range(1, 4);
        default: return $urandom_range(1, 3 * spc);
      endcase
    endfunction

    function longint pick_width();
      case ($urandom_range(
          0, 7
      ))
        0: return 0;
        1: return 64'hFFFF_FFFF;
        default: return $urandom_range(1, 2 * spc + 8);
      endcase
    endfunction

    function void draw();
      int runs[7] = '{1, 2, 3, 5, 9, 17, 40};
      for (int ch = 0; ch < MaxCh; ch++) begin
        case ($urandom_range(
            0, 5
        ))
          0: glitch[ch] = 0;
          1: glitch[ch] = 1;
          2: glitch[ch] = spc;
          3: glitch[ch] = spc - 1;
          default: glitch[ch] = $urandom_range(0, spc);
        endcase
        run[ch] = runs[$urandom_range(0, 6)];
      end
      for (int s = 0; s < MaxSlots; s++) begin
        for (int l = 0; l < Lines; l++) begin
          line_ch[s][l]  = $urandom_range(0, nc - 1);
          line_inv[s][l] = 1'($urandom_range(0, 1));
        end
      end
      for (int q = 0; q < Quals; q++) begin
        q_kind[q]    = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, 2);
        q_clock[q]   = $urandom_range(0, nc - 1);
        q_falling[q] = 1'($urandom_range(0, 1));
        case ($urandom_range(
            0, 5
        ))
          0: q_mask[q] = '0;
          1, 2: q_mask[q] = MaxCh'(1) << $urandom_range(0, nc - 1);
          default: q_mask[q] = MaxCh'($urandom()) & MaxCh'((1 << nc) - 1);
        endcase
        q_setup[q] = pick_margin();
        q_hold[q]  = pick_margin();
        q_pulse[q] = $urandom_range(0, nc - 1);
        q_low[q]   = 1'($urandom_range(0, 1));
        q_mode[q]  = $urandom_range(0, 3);
        q_min[q]   = pick_width();
        q_max[q]   = pick_width();
        if ($urandom_range(0, 1) == 0 && q_min[q] > q_max[q]) begin
          longint swap = q_min[q];
          q_min[q] = q_max[q];
          q_max[q] = swap;
        end
      end
    endfunction
  endclass

  // EXPECTED OUTPUT OF ONE WORD
  class front_expect;
    int cycle;
    int epoch;
    int cfg_id;
    bit skip_lines;
    bit [MaxSpc-1:0] level[MaxSlots][Lines];
    bit [MaxSpc-1:0] edges[MaxSlots][Lines];
    bit qual_valid[Quals];
    int qual_pos[Quals];
  endclass

  // REFERENCE MODEL
  // Written sample by sample from the specification: the filter rule on the
  // raw stream, line levels and edges, and the qualifier rules on the
  // filtered stream, with the output cycle taken from the next accept.
  class front_ref;
    int nc;
    int spc;
    int ns;

    bit f_prev[MaxCh];
    longint sample;

    bit have_pending;
    word_t pending;
    int pending_epoch;
    front_cfg pending_cfg;

    bit have_last;
    int last_epoch;
    int last_cfg_id;

    bit has_ltp[Quals];
    longint ltp[Quals];
    bit has_clk[Quals];
    longint last_clk[Quals];
    bit has_chg[Quals];
    longint last_chg[Quals];
    bit pend[Quals];
    longint lead[Quals];

    int setup_hits;
    int hold_hits;
    int pulse_hits;

    function new(int nc, int spc, int ns);
      this.nc  = nc;
      this.spc = spc;
      this.ns  = ns;
      reset();
    endfunction

    function void restart_qual(int q);
      has_ltp[q] = 0;
      has_clk[q] = 0;
      has_chg[q] = 0;
      pend[q]    = 0;
    endfunction

    function void reset();
      for (int ch = 0; ch < MaxCh; ch++) f_prev[ch] = 0;
      for (int q = 0; q < Quals; q++) restart_qual(q);
      sample       = 0;
      have_pending = 0;
      have_last    = 0;
    endfunction

    // Returns the expectation of the word before this one, if any.
    function front_expect accept(word_t raw, int epoch, front_cfg cfg, int clock);
      front_expect e = null;
      if (have_pending) e = process(raw, clock);
      pending       = raw;
      pending_epoch = epoch;
      pending_cfg   = cfg;
      have_pending  = 1;
      return e;
    endfunction

    function bit raw_at(word_t next, int ch, int n);
      if (n < spc) return pending[ch][n];
      return next[ch][n-spc];
    endfunction

    function bit width_hit(longint w, front_cfg c, int q);
      bit in_range = w >= c.q_min[q] && w <= c.q_max[q];
      case (c.q_mode[q])
        0: return w < c.q_min[q];
        1: return w > c.q_max[q];
        2: return in_range;
        default: return !in_range;
      endcase
    endfunction

    function front_expect process(word_t next, int clock);
      front_expect e = new();
      front_cfg c = pending_cfg;
      bit f[MaxCh][MaxSpc];

      // glitch filter
      for (int ch = 0; ch < nc; ch++) begin
        for (int n = 0; n < spc; n++) begin
          bit good = 1;
          for (int k = 1; k < c.glitch[ch]; k++) begin
            if (raw_at(next, ch, n + k) != pending[ch][n]) good = 0;
          end
          if (good) f[ch][n] = pending[ch][n];
          else if (n == 0) f[ch][n] = f_prev[ch];
          else f[ch][n] = f[ch][n-1];
        end
      end

      e.cycle      = clock + 3;
      e.epoch      = pending_epoch;
      e.cfg_id     = c.id;
      e.skip_lines = have_last && c.id != last_cfg_id;

      // lines
      for (int s = 0; s < ns; s++) begin
        for (int l = 0; l < Lines; l++) begin
          int ch = c.line_ch[s][l];
          e.level[s][l] = '0;
          e.edges[s][l] = '0;
          for (int n = 0; n < spc; n++) begin
            bit now = f[ch][n] ^ c.line_inv[s][l];
            bit prior = (n == 0 ? f_prev[ch] : f[ch][n-1]) ^ c.line_inv[s][l];
            e.level[s][l][n] = now;
            e.edges[s][l][n] = now != prior;
          end
        end
      end

      // qualifiers
      for (int q = 0; q < Quals; q++) begin
        if (have_last && pending_epoch != last_epoch) restart_qual(q);
        e.qual_valid[q] = 0;
        e.qual_pos[q]   = 0;
        for (int n = 0; n < spc; n++) begin
          longint at = sample + n;
          bit chg = 0;
          bit clk_edge;
          bit pulse_edge;
          bit lead_edge;
          bit hit = 0;
          for (int ch = 0; ch < nc; ch++) begin
            bit prior = n == 0 ? f_prev[ch] : f[ch][n-1];
            if (c.q_mask[q][ch] && f[ch][n] != prior) chg = 1;
          end
          clk_edge = f[c.q_clock[q]][n] != (n == 0 ? f_prev[c.q_clock[q]] : f[c.q_clock[q]][n-1])
              && f[c.q_clock[q]][n] == !c.q_falling[q];
          pulse_edge = f[c.q_pulse[q]][n] != (n == 0 ? f_prev[c.q_pulse[q]] : f[c.q_pulse[q]][n-1]);
          lead_edge = pulse_edge && f[c.q_pulse[q]][n] == !c.q_low[q];

          if (c.q_kind[q] == 1) begin
            // setup: last change at or before the clock edge
            if (clk_edge && (chg || has_ltp[q])) begin
              longint last = chg ? at : ltp[q];
              if (at - last < c.q_setup[q]) begin
                hit = 1;
                setup_hits++;
              end
            end
            // hold: first change after the latest clock edge
            if (chg && has_clk[q] && (!has_chg[q] || last_chg[q] <= last_clk[q]) &&
                at - 1 - last_clk[q] < c.q_hold[q]) begin
              hit = 1;
              hold_hits++;
            end
          end else if (c.q_kind[q] == 2) begin
            if (pulse_edge && !lead_edge && pend[q] && width_hit(at - lead[q], c, q)) begin
              hit = 1;
              pulse_hits++;
            end
          end

          if (chg) begin
            has_ltp[q]  = 1;
            ltp[q]      = at;
            has_chg[q]  = 1;
            last_chg[q] = at;
          end
          if (clk_edge) begin
            has_clk[q]  = 1;
            last_clk[q] = at;
          end
          if (pulse_edge) begin
            pend[q] = lead_edge;
            lead[q] = at;
          end
          if (hit && !e.qual_valid[q]) begin
            e.qual_valid[q] = 1;
            e.qual_pos[q]   = n;
          end
        end
      end

      for (int ch = 0; ch < nc; ch++) f_prev[ch] = f[ch][spc-1];
      sample += spc;
      have_last   = 1;
      last_epoch  = pending_epoch;
      last_cfg_id = c.id;
      return e;
    endfunction
  endclass

endpackage
