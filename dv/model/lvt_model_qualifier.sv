class lvt_model_qualifier;

  int unsigned index;
  int unsigned spc;
  int unsigned num_channels;
  lvt_model_cfg cfg;

  // setup/hold
  bit has_change;
  longint last_change;  // last change of a masked data channel
  bit has_clock;
  longint last_clock;  // last active clock edge at or after last_change

  // pulse width
  bit has_lead;
  longint lead;

  int event_pos;  // earliest event of the word, -1 for none

  function new(int unsigned index, lvt_build_t build);
    this.index = index;
    spc = build.spc;
    num_channels = build.num_channels;
    restart();
  endfunction

  function void configure(lvt_model_cfg cfg);
    this.cfg = cfg;
  endfunction

  // Edges before the first word of an epoch are not seen, as for the pulse
  // width, so setup and hold also start without history.
  function void restart();
    has_change = 0;
    has_clock  = 0;
    has_lead   = 0;
  endfunction

  function void report(int unsigned pos);
    if (event_pos < 0) event_pos = pos;
  endfunction

  // WORD
  function void run_word(input longint base, input lvt_word_t filtered,
                         input bit previous[MaxChannels]);
    bit now;
    bit prior;
    bit data_change;
    bit clock_edge;
    bit [MaxChannels-1:0] mask;
    int unsigned clock_channel;
    int unsigned pulse_channel;
    bit active_level;
    longint sample;
    longint width;
    bit hit;
    int unsigned kind;

    event_pos = -1;
    kind = cfg.qual_kind[index];
    if (kind == QUAL_OFF) return;
    mask = cfg.qual_data_mask[index];
    clock_channel = cfg.qual_clock_channel[index];
    pulse_channel = cfg.qual_pulse_channel[index];
    active_level = !cfg.qual_pulse_low[index];

    for (int p = 0; p < spc; p++) begin
      sample = base + p;
      case (kind)

        // setup and hold margins
        QUAL_SETUP_HOLD: begin
          data_change = 0;
          for (int ch = 0; ch < num_channels; ch++) begin
            prior = (p == 0) ? previous[ch] : filtered[ch][p-1];
            if (mask[ch] && filtered[ch][p] != prior) data_change = 1;
          end
          now = filtered[clock_channel][p];
          prior = (p == 0) ? previous[clock_channel] : filtered[clock_channel][p-1];
          clock_edge = cfg.qual_clock_falling[index] ? (prior && !now) : (!prior && now);

          // A change closes the hold window of the last clock edge before it,
          // and a clock edge on the same sample sees that change as its LTP.
          if (data_change) begin
            if (has_clock && sample - 1 - last_clock < cfg.qual_hold[index]) report(p);
            has_change  = 1;
            last_change = sample;
            has_clock   = 0;
          end
          if (clock_edge) begin
            if (has_change && sample - last_change < cfg.qual_setup[index]) report(p);
            has_clock  = 1;
            last_clock = sample;
          end
        end

        // pulse width
        QUAL_PULSE: begin
          now   = filtered[pulse_channel][p];
          prior = (p == 0) ? previous[pulse_channel] : filtered[pulse_channel][p-1];
          if (now != prior && now == active_level) begin
            has_lead = 1;
            lead = sample;
          end else if (now != prior && has_lead) begin
            width = sample - lead;
            has_lead = 0;
            case (cfg.qual_pulse_mode[index])
              PULSE_LESS: hit = width < cfg.qual_min[index];
              PULSE_GREATER: hit = width > cfg.qual_max[index];
              PULSE_INSIDE: hit = width >= cfg.qual_min[index] && width <= cfg.qual_max[index];
              default: hit = width < cfg.qual_min[index] || width > cfg.qual_max[index];
            endcase
            if (hit) report(p);
          end
        end

        default: ;
      endcase
    end
  endfunction

endclass
