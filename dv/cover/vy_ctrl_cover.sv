// Cover points of the register block.
`include "vy_assert.svh"

module vy_ctrl_cover
  import vy_pkg::*;
  import vy_reg_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [15:0] paddr_i,
    input logic        pready_o,
    input logic        active_bank_o,
    input row_ctl_t    release_ctl_i,
    input decision_t   decision_i
);

  // Events between the release of row 0 and the decision.
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(release_ctl_i.valid && release_ctl_i.first) - 2'(decision_i.valid);
    end
  end

  `VY_COVER(c_commit_waits, psel_i && penable_i && pwrite_i && paddr_i == REG_COMMIT && !pready_o)
  `VY_COVER(c_commit_under_traffic, $past(active_bank_o) != active_bank_o && in_flight_q != '0)

endmodule

bind vy_ctrl vy_ctrl_cover u_cover (.*);
