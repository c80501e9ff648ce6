// Skew FIFO of one lane as a shift register, with the head in entry 0.
`include "vy_assert.svh"

module vy_link_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 38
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
  logic [DEPTH-1:0] used_q;  // entries 0 up to the last word held
  logic [DEPTH-1:0] used_shifted;
  logic [DEPTH-1:0] load;
  logic write;
  logic read;

  assign valid_o = used_q[0];
  assign full_o = used_q[DEPTH-1];
  assign rdata_o = mem_q[0];
  assign write = push_i && !flush_i && (!full_o || pop_i);
  assign read = pop_i && valid_o && !flush_i;
  assign used_shifted = read ? (used_q >> 1) : used_q;

  // The word goes to the first free entry after the shift.
  assign load[0] = write && !used_shifted[0];

  for (genvar i = 1; i < DEPTH; i++) begin : g_load
    assign load[i] = write && !used_shifted[i] && used_shifted[i-1];
  end

  // OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (flush_i) begin
      used_q <= '0;
    end else begin
      used_q <= used_shifted | load;
    end
  end

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [WIDTH-1:0] behind;

    if (i == DEPTH - 1) begin : g_last
      assign behind = mem_q[i];
    end else begin : g_inner
      assign behind = mem_q[i+1];
    end

    always_ff @(posedge clk_i) begin
      if (load[i]) begin
        mem_q[i] <= wdata_i;
      end else if (read) begin
        mem_q[i] <= behind;
      end
    end
  end

  `VY_ASSERT_INIT(a_depth_min, DEPTH >= 2)
  `VY_ASSERT(a_no_pop_empty, pop_i |-> valid_o)
  `VY_ASSERT(a_used_contiguous, (used_q & (used_q + 1'b1)) == '0)
  `VY_ASSERT(a_push_full_drops, push_i && full_o && !pop_i && !flush_i |=> $stable(used_q))
  `VY_ASSERT_KNOWN(a_ctrl_known, {push_i, pop_i, flush_i})

endmodule
