// Cover points of the window sums and the local maximum.
`include "vy_assert.svh"

module vy_jet_finder_cover
  import vy_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input finder_settings_t [      1:0]                settings_i,
    input rho_t                                        rho_i,
    input row_ctl_t                                    row_ctl_i,
    input ctower_row_t                                 row_towers_i,
    input row_ctl_t                                    row_ctl_o,
    input cand_row_t                                   cands_o,
    input row_ctl_t                                    wsum_ctl_o,
    input logic             [N_PHI-1:0][WIN_SUM_W-1:0] wsum_o,
    // Jets of the local maximum before the seed row range, and the range flag
    input logic             [N_PHI-1:0]                found_i,
    input logic                                        seed_row_i
);

  // EQUAL NEIGHBOURS
  // Per row, the phi positions whose tower equals its later neighbour in phi
  // (tie_phi) or in the next row (tie_eta), ET above zero.
  logic [N_ROWS-1:0][N_PHI-1:0] tie_phi_q;
  logic [N_ROWS-1:0][N_PHI-1:0] tie_eta_q;
  tower_et_t [N_PHI-1:0] last_et_q;
  row_t last_row_q;
  logic last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_phi_q    <= '0;
      tie_eta_q    <= '0;
      last_et_q    <= '0;
      last_row_q   <= '0;
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= row_ctl_i.valid;
      if (row_ctl_i.valid && 32'(row_ctl_i.row) < N_ROWS) begin
        last_row_q <= row_ctl_i.row;
        for (int p = 0; p < N_PHI; p++) begin
          last_et_q[p] <= row_towers_i[p].et;
          tie_phi_q[row_ctl_i.row][p] <= row_towers_i[p].et != '0
              && row_towers_i[p].et == row_towers_i[(p + 1) % N_PHI].et;
          if (last_valid_q && !row_ctl_i.first) begin
            tie_eta_q[last_row_q][p] <= last_et_q[p] != '0 && last_et_q[p] == row_towers_i[p].et;
          end
        end
      end
    end
  end

  // CANDIDATES
  logic straddle;
  logic tie_phi_won;
  logic tie_eta_won;
  logic any_cand;

  always_comb begin
    straddle    = 1'b0;
    tie_phi_won = 1'b0;
    tie_eta_won = 1'b0;
    any_cand    = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (cands_o[s].valid && 32'(cands_o[s].phi) < N_PHI && 32'(row_ctl_o.row) < N_ROWS) begin
        any_cand = 1'b1;
        if (32'(cands_o[s].phi) < 4 || 32'(cands_o[s].phi) >= N_PHI - 4) straddle = 1'b1;
        if (tie_phi_q[row_ctl_o.row][cands_o[s].phi]) tie_phi_won = 1'b1;
        if (tie_eta_q[row_ctl_o.row][cands_o[s].phi]) tie_eta_won = 1'b1;
      end
    end
  end

  `VY_COVER(c_jet_straddles_phi0, row_ctl_o.valid && straddle)
  `VY_COVER(c_jet_eta_first_row, row_ctl_o.valid && any_cand && row_ctl_o.row == '0)
  `VY_COVER(c_jet_eta_last_row, row_ctl_o.valid && any_cand && row_ctl_o.row == row_t'(N_ROWS - 1))
  `VY_COVER(c_tie_phi_earlier_wins, row_ctl_o.valid && tie_phi_won)
  `VY_COVER(c_tie_eta_earlier_wins, row_ctl_o.valid && tie_eta_won)

  // FORWARD AND BOUNDARY ROWS
  logic jet_row;
  logic forward_negative;
  logic forward_positive;

  assign jet_row = row_ctl_o.valid && any_cand;
  assign forward_negative = row_ctl_o.row < row_t'(ROW_CENTRAL_FIRST);
  assign forward_positive = row_ctl_o.row > row_t'(ROW_CENTRAL_LAST);

  `VY_COVER(c_jet_forward_negative, jet_row && forward_negative)
  `VY_COVER(c_jet_forward_positive, jet_row && forward_positive)
  `VY_COVER(c_jet_row_3,
            jet_row && row_ctl_o.row == row_t'(ROW_CENTRAL_FIRST - 1))
  `VY_COVER(c_jet_row_4, jet_row && row_ctl_o.row == row_t'(ROW_CENTRAL_FIRST))
  `VY_COVER(c_jet_row_59, jet_row && row_ctl_o.row == row_t'(ROW_CENTRAL_LAST))
  `VY_COVER(c_jet_row_60,
            jet_row && row_ctl_o.row == row_t'(ROW_CENTRAL_LAST + 1))

  // SEED ROW RANGE
  // A jet that passed every other test is dropped for its row, and a range of
  // one row that holds a jet.
  finder_settings_t out_settings;
  logic single_seed_row;

  assign out_settings = settings_i[row_ctl_o.tag.bank];
  assign single_seed_row = (out_settings.seed_row_min == out_settings.seed_row_max) &&
      (row_ctl_o.row == out_settings.seed_row_min);

  `VY_COVER(c_jet_refused_by_seed_rows, (found_i != '0) && !seed_row_i)
  `VY_COVER(c_jet_single_seed_row, jet_row && single_seed_row)

  // PILE-UP MODES
  // RHO of the event is taken from its pulse, and used only while the tag of
  // the row matches it.
  rho_value_t rho_q;
  event_tag_t rho_tag_q;
  logic rho_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_q      <= '0;
      rho_tag_q  <= '0;
      rho_seen_q <= 1'b0;
    end else if (rho_i.valid) begin
      rho_q      <= rho_i.rho;
      rho_tag_q  <= rho_i.tag;
      rho_seen_q <= 1'b1;
    end
  end

  finder_settings_t wsum_settings;
  rho_term_t wsum_term;
  logic term_above_sums;

  assign wsum_settings = settings_i[wsum_ctl_o.tag.bank];
  assign wsum_term = rho_term(rho_q, wsum_settings.rho_jet_area[wsum_ctl_o.row]);

  always_comb begin
    term_above_sums = 1'b1;
    for (int p = 0; p < N_PHI; p++) begin
      if (wsum_o[p] >= WIN_SUM_W'(wsum_term)) term_above_sums = 1'b0;
    end
  end

  `VY_COVER(c_jet_donut_mode, jet_row && !out_settings.pu_mode)
  `VY_COVER(c_jet_rho_mode, jet_row && out_settings.pu_mode)
  `VY_COVER(c_rho_term_above_every_sum,
            wsum_ctl_o.valid && wsum_settings.pu_mode && rho_seen_q && rho_tag_q == wsum_ctl_o.tag
            && wsum_o != '0 && term_above_sums)

  // WINDOW SUMS
  // Centres 60 to 63 are completed by the flush rows of the window unit.
  `VY_COVER(c_wsum_first_row, wsum_ctl_o.valid && wsum_ctl_o.first && wsum_o != '0)
  `VY_COVER(c_wsum_last_row, wsum_ctl_o.valid && wsum_ctl_o.last && wsum_o != '0)

endmodule

bind vy_jet_finder vy_jet_finder_cover u_cover (
    .*,
    .found_i   (u_local_max.found),
    .seed_row_i(u_local_max.seed_row2_q)
);
