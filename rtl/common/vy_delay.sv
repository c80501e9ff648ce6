// Fixed delay line with reset and every stage readable.
`include "vy_assert.svh"

module vy_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [WIDTH-1:0]            data_i,
    output logic [  DEPTH:1][WIDTH-1:0] taps_o   // taps_o[k] is data_i of k clocks before
);

  logic [DEPTH:1][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[1] <= data_i;
      for (int k = 2; k <= DEPTH; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end
  end

  assign taps_o = stage_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_depth_positive, DEPTH >= 1)

endmodule
