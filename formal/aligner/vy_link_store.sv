// Stand-in for the frame store in the aligner proof, the data is not checked.
module vy_link_store
  import vy_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       wr_en_i,
    input  logic       wr_bank_i,
    input  row_t       wr_row_i,
    input  tower_row_t wr_data_i,
    input  logic       rd_en_i,
    input  logic       rd_bank_i,
    input  row_t       rd_row_i,
    output tower_row_t rd_data_o
);

  assign rd_data_o = '0;

endmodule
