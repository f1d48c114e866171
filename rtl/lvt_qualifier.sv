// Setup/hold or pulse-width qualifier on the filtered channels.
module lvt_qualifier
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 16,
    parameter int unsigned SPC          = 16
) (
    input  logic                                  clk_i,
    // The assertions sample rst_ni in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  qual_cfg_t                             cfg_i,
    input  word_tag_t                             tag_i,    // cycle 3
    input  logic      [NUM_CHANNELS-1:0][SPC-1:0] level_i,
    input  logic      [NUM_CHANNELS-1:0][SPC-1:0] edge_i,
    output logic                                  valid_o,  // cycle 7
    output logic      [        PosW-1:0]          pos_o
);

  `include "lvt_assert.svh"

  localparam int unsigned IdxW = $clog2(SPC);
  localparam int unsigned AgeW = MarginW;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [PulseW-1:0] WidthMax = '1;

  typedef logic [IdxW-1:0] idx_t;

  // CHANNEL SELECT
  logic [MaxChannels-1:0][SPC-1:0] level_pad;
  logic [MaxChannels-1:0][SPC-1:0] edge_pad;
  logic [        SPC-1:0]          clock_level;
  logic [        SPC-1:0]          pulse_level;
  logic [        SPC-1:0]          clock_d;
  logic [        SPC-1:0]          change_d;
  logic [        SPC-1:0]          lead_d;
  logic [        SPC-1:0]          trail_d;

  always_comb begin
    level_pad = '0;
    edge_pad = '0;
    level_pad[NUM_CHANNELS-1:0] = level_i;
    edge_pad[NUM_CHANNELS-1:0] = edge_i;
  end

  assign clock_level = level_pad[cfg_i.clock_channel];
  assign pulse_level = level_pad[cfg_i.pulse_channel];
  assign clock_d = edge_pad[cfg_i.clock_channel] & (clock_level ^ {SPC{cfg_i.clock_falling}});
  assign lead_d = edge_pad[cfg_i.pulse_channel] & (pulse_level ^ {SPC{cfg_i.pulse_low}});
  assign trail_d = edge_pad[cfg_i.pulse_channel] & ~(pulse_level ^{SPC{cfg_i.pulse_low}});

  always_comb begin
    change_d = '0;
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (cfg_i.data_mask[ch]) begin
        change_d |= edge_i[ch];
      end
    end
  end

  // TERM REGISTER (CYCLE 4)
  word_tag_t           tag_q;
  logic      [SPC-1:0] clock_q;
  logic      [SPC-1:0] change_q;
  logic      [SPC-1:0] lead_q;
  logic      [SPC-1:0] trail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      clock_q  <= '0;
      change_q <= '0;
      lead_q   <= '0;
      trail_q  <= '0;
    end else begin
      tag_q    <= tag_i;
      clock_q  <= tag_i.valid ? clock_d : '0;
      change_q <= tag_i.valid ? change_d : '0;
      lead_q   <= tag_i.valid ? lead_d : '0;
      trail_q  <= tag_i.valid ? trail_d : '0;
    end
  end

  // CARRIED STATE
  // Ages count samples up to the start of the next word and saturate, which
  // is safe because a margin never exceeds the saturated value.
  logic [EpochW-1:0] epoch_q;
  logic [  AgeW-1:0] setup_age_q;  // last data change to word start
  logic              hold_open_q;  // clock edge not yet followed by a change
  logic [  AgeW-1:0] hold_age_q;  // that clock edge to the last sample
  logic              pulse_open_q;  // leading edge seen
  logic [PulseW-1:0] pulse_span_q;  // leading edge to word start
  logic              restart;
  logic [  AgeW-1:0] setup_age;
  logic              hold_open;
  logic [  AgeW-1:0] hold_age;
  logic              pulse_open;
  logic [PulseW-1:0] pulse_span;

  // Any tag of a new epoch, bubble or word, drops the carried state.
  assign restart    = tag_q.epoch != epoch_q;
  assign setup_age  = restart ? AgeMax : setup_age_q;
  assign hold_open  = restart ? 1'b0 : hold_open_q;
  assign hold_age   = hold_age_q;
  assign pulse_open = restart ? 1'b0 : pulse_open_q;
  assign pulse_span = pulse_span_q;

  // POSITION SCANS
  idx_t [SPC-1:0] position;
  logic [SPC-1:0] change_seen;
  idx_t [SPC-1:0] change_pos;
  logic [SPC-1:0] event_seen;
  logic [SPC-1:0][IdxW:0] event_info;  // {clock edge, position}
  logic [SPC-1:0] lead_seen;
  idx_t [SPC-1:0] lead_pos;
  logic [SPC-1:0][IdxW:0] event_data;

  always_comb begin
    for (int unsigned pos = 0; pos < SPC; pos++) begin
      position[pos]   = idx_t'(pos);
      event_data[pos] = {clock_q[pos], idx_t'(pos)};
    end
  end

  lvt_front_scan #(
      .WIDTH (SPC),
      .DATA_W(IdxW)
  ) u_change_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_hit_i (1'b0),
      .init_data_i('0),
      .hit_i      (change_q),
      .data_i     (position),
      .hit_o      (change_seen),
      .data_o     (change_pos)
  );

  // A clock edge and a data change on the same sample leave the hold window
  // open, because that change is not after the edge.
  lvt_front_scan #(
      .WIDTH (SPC),
      .DATA_W(IdxW + 1)
  ) u_event_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_hit_i (1'b0),
      .init_data_i('0),
      .hit_i      (clock_q | change_q),
      .data_i     (event_data),
      .hit_o      (event_seen),
      .data_o     (event_info)
  );

  lvt_front_scan #(
      .WIDTH (SPC),
      .DATA_W(IdxW)
  ) u_lead_scan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_hit_i (1'b0),
      .init_data_i('0),
      .hit_i      (lead_q),
      .data_i     (position),
      .hit_o      (lead_seen),
      .data_o     (lead_pos)
  );

  // PULSE WIDTH CHECK
  function automatic logic width_hit(input logic [PulseW-1:0] width, input logic [PulseW-1:0] min,
                                     input logic [PulseW-1:0] max, input pulse_mode_e mode);
    logic in_range;
    in_range = width >= min && width <= max;
    case (mode)
      PULSE_LESS:    width_hit = width < min;
      PULSE_GREATER: width_hit = width > max;
      PULSE_INSIDE:  width_hit = in_range;
      default:       width_hit = !in_range;
    endcase
  endfunction

  // Only the first edge of a word can close a pulse opened in an earlier
  // word, so one wide add serves the whole word. Its compare is left to the
  // next cycle to keep the add and the compare out of one path.
  logic [   SPC-1:0] pulse_edge;
  idx_t              first_edge;
  logic [  PulseW:0] carried_sum;
  logic [PulseW-1:0] carried_width_d;
  logic              carried_d;

  assign pulse_edge = lead_q | trail_q;

  always_comb begin
    first_edge = '0;
    for (int pos = SPC - 1; pos >= 0; pos--) begin
      if (pulse_edge[pos]) begin
        first_edge = idx_t'(pos);
      end
    end
  end

  assign carried_sum = {1'b0, pulse_span} + (PulseW + 1)'(first_edge);
  assign carried_width_d = carried_sum[PulseW] ? WidthMax : carried_sum[PulseW-1:0];
  assign carried_d = tag_q.valid && cfg_i.kind == QUAL_PULSE && pulse_open && trail_q[first_edge];

  // VIOLATIONS PER POSITION
  logic [SPC-1:0] setup_hit;
  logic [SPC-1:0] hold_hit;
  logic [SPC-1:0] pulse_hit;
  logic [SPC-1:0] found;

  always_comb begin
    for (int unsigned pos = 0; pos < SPC; pos++) begin
      // setup: last change at or before the clock edge
      if (change_seen[pos]) begin
        setup_hit[pos] = clock_q[pos] && 32'(pos - 32'(change_pos[pos])) < 32'(cfg_i.setup);
      end else begin
        setup_hit[pos] = clock_q[pos] && 32'(pos) + 32'(setup_age) < 32'(cfg_i.setup);
      end

      // hold: latest edge or change before this change
      if (pos > 0 && event_seen[pos-1]) begin
        hold_hit[pos] = change_q[pos] && event_info[pos-1][IdxW] &&
            32'(pos - 1 - 32'(event_info[pos-1][IdxW-1:0])) < 32'(cfg_i.hold);
      end else begin
        hold_hit[pos] = change_q[pos] && hold_open && 32'(pos) + 32'(hold_age) < 32'(cfg_i.hold);
      end

      // pulse: leading edge in this word
      pulse_hit[pos] = pos > 0 && lead_seen[pos-1] && trail_q[pos] && width_hit(
          PulseW'(pos - 32'(lead_pos[pos-1])), cfg_i.pulse_min, cfg_i.pulse_max, cfg_i.pulse_mode);
    end
  end

  always_comb begin
    unique case (cfg_i.kind)
      QUAL_SETUP_HOLD: found = setup_hit | hold_hit;
      QUAL_PULSE:      found = pulse_hit;
      default:         found = '0;
    endcase
  end

  // STATE UPDATE
  logic [  AgeW-1:0] setup_age_d;
  logic              hold_open_d;
  logic [  AgeW-1:0] hold_age_d;
  logic              pulse_open_d;
  logic [PulseW-1:0] pulse_span_d;
  idx_t              last_edge;
  logic [    AgeW:0] setup_sum;
  logic [    AgeW:0] hold_sum;
  logic [  PulseW:0] span_sum;

  always_comb begin
    last_edge = '0;
    for (int unsigned pos = 0; pos < SPC; pos++) begin
      if (pulse_edge[pos]) begin
        last_edge = idx_t'(pos);
      end
    end
  end

  assign setup_sum = {1'b0, setup_age} + (AgeW + 1)'(SPC);
  assign hold_sum  = {1'b0, hold_age} + (AgeW + 1)'(SPC);
  assign span_sum  = {1'b0, pulse_span} + (PulseW + 1)'(SPC);

  always_comb begin
    setup_age_d  = setup_age;
    hold_open_d  = hold_open;
    hold_age_d   = hold_age;
    pulse_open_d = pulse_open;
    pulse_span_d = pulse_span;
    if (tag_q.valid) begin
      if (change_seen[SPC-1]) begin
        setup_age_d = AgeW'(SPC - 32'(change_pos[SPC-1]));
      end else begin
        setup_age_d = setup_sum[AgeW] ? AgeMax : setup_sum[AgeW-1:0];
      end

      if (event_seen[SPC-1]) begin
        hold_open_d = event_info[SPC-1][IdxW];
        hold_age_d  = AgeW'(SPC - 1 - 32'(event_info[SPC-1][IdxW-1:0]));
      end else begin
        hold_age_d = hold_sum[AgeW] ? AgeMax : hold_sum[AgeW-1:0];
      end

      if (|pulse_edge) begin
        pulse_open_d = lead_q[last_edge];
        pulse_span_d = PulseW'(SPC - 32'(last_edge));
      end else begin
        pulse_span_d = span_sum[PulseW] ? WidthMax : span_sum[PulseW-1:0];
      end
    end
  end

  // STATE AND DECISION REGISTERS (CYCLE 5)
  logic [   SPC-1:0] found_q;
  logic              carried_q;
  idx_t              carried_pos_q;
  logic [PulseW-1:0] carried_width_q;
  logic              found_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q         <= '0;
      setup_age_q     <= AgeMax;
      hold_open_q     <= 1'b0;
      hold_age_q      <= AgeMax;
      pulse_open_q    <= 1'b0;
      pulse_span_q    <= WidthMax;
      found_q         <= '0;
      carried_q       <= 1'b0;
      carried_pos_q   <= '0;
      carried_width_q <= '0;
      found_word_q    <= 1'b0;
    end else begin
      epoch_q         <= tag_q.epoch;
      setup_age_q     <= setup_age_d;
      hold_open_q     <= hold_open_d;
      hold_age_q      <= hold_age_d;
      pulse_open_q    <= pulse_open_d;
      pulse_span_q    <= pulse_span_d;
      found_q         <= tag_q.valid ? found : '0;
      carried_q       <= carried_d;
      carried_pos_q   <= first_edge;
      carried_width_q <= carried_width_d;
      found_word_q    <= tag_q.valid;
    end
  end

  // EARLIEST EVENT
  logic [SPC-1:0] carried_hit;
  logic [SPC-1:0] all_found;
  logic [SPC-1:0] first_found;
  logic           event_valid_d;
  idx_t           event_pos_d;

  always_comb begin
    carried_hit = '0;
    carried_hit[carried_pos_q] = carried_q &&
        width_hit(carried_width_q, cfg_i.pulse_min, cfg_i.pulse_max, cfg_i.pulse_mode);
  end

  assign all_found     = found_q | carried_hit;
  assign first_found   = all_found & (~all_found + SPC'(1));
  assign event_valid_d = |all_found;

  always_comb begin
    event_pos_d = '0;
    for (int pos = SPC - 1; pos >= 0; pos--) begin
      if (all_found[pos]) begin
        event_pos_d = idx_t'(pos);
      end
    end
  end

  // EVENT PIPELINE (CYCLES 6 AND 7)
  logic [1:0]           event_valid_q;
  logic [1:0][IdxW-1:0] event_pos_q;
  logic [1:0]           word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      event_pos_q   <= '0;
      word_valid_q  <= '0;
    end else begin
      event_valid_q <= {event_valid_q[0], event_valid_d};
      event_pos_q   <= {event_pos_q[0], event_pos_d};
      word_valid_q  <= {word_valid_q[0], found_word_q};
    end
  end

  assign valid_o = event_valid_q[1];
  assign pos_o   = PosW'(event_pos_q[1]);

  // ASSERTIONS
  `LVT_ASSERT(OneEventPerWord, $onehot0(first_found))
  `LVT_ASSERT(EventIsEarliest, event_valid_d |-> first_found[event_pos_d])
  `LVT_ASSERT(NoEventOnBubble, !found_word_q |-> !event_valid_d)
  `LVT_ASSERT(EventHasWord, valid_o |-> word_valid_q[1])
  `LVT_ASSERT(CarriedIsFirstEdge, (pulse_edge & ((SPC'(1) << first_edge) - SPC'(1))) == '0)
  `LVT_ASSERT(LeadTrailApart, (lead_q & trail_q) == '0)

endmodule
