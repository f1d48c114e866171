// One two-level AND/OR trigger condition over comparator and qualifier leaves.
module lvt_cond
  import lvt_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned SPC = 16
) (
    input logic clk_i,
    // The assertion macros sample rst_ni in disable iff, which lint reads as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input cond_cfg_t cfg_i,
    input field_id_e [NUM_SLOTS-1:0][NumComparators-1:0] cmp_field_i,
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] event_i,
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] level_i,
    input logic [NumQualifiers-1:0][SPC-1:0] qual_i,
    output logic [SPC-1:0] fire_o,
    output logic [SPC-1:0][SourceW-1:0] source_o,
    output field_id_e [SPC-1:0] field_o
);

  `include "lvt_assert.svh"

  localparam int unsigned NumChildren = NUM_SLOTS + NumQualifiers;

  // CHILD SELECTION
  logic [NumChildren-1:0] child;
  logic any_child;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_child
    assign child[s] = cfg_i.slot_mask[s] && (cfg_i.cmp_mask[s] != '0);
  end
  for (genvar q = 0; q < NumQualifiers; q++) begin : g_qual_child
    assign child[NUM_SLOTS+q] = cfg_i.qual_mask[q];
  end

  assign any_child = cfg_i.enable && (child != '0);

  // PER-POSITION TREE
  localparam int unsigned LeafW = $clog2(NumComparators);

  logic [SPC-1:0] fire_d;
  logic [SPC-1:0][SourceW-1:0] source_d;
  logic [SPC-1:0][LeafW-1:0] leaf_d;

  for (genvar p = 0; p < SPC; p++) begin : g_pos
    logic [NumChildren-1:0] child_level;
    logic [NumChildren-1:0] child_fire;
    logic [NUM_SLOTS-1:0][LeafW-1:0] lowest_leaf;
    logic top_level;

    // slot terms
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_term
      logic [NumComparators-1:0] mask;
      logic [NumComparators-1:0] levels;
      logic [NumComparators-1:0] events;
      logic [NumComparators-1:0] leaf_fire;

      assign mask = cfg_i.cmp_mask[s];
      for (genvar c = 0; c < NumComparators; c++) begin : g_leaf
        assign levels[c] = level_i[s][c][p];
        assign events[c] = event_i[s][c][p];
      end

      assign leaf_fire = events & mask;
      assign child_level[s] = cfg_i.slot_and[s] ? ((levels | ~mask) == '1) : ((levels & mask) != '0);
      assign child_fire[s] = (leaf_fire != '0) && child_level[s];

      always_comb begin
        lowest_leaf[s] = '0;
        for (int c = NumComparators - 1; c >= 0; c--) begin
          if (leaf_fire[c]) lowest_leaf[s] = LeafW'(c);
        end
      end
    end

    // qualifier leaves are true only at their own event
    for (genvar q = 0; q < NumQualifiers; q++) begin : g_qual
      assign child_level[NUM_SLOTS+q] = qual_i[q][p];
      assign child_fire[NUM_SLOTS+q]  = qual_i[q][p];
    end

    assign top_level = cfg_i.top_and ? ((child_level | ~child) == '1) : ((child_level & child) != '0);
    assign fire_d[p] = any_child && ((child_fire & child) != '0) && top_level;

    // lowest-index firing child, and its lowest firing comparator
    always_comb begin
      logic found;
      found = 1'b0;
      source_d[p] = '0;
      leaf_d[p] = '0;
      if (fire_d[p]) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          if (!found && child[s] && child_fire[s]) begin
            found = 1'b1;
            source_d[p] = SourceW'(s);
            leaf_d[p] = lowest_leaf[s];
          end
        end
        for (int unsigned q = 0; q < NumQualifiers; q++) begin
          if (!found && child[NUM_SLOTS+q] && child_fire[NUM_SLOTS+q]) begin
            found = 1'b1;
            source_d[p] = SrcQual0 + SourceW'(q);
          end
        end
      end
    end
  end

  // REGISTERS
  logic [SPC-1:0][LeafW-1:0] leaf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_o   <= '0;
      source_o <= '0;
      leaf_q   <= '0;
    end else begin
      fire_o   <= fire_d;
      source_o <= source_d;
      leaf_q   <= leaf_d;
    end
  end

  // FIELD OF THE SOURCE
  // The field id is read from the configuration after the register, which keeps
  // two bits a position in flops instead of six. Field ids change only at a commit,
  // and words in flight across a commit belong to the old epoch and are dropped.
  field_id_e [MaxSlots-1:0][NumComparators-1:0] field_table;

  always_comb begin
    field_table = {(MaxSlots * NumComparators) {FIELD_NONE}};
    field_table[NUM_SLOTS-1:0] = cmp_field_i;
  end

  for (genvar p = 0; p < SPC; p++) begin : g_field
    always_comb begin
      if (!fire_o[p]) begin
        field_o[p] = FIELD_NONE;
      end else if (source_o[p] >= SrcQual0) begin
        field_o[p] = field_id_e'(QUAL0 + FieldW'(source_o[p] - SrcQual0));
      end else begin
        field_o[p] = field_table[source_o[p][SlotW-1:0]][leaf_q[p]];
      end
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < SPC; p++) begin : g_check
    logic source_ok;
    always_comb begin
      source_ok = 1'b0;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (source_o[p] == SourceW'(s)) source_ok = 1'b1;
      end
      for (int unsigned q = 0; q < NumQualifiers; q++) begin
        if (source_o[p] == SrcQual0 + SourceW'(q)) source_ok = 1'b1;
      end
    end
    `LVT_ASSERT(SourceValid, fire_o[p] |-> source_ok)
    `LVT_ASSERT(QualFieldMatches,
                fire_o[p] && source_o[p] >= SrcQual0 |-> field_o[p] == field_id_e'(QUAL0 + FieldW'(source_o[p] - SrcQual0)))
  end

endmodule
