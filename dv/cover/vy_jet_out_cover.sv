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
  localparam int unsigned EG_FOUND_LSB = 10;
  localparam int unsigned TAU_FOUND_LSB = 0;

  localparam int unsigned WORD_IDX_W = $clog2(REC_WORDS);

  logic first_word_q;
  logic [WORD_IDX_W-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_word_q <= 1'b1;
      word_q <= '0;
    end else if (m_tvalid_o && m_tready_i) begin
      first_word_q <= m_tlast_o;
      word_q <= m_tlast_o ? '0 : word_q + 1'b1;
    end
  end

  // FOUND COUNTS OF WORD 0
  logic header_taken;
  logic [CLUS_FOUND_W-1:0] eg_found;
  logic [CLUS_FOUND_W-1:0] tau_found;

  assign header_taken = m_tvalid_o && m_tready_i && first_word_q;
  assign eg_found = m_tdata_o[EG_FOUND_LSB+:CLUS_FOUND_W];
  assign tau_found = m_tdata_o[TAU_FOUND_LSB+:CLUS_FOUND_W];

  // TOPOLOGY WORD
  logic topo_taken;
  logic trijet_counted;

  assign topo_taken = m_tvalid_o && m_tready_i && word_q == WORD_IDX_W'(REC_TOPO_WORD);

  always_comb begin
    trijet_counted = 1'b0;
    for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
      trijet_counted |=
          m_tdata_o[REC_TRIJET_COUNT_LSB+REC_TRIJET_COUNT_STRIDE*t+:TRIJET_COUNT_W] != '0;
    end
  end

  // RHO WORD
  logic rho_taken;
  logic [RHO_GOOD_W-1:0] rho_good;

  assign rho_taken = m_tvalid_o && m_tready_i && word_q == WORD_IDX_W'(REC_RHO_WORD);
  assign rho_good = m_tdata_o[REC_RHO_GOOD_LSB+:RHO_GOOD_W];

  `VY_COVER(c_record_no_good_lane, rho_taken && rho_good == '0)
  `VY_COVER(c_record_all_good_lanes, rho_taken && rho_good == RHO_GOOD_W'(N_LANES))
  `VY_COVER(c_record_rho_sent, rho_taken && m_tdata_o[REC_RHO_LSB+:RHO_W] != '0)

  `VY_COVER(c_record_dropped, dropped_o)
  `VY_COVER(c_drop_bit_sent, m_tvalid_o && m_tready_i && first_word_q && m_tdata_o[DROP_BIT])
  `VY_COVER(c_eg_found_full, header_taken && eg_found == CLUS_FOUND_MAX)
  `VY_COVER(c_tau_found_full, header_taken && tau_found == CLUS_FOUND_MAX)
  `VY_COVER(c_trijet_count_sent, topo_taken && trijet_counted)
  `VY_COVER(c_mht_phi_sent, topo_taken && m_tdata_o[REC_MHT_PHI_LSB+:PHI_W] != '0)

endmodule

bind vy_jet_out vy_jet_out_cover u_cover (.*);
