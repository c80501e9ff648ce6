// Cover points of the item prescalers.
`include "vy_assert.svh"

module vy_prescaler_cover
  import vy_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  load_i,
    input logic [PRESCALE_W-1:0] ratio_i,
    input logic                  update_i,
    input logic                  true_i,
    input logic                  pass_o
);

  localparam logic [PRESCALE_W-1:0] RATIO_ONE = PRESCALE_W'(256);

  // The update clock of an event still shows the pass bit of its event clock.
  logic below_one_q;
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_one_q <= 1'b0;
      held_q      <= 1'b0;
    end else begin
      if (load_i) below_one_q <= ratio_i < RATIO_ONE;
      if (update_i && true_i) held_q <= !pass_o;
    end
  end

  `VY_COVER(c_prescale_holds, update_i && true_i && !pass_o)
  `VY_COVER(c_prescale_wraps, update_i && true_i && pass_o && held_q)
  `VY_COVER(c_prescale_ratio_below_one, update_i && true_i && below_one_q)

endmodule

bind vy_prescaler vy_prescaler_cover u_cover (.*);
