// Properties of lvt_cmp at its ports, for the formal harness and for simulation.
module lvt_cmp_props
  import lvt_pkg::*;
#(
    parameter int unsigned SPC = 16,
    parameter int unsigned DECISION_LANES = 3,
    parameter int unsigned MAX_WIDTH_M1 = 31
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic                            restart_i,
    input  logic                            valid_i,
    input  cmp_cfg_t                        cfg_i,
    input  fe_lane_t   [DECISION_LANES-1:0] lane_i,
    input  fe_marker_t [    NumMarkers-1:0] marker_i,
    input  logic       [           SPC-1:0] event_o,
    input  logic       [           SPC-1:0] level_o,
    output logic                            lanes_ok_o  // word follows the input rules
);

  // SCOPE
  // The checks follow instances of one plain field (kind field in the field id table, apart
  // from the CAN_ID and I2C_ADDR formats). They stop from a change of configuration, or a word
  // outside the input rules, until the slot restarts.
  function automatic logic plain_field(field_id_e field);
    case (field)
      UART_DATA, UART_PARITY, SPI_WORD, I2C_RW, I2C_ACK, I2C_DATA, LIN_SYNC, LIN_PID, LIN_DATA,
      LIN_CHECKSUM, CAN_SOF, CAN_RTR, CAN_IDE, CAN_DLC, CAN_DATA, CAN_CRC, CAN_ACK, CAN_EOF,
      CAN_SRR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // REFERENCE
  // The field value is built from the lanes in arrival order and compared at the instance's
  // last bit with the kind's formula.
  function automatic logic field_matches(cmp_cfg_t cfg, logic [31:0] value);
    case (cfg.kind)
      CMP_MASK_EQ: return ((value ^ cfg.a) & cfg.b) == '0;
      CMP_MASK_NE: return ((value ^ cfg.a) & cfg.b) != '0;
      CMP_IN_RANGE: return cfg.a <= value && value <= cfg.b;
      default: return value < cfg.a || value > cfg.b;
    endcase
  endfunction

  typedef struct packed {
    logic            selected;   // lane of a selected instance
    logic            starts;
    logic            completes;
    logic            matched;
    logic [PosW-1:0] pos;
  } lane_note_t;

  typedef struct packed {
    logic               open;
    logic [WeightW-1:0] next;
    logic [WeightW-1:0] width_m1;
    logic               msb_first;
    logic [OccW-1:0]    occurrence;
    logic [31:0]        value;
  } instance_t;

  logic plain;
  logic live;
  instance_t inst_q, inst_d;
  lane_note_t [DECISION_LANES-1:0] note_d, note_q;
  logic [NumMarkers-1:0] placed;
  logic                  lanes_ok;

  assign plain = cfg_i.enable && plain_field(cfg_i.field);
  assign live = valid_i && enable_i && plain;
  assign lanes_ok_o = lanes_ok;

  // Walk of the word: markers act ahead of the first used lane at or after them, and the
  // instance rules are checked on the way (first bit, weights stepping by one in the lane's bit
  // order, last bit, no other field between the bits).
  always_comb begin
    inst_d   = inst_q;
    note_d   = '0;
    placed   = '0;
    lanes_ok = 1'b1;
    if (restart_i) inst_d.open = 1'b0;
    for (int k = 0; k < DECISION_LANES; k++) begin
      fe_lane_t lane;
      logic used;
      lane = lane_i[k];
      used = lane.valid || lane.err_valid;
      for (int m = 0; m < NumMarkers; m++) begin
        if (marker_i[m].valid && (marker_i[m].frame_start || marker_i[m].abort) && used
            && marker_i[m].pos <= lane.pos) begin
          inst_d.open = 1'b0;
          placed[m]   = 1'b1;
        end
      end
      note_d[k].pos = lane.pos;
      if (lane.valid && lane.field == cfg_i.field) begin
        if (!inst_d.open) begin
          if (!lane.first || 32'(lane.width_m1) > MAX_WIDTH_M1
              || lane.weight != (lane.msb_first ? lane.width_m1 : '0)) begin
            lanes_ok = 1'b0;
          end
          inst_d.value = '0;
        end else if (lane.first || lane.weight != inst_d.next || lane.width_m1 != inst_d.width_m1
                     || lane.msb_first != inst_d.msb_first
                     || lane.occurrence != inst_d.occurrence) begin
          lanes_ok = 1'b0;
        end
        if (lane.last != (lane.weight == (lane.msb_first ? '0 : lane.width_m1))) lanes_ok = 1'b0;
        inst_d.value[lane.weight] = lane.value;
        inst_d.open = !lane.last;
        inst_d.next = lane.msb_first ? lane.weight - 1'b1 : lane.weight + 1'b1;
        inst_d.width_m1 = lane.width_m1;
        inst_d.msb_first = lane.msb_first;
        inst_d.occurrence = lane.occurrence;
        if (cfg_i.occ_any || lane.occurrence == cfg_i.occurrence) begin
          note_d[k].selected = live;
          note_d[k].starts = lane.first;
          note_d[k].completes = lane.last;
          note_d[k].matched = field_matches(cfg_i, inst_d.value);
        end
      end else if (lane.valid && inst_d.open) begin
        lanes_ok = 1'b0;
      end
      if (lane.err_valid && lane.err_field == cfg_i.field) lanes_ok = 1'b0;
      if (!lane.valid && (lane.first || lane.last)) lanes_ok = 1'b0;
      if (32'(lane.pos) >= SPC || (used && !valid_i)) lanes_ok = 1'b0;
      if (k > 0 && used && (!(lane_i[k-1].valid || lane_i[k-1].err_valid)
                            || lane_i[k-1].pos >= lane.pos)) begin
        lanes_ok = 1'b0;
      end
    end
    for (int m = 0; m < NumMarkers; m++) begin
      if (marker_i[m].valid) begin
        if (!placed[m] && (marker_i[m].frame_start || marker_i[m].abort)) inst_d.open = 1'b0;
        if (!valid_i || 32'(marker_i[m].pos) >= SPC || marker_i[m].field == cfg_i.field) begin
          lanes_ok = 1'b0;
        end
        if (m > 0 && (!marker_i[m-1].valid || marker_i[m-1].pos > marker_i[m].pos)) begin
          lanes_ok = 1'b0;
        end
      end
    end
    if (!enable_i) inst_d = inst_q;
  end

  // Events of each instance, counted against the notes of the word one clock earlier
  logic [1:0] count_q, count_d;
  logic count_ok;
  logic end_ok;
  logic event_placed;
  logic settled_q, settled_d;
  logic     checked_q;
  cmp_cfg_t cfg_q;

  always_comb begin
    count_d = count_q;
    count_ok = 1'b1;
    end_ok = 1'b1;
    event_placed = 1'b1;
    for (int p = 0; p < SPC; p++) begin
      logic on_lane;
      on_lane = 1'b0;
      for (int k = 0; k < DECISION_LANES; k++) begin
        on_lane = on_lane || (note_q[k].selected && 32'(note_q[k].pos) == p);
      end
      if (event_o[p] && !on_lane) event_placed = 1'b0;
    end
    for (int k = 0; k < DECISION_LANES; k++) begin
      if (note_q[k].selected) begin
        if (note_q[k].starts) count_d = '0;
        if (event_o[note_q[k].pos] && count_d != 2'd3) count_d = count_d + 2'd1;
        if (count_d > 2'd1) count_ok = 1'b0;
        if (note_q[k].completes && count_d != 2'(note_q[k].matched)) end_ok = 1'b0;
      end
    end
    if (!checked_q) begin
      count_ok = 1'b1;
      end_ok = 1'b1;
      event_placed = 1'b1;
    end
  end

  assign settled_d = (restart_i || (settled_q && cfg_i == cfg_q)) && lanes_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_q <= '0;
      note_q <= '0;
      count_q <= '0;
      checked_q <= 1'b0;
      settled_q <= 1'b1;
      cfg_q <= cfg_i;
    end else begin
      inst_q <= inst_d;
      note_q <= note_d;
      count_q <= count_d;
      checked_q <= plain && settled_d;
      settled_q <= settled_d;
      cfg_q <= cfg_i;
    end
  end

`ifdef FORMAL
  // FORMAL
  always_comb begin
    assert (count_ok);
    assert (end_ok);
    assert (event_placed);
    assert ((event_o & ~level_o) == '0);
  end
`else
  // SIMULATION
  p_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok)
  else $error("%m: more than one event in one field instance");

  p_completed_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok)
  else $error("%m: completed instance without exactly one event per match");

  p_event_on_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_placed)
  else $error("%m: event away from a lane of a selected instance");

  p_event_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (event_o & ~level_o) == '0)
  else $error("%m: event without its level");
`endif

endmodule
