// Local controller of one decoder slot: run or idle from the active configuration.
module lvt_seq_slot_ctrl
  import lvt_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned NUM_CONDITIONS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input proto_e proto_i,
    input cond_cfg_t [NUM_CONDITIONS-1:0] cond_cfg_i,
    output logic enable_o
);

  `include "lvt_assert.svh"

  logic [NUM_CONDITIONS-1:0] referenced;

  always_comb begin
    for (int k = 0; k < NUM_CONDITIONS; k++) begin
      referenced[k] = cond_cfg_i[k].enable && cond_cfg_i[k].slot_mask[SLOT]
          && (|cond_cfg_i[k].cmp_mask[SLOT]);
    end
  end

  assign enable_o = (proto_i != PROTO_OFF) && (|referenced);

  `LVT_ASSERT(IdleWhenOff, proto_i == PROTO_OFF |-> !enable_o)
  `LVT_ASSERT(IdleWhenUnreferenced, referenced == '0 |-> !enable_o)

endmodule
