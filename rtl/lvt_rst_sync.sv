// Two-flop reset deassertion synchronizer.
module lvt_rst_sync (
    input  logic clk_i,
    // The assertions sample rst_ni in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  `include "lvt_assert.svh"

  // The synchronized reset also reaches the disable condition of assertions.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  // Assertion is asynchronous and release takes the second rising edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  `LVT_ASSERT(SyncStagesInOrder, !(sync_q[1] && !sync_q[0]))
  `LVT_ASSERT(ReleaseFollowsFirstStage, $rose(rst_no) |-> $past(sync_q[0]))

endmodule
