// Frame store of the aligned rows, two one-port banks by event parity.
`include "vy_assert.svh"

module vy_link_store
  import vy_pkg::*;
(
    input  logic       clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       wr_en_i,
    input  logic       wr_bank_i,
    input  row_t       wr_row_i,
    input  tower_row_t wr_data_i,
    input  logic       rd_en_i,
    input  logic       rd_bank_i,
    input  row_t       rd_row_i,
    output tower_row_t rd_data_o
);

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned STORE_W = $bits(tower_row_t);

  logic [N_BANKS-1:0][STORE_W-1:0] bank_rdata;
  logic rd_bank_q;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = wr_en_i && wr_bank_i == 1'(bank);
    assign read  = rd_en_i && rd_bank_i == 1'(bank);

    vy_ram_1p #(
        .DEPTH(N_ROWS),
        .WIDTH(STORE_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? wr_row_i : rd_row_i),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  assign rd_data_o = tower_row_t'(bank_rdata[rd_bank_q]);

  `VY_ASSERT(a_one_access_per_bank, !(wr_en_i && rd_en_i && wr_bank_i == rd_bank_i))
  `VY_ASSERT(a_write_row_in_range, wr_en_i |-> 32'(wr_row_i) < N_ROWS)
  `VY_ASSERT(a_read_row_in_range, rd_en_i |-> 32'(rd_row_i) < N_ROWS)

endmodule
