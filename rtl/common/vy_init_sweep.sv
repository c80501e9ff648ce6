// Address sweep that clears a table once after reset.
`include "vy_assert.svh"

module vy_init_sweep #(
    parameter int unsigned DEPTH,  // entries to clear, set by every user
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic [ADDR_W-1:0] addr_o,
    output logic              done_o
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] addr_q;
  logic done_q;

  // The write of the last entry and the rise of done share one clock, so the
  // table is free from the first clock in which done_o is high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      done_q <= 1'b0;
    end else if (!done_q) begin
      addr_q <= addr_q + 1'b1;
      if (addr_q == LAST) begin
        done_q <= 1'b1;
      end
    end
  end

  assign addr_o = addr_q;
  assign done_o = done_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_depth_fits, DEPTH >= 1 && DEPTH <= (1 << ADDR_W))
  `VY_ASSERT(a_addr_steps, $changed(addr_o) |-> addr_o == $past(addr_o) + 1'b1)
  `VY_ASSERT(a_done_after_last, $rose(done_o) |-> $past(addr_o) == LAST)
  `VY_ASSERT(a_done_held, done_o |=> done_o)
  `VY_ASSERT_KNOWN(a_done_known, done_o)

  // A depth that fills the address leaves nothing out of range to check.
  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    `VY_ASSERT(a_addr_in_range, !done_o |-> addr_o <= LAST)
  end

endmodule
