// Cover points of the record output.
`include "vy_assert.svh"

module vy_jet_out_cover
  import vy_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             m_tvalid_o,
    input logic             m_tready_i,
    input logic [REC_W-1:0] m_tdata_o,
    input logic             m_tlast_o,
    input logic             dropped_o
);

  localparam int unsigned DROP_BIT = 27;

  logic first_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_word_q <= 1'b1;
    end else if (m_tvalid_o && m_tready_i) begin
      first_word_q <= m_tlast_o;
    end
  end

  `VY_COVER(c_record_dropped, dropped_o)
  `VY_COVER(c_drop_bit_sent, m_tvalid_o && m_tready_i && first_word_q && m_tdata_o[DROP_BIT])

endmodule

bind vy_jet_out vy_jet_out_cover u_cover (.*);
