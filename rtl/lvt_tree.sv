// Field comparators and the AND/OR condition tree.
module lvt_tree
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    // The assertion macros sample rst_ni in disable iff, which lint reads as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [NUM_SLOTS-1:0] slot_enable_i,  // for the word on tag_i
    input logic [NUM_SLOTS-1:0] slot_restart_i,  // for the word on tag_i
    input cmp_cfg_t [NUM_SLOTS-1:0][NumComparators-1:0] cmp_cfg_i,
    input cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_i,
    input word_tag_t tag_i,
    input fe_lane_t [NUM_SLOTS-1:0][DECISION_LANES-1:0] fe_lane_i,
    input fe_marker_t [NUM_SLOTS-1:0][NumMarkers-1:0] fe_marker_i,
    input logic [NumQualifiers-1:0] qual_valid_i,
    input logic [NumQualifiers-1:0][PosW-1:0] qual_pos_i,
    output word_tag_t tag_o,
    output logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_o,
    output logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_o,
    output field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_o,
    output logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event_o,  // for the self-test
    output logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level_o,
    output cmp_obs_t [NUM_SLOTS-1:0][NumComparators-1:0] cmp_state_o
);

  `include "lvt_assert.svh"

  // COMPARATORS
  logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event;
  logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level;
  field_id_e [NUM_SLOTS-1:0][NumComparators-1:0] cmp_field;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    for (genvar c = 0; c < NumComparators; c++) begin : g_cmp
      lvt_cmp #(
          .SPC(SPC),
          .DECISION_LANES(DECISION_LANES)
      ) u_cmp (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .enable_i(slot_enable_i[s]),
          .restart_i(slot_restart_i[s]),
          .valid_i(tag_i.valid),
          .cfg_i(cmp_cfg_i[s][c]),
          .lane_i(fe_lane_i[s]),
          .marker_i(fe_marker_i[s]),
          .event_o(cmp_event[s][c]),
          .level_o(cmp_level[s][c]),
          .state_o(cmp_state_o[s][c])
      );

      assign cmp_field[s][c] = cmp_cfg_i[s][c].field;
    end
  end

  assign cmp_event_o = cmp_event;
  assign cmp_level_o = cmp_level;

  // QUALIFIER EVENTS
  logic [NumQualifiers-1:0][SPC-1:0] qual_d;
  logic [NumQualifiers-1:0][SPC-1:0] qual_q;

  always_comb begin
    qual_d = '0;
    for (int unsigned q = 0; q < NumQualifiers; q++) begin
      for (int unsigned p = 0; p < SPC; p++) begin
        qual_d[q][p] = tag_i.valid && qual_valid_i[q] && (32'(qual_pos_i[q]) == p);
      end
    end
  end

  // STAGE REGISTERS
  word_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q   <= '0;
      tag_o   <= '0;
      qual_q  <= '0;
    end else begin
      tag_q   <= tag_i;
      tag_o   <= tag_q;
      qual_q  <= qual_d;
    end
  end

  // CONDITIONS
  for (genvar k = 0; k < NUM_CONDITIONS; k++) begin : g_cond
    lvt_cond #(
        .NUM_SLOTS(NUM_SLOTS),
        .SPC(SPC)
    ) u_cond (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .cfg_i(cond_cfg_i[k]),
        .cmp_field_i(cmp_field),
        .event_i(cmp_event),
        .level_i(cmp_level),
        .qual_i(qual_q),
        .fire_o(fire_o[k]),
        .source_o(source_o[k]),
        .field_o(field_o[k])
    );
  end

  // ASSERTIONS
  logic [NUM_SLOTS-1:0] lanes_ordered;
  logic [NUM_SLOTS-1:0] positions_inside;
  logic [NumQualifiers-1:0] qual_inside;

  always_comb begin
    for (int unsigned q = 0; q < NumQualifiers; q++) begin
      qual_inside[q] = !qual_valid_i[q] || (32'(qual_pos_i[q]) < SPC);
    end
  end

  // A decision that yields no field bit and no error leaves an empty lane, so
  // order is checked between used lanes only.
  always_comb begin
    lanes_ordered = '1;
    positions_inside = '1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic            seen;
      logic [PosW-1:0] last_pos;
      seen = 1'b0;
      last_pos = '0;
      for (int unsigned k = 0; k < DECISION_LANES; k++) begin
        if ((fe_lane_i[s][k].valid || fe_lane_i[s][k].err_valid) && 32'(fe_lane_i[s][k].pos) >= SPC) begin
          positions_inside[s] = 1'b0;
        end
        if (fe_lane_i[s][k].valid || fe_lane_i[s][k].err_valid) begin
          if (seen && last_pos >= fe_lane_i[s][k].pos) begin
            lanes_ordered[s] = 1'b0;
          end
          seen = 1'b1;
          last_pos = fe_lane_i[s][k].pos;
        end
      end
      for (int unsigned m = 0; m < NumMarkers; m++) begin
        if (fe_marker_i[s][m].valid && 32'(fe_marker_i[s][m].pos) >= SPC)
          positions_inside[s] = 1'b0;
      end
    end
  end

  `LVT_ASSERT(LanesInOrder, tag_i.valid |-> (~lanes_ordered & slot_enable_i) == '0)
  `LVT_ASSERT(PositionsInWord, tag_i.valid |-> (~positions_inside & slot_enable_i) == '0)
  `LVT_ASSERT(FireOnlyOnValid, !tag_o.valid |-> fire_o == '0)
  `LVT_ASSERT(QualInWord, tag_i.valid |-> qual_inside == '1)

endmodule
