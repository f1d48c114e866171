// Timing constants of the asynchronous modes, registered from the active configuration.
`include "lvt_assert.svh"

module lvt_bitrec_time
  import lvt_pkg::*;
  import lvt_bitrec_pkg::*;
#(
    parameter int unsigned SPC = 16
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [  PeriodW-1:0] period_i,
    input  logic [  PeriodW-1:0] sample_point_i,
    input  logic [     SjwW-1:0] sjw_i,
    input  logic [          3:0] frame_bits_i,
    output timing_t              timing_o,
    output span_t                span_o,
    output logic [    IdleW-1:0] idle_need_o      // CAN recessive samples before a hard sync
);

  // The configuration only changes at a commit, and a word of the new epoch
  // reaches bit recovery clocks later, so one register stage is enough.
  wide_t period, point, sjw, word, whole_period, whole_point, whole_sjw;
  logic [FracW-1:0] period_frac, point_frac;
  timing_t timing;
  span_t span;
  logic [PeriodW+5:0] idle_fixed;

  always_comb begin
    period = wide_t'(period_i);
    point = wide_t'(sample_point_i);
    sjw = wide_t'({sjw_i, 8'h00});
    word = wide_t'(SPC * 256);
    whole_period = period >>> FracW;
    whole_point = point >>> FracW;
    whole_sjw = wide_t'(sjw_i);
    period_frac = period_i[FracW-1:0];
    point_frac = sample_point_i[FracW-1:0];

    // LOOP CONSTANTS
    timing.point = saturate(whole_point);
    for (int carry = 0; carry < 2; carry++) begin
      timing.nominal[carry] = saturate(whole_period + wide_t'(carry));
      timing.early[carry] = saturate(whole_period + wide_t'(carry) - whole_sjw);
      timing.late[carry] = saturate(whole_period + wide_t'(carry) + whole_sjw);
    end
    for (int index = 0; index < 4; index++)
    timing.low[index] = saturate(whole_period - whole_point - whole_sjw + wide_t'(index) - 1);
    for (int index = 0; index < 3; index++)
    timing.high[index] = saturate(whole_period - whole_point + whole_sjw + wide_t'(index) - 1);
    timing.period_frac = period_frac;
    timing.point_frac = point_frac;
    for (int step = 0; step < PhaseSteps; step++) begin
      timing.edge_frac[step] = FracW'(step) * period_frac;
      timing.edge_case[step] = case_of(timing.edge_frac[step], period_frac, point_frac);
    end
    timing.frame_bits = frame_bits_i;

    // WIDE CONSTANTS
    for (int step = 0; step < PhaseSteps; step++) span.step[step] = wide_t'(step) * period - word;
    for (int clamp = 0; clamp < 7; clamp++) span.clamp[clamp] = wide_t'(clamp) * sjw - wide_t'(3) * sjw;
    span.nominal = period + point - word;
    span.early = period + point - sjw - word;
    span.late = period + point + sjw - word;
    // ceil(Bn - SJW) as a floor
    span.low = period - sjw + wide_t'(255) - word;
    span.high = period + sjw - word;
    span.point = point - word;
    span.resume = wide_t'(point_frac) - wide_t'(256) - word;

    // ceil(9.5 T) in whole samples
    idle_fixed = ((PeriodW + 6)'(period_i) << 4) + ((PeriodW + 6)'(period_i) << 1)
        + (PeriodW + 6)'(period_i) + (PeriodW + 6)'(511);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_o <= '0;
      span_o <= '0;
      idle_need_o <= '0;
    end else begin
      timing_o <= timing;
      span_o <= span;
      idle_need_o <= IdleW'(idle_fixed >> (FracW + 1));
    end
  end

  // ASSERTIONS
  `LVT_ASSERT(TimeLowBelowHigh, timing_o.low[0] <= timing_o.high[2])

endmodule
