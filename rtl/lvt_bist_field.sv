// Field generator of one slot for the tree self-test.
module lvt_bist_field
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned DECISION_LANES = 3
) (
    input logic clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic seed_load_i,
    input logic [GenW-1:0] seed_i,
    input logic clear_i,  // period start, no open instance
    input logic step_i,  // session word at the register input
    input cmp_cfg_t [NumComparators-1:0] cmp_cfg_i,  // test configuration of the slot
    input logic [NumComparators-1:0][ConfigIndexW-1:0] cmp_index_i,
    output fe_lane_t [DECISION_LANES-1:0] lane_o,
    output fe_marker_t [NumMarkers-1:0] marker_o
);

  `include "lvt_assert.svh"

  localparam int unsigned Lanes = DECISION_LANES;
  localparam int unsigned Spacing = SPC / DECISION_LANES;
  localparam logic [PosW-1:0] LastMarkerPos = PosW'((Lanes - 1) * Spacing);

  logic        [      GenW-1:0] gen_q;
  logic        [      GenW-1:0] gen_second;  // Q, the second word of the generator
  field_open_t                  open_q;
  field_open_t                  open_d;

  // WORD FROM THE GENERATOR
  logic        [           1:0] used;  // lanes 0 to used-1
  logic                         start_present;
  logic        [           1:0] start_group;
  logic                         end_present;
  fe_lane_t    [     Lanes-1:0] lane;
  fe_marker_t  [NumMarkers-1:0] marker;

  assign gen_second = gen_jump(gen_q);

  always_comb begin
    used = (32'(gen_q[1:0]) + 1 > Lanes) ? 2'(Lanes) : gen_q[1:0] + 2'd1;
    start_group = (32'(gen_q[23:22]) > Lanes - 1) ? 2'(Lanes - 1) : gen_q[23:22];
    start_present = gen_q[20] && gen_q[21];
    end_present = start_present && gen_q[26] && (32'(start_group) < Lanes - 1);

    marker = '0;
    marker[0].valid = start_present;
    marker[0].frame_start = start_present && gen_q[24];
    marker[0].abort = start_present && !gen_q[24];
    marker[0].field = (start_present && gen_q[25]) ? (gen_q[24] ? I2C_START : SPI_CS_ABORT)
                                                   : FIELD_NONE;
    marker[0].pos = start_present ? PosW'(32'(start_group) * Spacing) : '0;
    marker[1].valid = end_present;
    marker[1].frame_start = end_present && gen_q[27];
    marker[1].abort = end_present && !gen_q[27];
    marker[1].field = FIELD_NONE;
    marker[1].pos = end_present ? LastMarkerPos : '0;
  end

  // LANES
  // A marker closes the open instance before the first lane at or after it.
  always_comb begin
    logic        [      GenW-1:0] r;
    logic        [      GenW-1:0] q;
    field_open_t                  inst;
    logic        [NumMarkers-1:0] pending;
    logic        [      PosW-1:0] pos;
    logic        [   WeightW-1:0] width_m1;
    logic                         msb_first;
    logic        [           1:0] k;
    logic        [          31:0] ref_value;
    logic                         flip;

    r = gen_q;
    q = gen_second;
    k = q[3:2];
    inst = open_q;
    pending = {marker[1].valid, marker[0].valid};
    lane = '0;
    pos = '0;
    width_m1 = '0;
    msb_first = 1'b0;
    ref_value = '0;
    flip = 1'b0;

    for (int unsigned i = 0; i < Lanes; i++) begin
      pos = PosW'(i * Spacing) + PosW'(r[14+2*i+:2]);
      for (int unsigned m = 0; m < NumMarkers; m++) begin
        if (pending[m] && marker[m].pos <= pos && i < 32'(used)) begin
          inst.open  = 1'b0;
          pending[m] = 1'b0;
        end
      end

      if (i < 32'(used)) begin
        lane[i].first = !inst.open;

        // open an instance, with or without a reference
        if (!inst.open) begin
          inst.open = 1'b1;
          inst.reference = q[0] || q[1];
          inst.ref_cmp = k;
          inst.ref_b = q[4];
          inst.entry = (inst.reference && !cmp_index_i[k][3]) ? cmp_index_i[k][2:0] : r[30:28];
          inst.occurrence = q[5] ? cmp_cfg_i[k].occurrence[1:0] : {1'b0, r[31]};
          inst.weight = entry_msb_first(inst.entry) ? entry_width_m1(inst.entry) : '0;
        end
        width_m1 = entry_width_m1(inst.entry);
        msb_first = entry_msb_first(inst.entry);

        // bit value
        ref_value = inst.ref_b ? cmp_cfg_i[inst.ref_cmp].b : cmp_cfg_i[inst.ref_cmp].a;
        flip = r[2+i] && q[8+3*i] && q[9+3*i] && q[10+3*i];

        lane[i].valid = 1'b1;
        lane[i].field = entry_field(inst.entry);
        lane[i].occurrence = OccW'(inst.occurrence);
        lane[i].value = inst.reference ? ref_value[inst.weight] ^ flip : r[2+i];
        lane[i].weight = inst.weight;
        lane[i].width_m1 = width_m1;
        lane[i].msb_first = msb_first;
        lane[i].last = msb_first ? (inst.weight == '0) : (inst.weight == width_m1);
        lane[i].err_valid = r[5+i] && r[8+i] && r[11+i];
        lane[i].err_field = lane[i].err_valid ? error_field({r[2+i], r[31]}) : FIELD_NONE;
        lane[i].pos = pos;

        if (lane[i].last) begin
          inst.open = 1'b0;
        end else begin
          inst.weight = msb_first ? inst.weight - 1'b1 : inst.weight + 1'b1;
        end
      end
    end

    // Markers after the last used lane close the instance for the next word.
    if (pending != '0) begin
      inst.open = 1'b0;
    end
    open_d = inst;
  end

  // GENERATOR AND INSTANCE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q  <= '0;
      open_q <= '0;
    end else begin
      if (seed_load_i) begin
        gen_q <= seed_i;
      end else if (step_i) begin
        gen_q <= gen_double_jump(gen_q);
      end

      if (clear_i) begin
        open_q <= '0;
      end else if (step_i) begin
        open_q <= open_d;
      end
    end
  end

  assign lane_o   = step_i ? lane : '0;
  assign marker_o = step_i ? marker : '0;

  // ASSERTIONS
  `LVT_ASSERT(SeededNonZero, step_i |-> gen_q != '0)
  `LVT_ASSERT(NoStepWhileSeeding, !(seed_load_i && step_i))
  `LVT_ASSERT(OpenWeightInWidth, open_q.open |-> open_q.weight <= entry_width_m1(open_q.entry))
  for (genvar i = 1; i < Lanes; i++) begin : g_order
    `LVT_ASSERT(LanesOrdered,
                lane_o[i].valid |-> lane_o[i-1].valid && lane_o[i-1].pos < lane_o[i].pos)
  end
  `LVT_ASSERT(MarkersApart,
              marker_o[1].valid |-> marker_o[0].valid && marker_o[0].pos < marker_o[1].pos)

endmodule
