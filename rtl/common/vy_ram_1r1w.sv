// RAM wrapper with one read and one write port, held in flops.
`include "vy_assert.svh"

module vy_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,

    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [ WIDTH-1:0] wr_data_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  // A read of the word written in the same clock returns the old word, and
  // the write shows from the next read on.
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      if (32'(rd_addr_i) < DEPTH) begin
        rd_data_q <= mem_q[rd_addr_i];
      end else begin
        rd_data_q <= '0;
      end
    end
  end

  assign rd_data_o = rd_data_q;

  // ASSERTIONS
  // Arrays above 4,096 bits belong on the PDK's register file macros, which
  // this wrapper does not place.
  `VY_ASSERT_INIT(a_fits_flops, DEPTH * WIDTH <= 4096)
  `VY_ASSERT(a_rd_addr_in_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `VY_ASSERT(a_wr_addr_in_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `VY_ASSERT_KNOWN(a_ctrl_known, {rd_en_i, wr_en_i})

endmodule
