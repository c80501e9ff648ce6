// Request and acknowledge engine of a software table port.
`include "vy_assert.svh"

module vy_table_port
  import vy_pkg::*;
#(
    // With the register, the read data is taken one clock after the issue and
    // acknowledged in the next, and rsp_o comes straight from flops. Without
    // it, the acknowledge comes one clock after the issue and carries rdata_i
    // as it is in that clock.
    parameter bit RDATA_REG = 1'b1
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  tbl_req_t req_i,
    output tbl_rsp_t rsp_o,

    input  logic                  free_i,   // the unit can take the request this clock
    output logic                  issue_o,  // the request takes the table this clock
    input  logic [APB_DATA_W-1:0] rdata_i   // read word, one clock after issue_o
);

  logic busy;
  logic ack_q;

  // A request is taken once, and the next waits for its acknowledge.
  assign issue_o = req_i.req && free_i && !busy;

  if (RDATA_REG) begin : g_rdata_reg
    logic read_q;
    logic [APB_DATA_W-1:0] rdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= 1'b0;
        ack_q   <= 1'b0;
        rdata_q <= '0;
      end else begin
        read_q  <= issue_o;
        ack_q   <= read_q;
        rdata_q <= read_q ? rdata_i : '0;
      end
    end

    assign busy = read_q || ack_q;
    assign rsp_o.rdata = rdata_q;

    `VY_ASSERT(a_ack_after_read, ack_q |-> $past(issue_o, 2))

  end else begin : g_rdata_direct
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_q <= 1'b0;
      end else begin
        ack_q <= issue_o;
      end
    end

    assign busy = ack_q;
    assign rsp_o.rdata = ack_q ? rdata_i : '0;

    `VY_ASSERT(a_ack_after_issue, ack_q |-> $past(issue_o))
  end

  assign rsp_o.ack = ack_q;

  // ASSERTIONS
  `VY_ASSERT(a_ack_only_on_request, rsp_o.ack |-> req_i.req)
  `VY_ASSERT(a_ack_one_clock, rsp_o.ack |=> !rsp_o.ack)
  `VY_ASSERT_HANDSHAKE(a_request_held, req_i.req, rsp_o.ack, req_i)
  `VY_ASSERT(a_rdata_zero_without_ack, !rsp_o.ack |-> rsp_o.rdata == '0)

endmodule
