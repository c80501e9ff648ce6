// Row delay line on two one-port RAM banks split by row parity.
`include "vy_assert.svh"

module vy_window_rowdelay
  import vy_pkg::*;
#(
    parameter int unsigned WIDTH       = 720,
    parameter int unsigned DISTANCE    = 9,
    parameter bit          FORCE_MACRO = 1'b0,
    parameter int unsigned INDEX_W     = ROW_W + 1  // row index, room for rows past the last
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic               wr_en_i,
    input logic [INDEX_W-1:0] wr_row_i,
    input logic [  WIDTH-1:0] wdata_i,

    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned BANK_DEPTH = (DISTANCE + 1) / 2;
  localparam int unsigned ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned N_ROW_CODES = 2 ** INDEX_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Rows of one parity fill their bank in turn, slot (row / 2) mod depth.
  addr_t [N_ROW_CODES-1:0] slot_of_row;

  for (genvar row = 0; row < N_ROW_CODES; row++) begin : g_slot
    assign slot_of_row[row] = addr_t'((row / 2) % BANK_DEPTH);
  end

  // REQUESTS
  // The row DISTANCE back has the other parity, so it is read from the bank
  // not being written. Rows before row 0 are never read.
  logic   rd_en;
  index_t rd_row;

  assign rd_en  = wr_en_i && (32'(wr_row_i) >= DISTANCE);
  assign rd_row = wr_row_i - index_t'(DISTANCE);

  // BANKS
  logic [1:0][WIDTH-1:0] bank_rdata;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  addr_t [1:0] bank_addr;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here      = wr_en_i && (wr_row_i[0] == 1'(bank));
    assign read_here       = rd_en && (rd_row[0] == 1'(bank));
    assign bank_en[bank]   = write_here || read_here;
    assign bank_we[bank]   = write_here;
    assign bank_addr[bank] = write_here ? slot_of_row[wr_row_i] : slot_of_row[rd_row];

    vy_ram_1p #(
        .DEPTH      (BANK_DEPTH),
        .WIDTH      (WIDTH),
        .FORCE_MACRO(FORCE_MACRO)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(wdata_i),
        .rdata_o(bank_rdata[bank])
    );

    `VY_ASSERT(a_read_or_write, !(write_here && read_here))
  end

  // READ DATA
  logic rd_valid_q;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_bank_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_en;
      rd_bank_q  <= rd_row[0];
    end
  end

  assign rdata_o = rd_valid_q ? bank_rdata[rd_bank_q] : '0;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_distance_odd, (DISTANCE % 2) == 1)
  `VY_ASSERT_INIT(a_rows_fit, DISTANCE < N_ROW_CODES)
`ifdef VY_ASSERTIONS_ON
  logic   wr_later_row;
  index_t wr_row_prev;

  assign wr_later_row = wr_en_i && (wr_row_i != '0);
  assign wr_row_prev  = wr_row_i - 1'b1;

  `VY_ASSERT(a_rows_in_order, wr_later_row |-> $past(wr_en_i) && ($past(wr_row_i) == wr_row_prev))
`endif
  `VY_ASSERT_KNOWN(a_wr_known, {wr_en_i, wr_en_i ? wr_row_i : index_t'(0)})

endmodule
