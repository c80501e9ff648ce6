// Cover points of the item prescalers.
`include "vy_assert.svh"

module vy_prescaler_cover
  import vy_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  event_i,
    input logic                  true_i,
    input logic [PRESCALE_W-1:0] ratio_i,
    input logic                  pass_o
);

  localparam logic [PRESCALE_W-1:0] RATIO_ONE = PRESCALE_W'(256);

  // The pass of an event shows one clock after it.
  logic counted_q;
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      held_q    <= 1'b0;
    end else begin
      counted_q <= event_i && true_i;
      if (counted_q) held_q <= !pass_o;
    end
  end

  `VY_COVER(c_prescale_holds, counted_q && !pass_o)
  `VY_COVER(c_prescale_wraps, counted_q && pass_o && held_q)
  `VY_COVER(c_prescale_ratio_below_one, event_i && true_i && ratio_i < RATIO_ONE)

endmodule

bind vy_prescaler vy_prescaler_cover u_cover (.*);
