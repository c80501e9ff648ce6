// Cover points of the spy buffer.
`include "vy_assert.svh"

module vy_spy_cover
  import vy_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     arm_i,
    input logic     match_bcid_i,
    input logic     armed_o,
    input logic     captured_o,
    input tbl_req_t spy_req_i,
    input tbl_rsp_t spy_rsp_o
);

  // Row words of the read-out map, 64 * row + word
  localparam int unsigned ROW_STRIDE_W = 6;
  localparam int unsigned ROWS_END = N_ROWS << ROW_STRIDE_W;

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

  // LAST ROW READ BACK
  logic last_row_word;
  logic last_row_read;

  assign last_row_word = (32'(spy_req_i.addr) < ROWS_END)
      && (spy_req_i.addr[ROW_STRIDE_W+:ROW_W] == row_t'(N_ROWS - 1))
      && (32'(spy_req_i.addr[ROW_STRIDE_W-1:0]) < N_LANES);
  assign last_row_read = spy_rsp_o.ack && !spy_req_i.write && last_row_word;

  `VY_COVER(c_capture_last_row_read, last_row_read && captured_o && !armed_o)

endmodule

bind vy_spy vy_spy_cover u_cover (.*);
