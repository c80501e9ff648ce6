// Fractional prescaler of one trigger item.
`include "vy_assert.svh"

module vy_prescaler
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  event_i,  // one clock per event
    input logic                  true_i,
    input logic [PRESCALE_W-1:0] ratio_i,  // 8 fraction bits

    output logic pass_o
);

  localparam logic [PRESCALE_W-1:0] RATIO_ONE = PRESCALE_W'(256);

  logic [PRESCALE_W-1:0] ratio;
  logic [  PRESCALE_W:0] advanced;
  logic                  pass;
  logic [  PRESCALE_W:0] remainder;
  logic [PRESCALE_W-1:0] acc_q;
  logic                  pass_q;

  assign ratio     = (ratio_i < RATIO_ONE) ? RATIO_ONE : ratio_i;
  assign advanced  = {1'b0, acc_q} + (PRESCALE_W + 1)'(RATIO_ONE);
  assign pass      = advanced >= {1'b0, ratio};
  assign remainder = advanced - {1'b0, ratio};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      pass_q <= 1'b0;
    end else if (event_i) begin
      pass_q <= true_i && pass;
      if (true_i) begin
        acc_q <= pass ? remainder[PRESCALE_W-1:0] : advanced[PRESCALE_W-1:0];
      end
    end
  end

  assign pass_o = pass_q;

  // ASSERTIONS
  // The accumulator stays below the larger of the old and new ratio, so
  // neither update can overflow it.
  `VY_ASSERT(a_held_fits, event_i && true_i && !pass |-> !advanced[PRESCALE_W])
  `VY_ASSERT(a_remainder_fits, event_i && true_i && pass |-> !remainder[PRESCALE_W])

endmodule
