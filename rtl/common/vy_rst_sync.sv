// Reset synchronizer: asserts asynchronously, releases on the clock.
`include "vy_assert.svh"

module vy_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The chain is the synchronizer itself, so its input is async by design.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[STAGES-1];

  `VY_ASSERT_INIT(a_two_stages_at_least, STAGES >= 2)

endmodule
