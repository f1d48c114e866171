// Input word and step of the self-test record MISR.
module lvt_bist_record
  import lvt_pkg::*;
  import lvt_bist_pkg::*;
#(
    parameter int unsigned SPC            = 16,
    parameter int unsigned NUM_SLOTS      = 4,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    // Assertions use rst_ni in disable iff, which lint counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic take_i,  // cycle 11: a TREE session word at the sequencer outputs

    // Tree and sequencer results
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_event_i,  // cycle 8
    input logic [NUM_SLOTS-1:0][NumComparators-1:0][SPC-1:0] cmp_level_i,
    input logic [NUM_CONDITIONS-1:0][SPC-1:0] fire_i,  // cycle 9
    input logic [NUM_CONDITIONS-1:0][SPC-1:0][SourceW-1:0] source_i,
    input field_id_e [NUM_CONDITIONS-1:0][SPC-1:0] field_i,
    input arm_state_e arm_state_i,  // cycle 11
    input logic [StateW-1:0] state_i,
    input logic trigger_i,
    input logic [PosW-1:0] trig_pos_i,
    input logic [StateW-1:0] trig_state_i,
    input logic [SourceW-1:0] trig_source_i,
    input field_id_e trig_field_i,
    input logic rearm_i,
    input logic [PosW-1:0] rearm_pos_i,
    input logic step_overrun_i,
    input logic [RecMisrW-1:0] obs_i,  // observation fold of the sequencer

    output logic [RecMisrW-1:0] term_o,
    output logic                step_o
);

  `include "lvt_assert.svh"

  // Folds are delayed to cycle 11, where the sequencer result of the same word
  // is taken. Comparator folds leave the tree one clock ahead of the others.
  localparam int unsigned CmpFoldDelay = 3;
  localparam int unsigned CondFoldDelay = 2;

  typedef struct packed {
    logic [SPC-1:0] cmp_event;
    logic [SPC-1:0] cmp_level;
  } cmp_fold_t;

  typedef struct packed {
    logic [SPC-1:0]     fire;
    logic [SourceW-1:0] source;
    logic [FieldW-1:0]  field;
  } cond_fold_t;

  cmp_fold_t                      cmp_fold_d;
  cmp_fold_t  [ CmpFoldDelay-1:0] cmp_fold_q;
  cond_fold_t                     cond_fold_d;
  cond_fold_t [CondFoldDelay-1:0] cond_fold_q;
  cmp_fold_t                      cmp_fold;
  cond_fold_t                     cond_fold;

  // COMPARATOR FOLDS, CYCLE 8
  always_comb begin
    cmp_fold_d = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned c = 0; c < NumComparators; c++) begin
        cmp_fold_d.cmp_event = cmp_fold_d.cmp_event ^ cmp_event_i[s][c];
        cmp_fold_d.cmp_level = cmp_fold_d.cmp_level ^ cmp_level_i[s][c];
      end
    end
  end

  // CONDITION FOLDS, CYCLE 9
  always_comb begin
    cond_fold_d = '0;
    for (int unsigned k = 0; k < NUM_CONDITIONS; k++) begin
      cond_fold_d.fire = cond_fold_d.fire ^ fire_i[k];
      for (int unsigned p = 0; p < SPC; p++) begin
        if (fire_i[k][p]) begin
          cond_fold_d.source = cond_fold_d.source ^ source_i[k][p];
          cond_fold_d.field  = cond_fold_d.field ^ FieldW'(field_i[k][p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_fold_q  <= '0;
      cond_fold_q <= '0;
    end else begin
      cmp_fold_q  <= {cmp_fold_q[CmpFoldDelay-2:0], cmp_fold_d};
      cond_fold_q <= {cond_fold_q[CondFoldDelay-2:0], cond_fold_d};
    end
  end

  assign cmp_fold  = cmp_fold_q[CmpFoldDelay-1];
  assign cond_fold = cond_fold_q[CondFoldDelay-1];

  // RECORD WORD, CYCLE 11
  logic [RecMisrW-1:0] record_v;

  always_comb begin
    record_v                        = '0;
    record_v[1:0]                   = arm_state_i;
    record_v[4:2]                   = (arm_state_i == ARM_ARMED) ? state_i : '0;
    record_v[5]                     = trigger_i;
    record_v[9:6]                   = trigger_i ? trig_pos_i : '0;
    record_v[12:10]                 = trigger_i ? trig_state_i : '0;
    record_v[15:13]                 = trigger_i ? trig_source_i : '0;
    record_v[21:16]                 = trigger_i ? trig_field_i : FIELD_NONE;
    record_v[22]                    = rearm_i;
    record_v[26:23]                 = rearm_i ? rearm_pos_i : '0;
    record_v[27]                    = step_overrun_i;
    record_v[RecFireLsb+:SPC]       = cond_fold.fire;
    record_v[RecSourceLsb+:SourceW] = cond_fold.source;
    record_v[RecFieldLsb+:FieldW]   = cond_fold.field;
    record_v[RecEventLsb+:SPC]      = cmp_fold.cmp_event;
    record_v[RecLevelLsb+:SPC]      = cmp_fold.cmp_level;
  end

  assign term_o = record_v ^ obs_i;
  assign step_o = take_i;

  // ASSERTIONS
  `LVT_ASSERT(RecordWordKnown, step_o |-> !$isunknown(term_o))

endmodule
