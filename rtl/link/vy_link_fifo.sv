// Skew FIFO of one lane in flops, with the head visible in the same clock.
`include "vy_assert.svh"

module vy_link_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 38,
    parameter int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic             clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             push_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             pop_i,
    input  logic             flush_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] rdata_o,
    output logic             full_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W:0] count_q;
  logic write;
  logic read;

  assign valid_o = count_q != '0;
  assign full_o = count_q == (PTR_W + 1)'(DEPTH);
  assign write = push_i && !flush_i && (!full_o || pop_i);
  assign read = pop_i && valid_o && !flush_i;
  assign rdata_o = valid_o ? mem_q[rd_ptr_q] : '0;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= wr_ptr_q;
      count_q  <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(write) - (PTR_W + 1)'(read);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (write) begin
      mem_q[wr_ptr_q] <= wdata_i;
    end
  end

  `VY_ASSERT_INIT(a_depth_power_of_two, DEPTH == (1 << PTR_W))
  `VY_ASSERT(a_no_pop_empty, pop_i |-> valid_o)
  `VY_ASSERT(a_count_in_range, count_q <= (PTR_W + 1)'(DEPTH))
  `VY_ASSERT(a_push_full_drops, push_i && full_o && !pop_i && !flush_i |=> $stable(count_q))
  `VY_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i, flush_i})

endmodule
