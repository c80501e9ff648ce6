// Cover points of the spy buffer.
`include "vy_assert.svh"

module vy_spy_cover
  import vy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic arm_i,
    input logic match_bcid_i,
    input logic captured_o
);

  logic match_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_mode_q <= 1'b0;
    end else if (arm_i) begin
      match_mode_q <= match_bcid_i;
    end
  end

  `VY_COVER(c_capture_next_event, !$past(captured_o) && captured_o && !match_mode_q)
  `VY_COVER(c_capture_chosen_bcid, !$past(captured_o) && captured_o && match_mode_q)

endmodule

bind vy_spy vy_spy_cover u_cover (.*);
