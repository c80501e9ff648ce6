// Cover points of the electron, photon and tau candidates.
`include "vy_assert.svh"

module vy_cluster_cover
  import vy_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input cluster_settings_t [1:0] settings_i,
    input rho_t                    rho_i,
    input row_ctl_t                row_ctl_i,
    input ctower_row_t             row_towers_i,
    input tbl_req_t                iso_req_i,
    input tbl_rsp_t                iso_rsp_o,
    input row_ctl_t                row_ctl_o,
    input clus_row_t               eg_slots_o,
    input clus_row_t               tau_slots_o,
    // Seeds of the search before the forward rows are dropped, and the flag
    // of a central centre row
    input logic        [N_PHI-1:0] eg_seed_i,
    input logic        [N_PHI-1:0] tau_seed_i,
    input logic                    central_i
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
  // Candidates lie in the central rows only, so the edge rows of the
  // candidates are the first and last central rows.
  logic edge_row_first;
  logic edge_row_last;
  logic wraps_phi;
  logic both_kinds;
  logic tau_only;
  logic eg_sat;
  logic tau_sat;
  logic eg_not_iso;
  logic tau_not_iso;
  logic eg_sat_iso;
  logic eg_sat_not_iso;
  logic tau_sat_iso;
  logic tau_sat_not_iso;
  logic tie_phi_won;
  logic tie_eta_won;

  always_comb begin
    edge_row_first = 1'b0;
    edge_row_last = 1'b0;
    wraps_phi = 1'b0;
    both_kinds = 1'b0;
    tau_only = 1'b0;
    eg_sat = 1'b0;
    tau_sat = 1'b0;
    eg_not_iso = 1'b0;
    tau_not_iso = 1'b0;
    eg_sat_iso = 1'b0;
    eg_sat_not_iso = 1'b0;
    tau_sat_iso = 1'b0;
    tau_sat_not_iso = 1'b0;
    tie_phi_won = 1'b0;
    tie_eta_won = 1'b0;
    for (int s = 0; s < N_CLUS_SLOTS; s++) begin
      clus_slot_t eg;
      clus_slot_t tau;
      clus_slot_t any;
      eg  = eg_slots_o[s];
      tau = tau_slots_o[s];
      any = eg.valid ? eg : tau;
      if (any.valid && 32'(any.phi) < N_PHI && 32'(row_ctl_o.row) < N_ROWS) begin
        if (row_ctl_o.row == row_t'(ROW_CENTRAL_FIRST)) edge_row_first = 1'b1;
        if (row_ctl_o.row == row_t'(ROW_CENTRAL_LAST)) edge_row_last = 1'b1;
        if (any.phi == '0 || any.phi == phi_t'(N_PHI - 1)) wraps_phi = 1'b1;
        if (tie_phi_q[row_ctl_o.row][any.phi]) tie_phi_won = 1'b1;
        if (tie_eta_q[row_ctl_o.row][any.phi]) tie_eta_won = 1'b1;
      end
      if (eg.valid && tau.valid) both_kinds = 1'b1;
      if (tau.valid && !eg.valid) tau_only = 1'b1;
      if (eg.valid && eg.sat) eg_sat = 1'b1;
      if (tau.valid && tau.sat) tau_sat = 1'b1;
      if (eg.valid && !eg.iso) eg_not_iso = 1'b1;
      if (tau.valid && !tau.iso) tau_not_iso = 1'b1;
      if (eg.valid && eg.sat && eg.iso) eg_sat_iso = 1'b1;
      if (eg.valid && eg.sat && !eg.iso) eg_sat_not_iso = 1'b1;
      if (tau.valid && tau.sat && tau.iso) tau_sat_iso = 1'b1;
      if (tau.valid && tau.sat && !tau.iso) tau_sat_not_iso = 1'b1;
    end
  end

  `VY_COVER(c_clus_row_first, row_ctl_o.valid && edge_row_first)
  `VY_COVER(c_clus_row_last, row_ctl_o.valid && edge_row_last)
  `VY_COVER(c_clus_wraps_phi, row_ctl_o.valid && wraps_phi)
  `VY_COVER(c_clus_tie_phi_earlier_wins, row_ctl_o.valid && tie_phi_won)
  `VY_COVER(c_clus_tie_eta_earlier_wins, row_ctl_o.valid && tie_eta_won)
  `VY_COVER(c_clus_eg_and_tau_one_seed, row_ctl_o.valid && both_kinds)
  `VY_COVER(c_clus_tau_only, row_ctl_o.valid && tau_only)
  `VY_COVER(c_clus_eg_saturated, row_ctl_o.valid && eg_sat)
  `VY_COVER(c_clus_tau_saturated, row_ctl_o.valid && tau_sat)
  `VY_COVER(c_clus_eg_not_isolated, row_ctl_o.valid && eg_not_iso)
  `VY_COVER(c_clus_tau_not_isolated, row_ctl_o.valid && tau_not_iso)

  // SATURATED CANDIDATES, BOTH ISOLATION OUTCOMES
  `VY_COVER(c_clus_eg_sat_iso, row_ctl_o.valid && eg_sat_iso)
  `VY_COVER(c_clus_eg_sat_not_iso, row_ctl_o.valid && eg_sat_not_iso)
  `VY_COVER(c_clus_tau_sat_iso, row_ctl_o.valid && tau_sat_iso)
  `VY_COVER(c_clus_tau_sat_not_iso, row_ctl_o.valid && tau_sat_not_iso)

  // FORWARD SEEDS
  // A forward tower that passes the seed test and the threshold of its kind
  // (and em for e/gamma), dropped as forward.
  `VY_COVER(c_clus_eg_refused_forward, (eg_seed_i != '0) && !central_i)
  `VY_COVER(c_clus_tau_refused_forward, (tau_seed_i != '0) && !central_i)

  // ISOLATION BY THE RHO TERM
  // The towers of every row by row index, the thresholds as last written on
  // the table port and RHO of the last pulse give the isolation sum, the
  // threshold and the term of every output candidate. Rows of the next event
  // arrive 81 clocks later, after the output rows that read them.
  localparam int unsigned ISO_THR_MAX = (1 << ISO_THR_W) - 1;

  tower_et_t [N_ROWS-1:0][N_PHI-1:0] row_et_q;
  logic [N_ETA_BINS-1:0][N_ISO_ET_BINS-1:0][ISO_THR_W-1:0] eg_thr_q;
  logic [N_ETA_BINS-1:0][N_ISO_ET_BINS-1:0][ISO_THR_W-1:0] tau_thr_q;
  rho_value_t rho_q;
  event_tag_t rho_tag_q;
  logic rho_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_et_q   <= '0;
      eg_thr_q   <= '1;
      tau_thr_q  <= '1;
      rho_q      <= '0;
      rho_tag_q  <= '0;
      rho_seen_q <= 1'b0;
    end else begin
      if (row_ctl_i.valid && 32'(row_ctl_i.row) < N_ROWS) begin
        for (int p = 0; p < N_PHI; p++) row_et_q[row_ctl_i.row][p] <= row_towers_i[p].et;
      end
      if (iso_rsp_o.ack && iso_req_i.write) begin
        if (iso_req_i.addr[8]) begin
          tau_thr_q[iso_req_i.addr[7:4]][iso_req_i.addr[3:0]] <= iso_req_i.wdata[ISO_THR_W-1:0];
        end else begin
          eg_thr_q[iso_req_i.addr[7:4]][iso_req_i.addr[3:0]] <= iso_req_i.wdata[ISO_THR_W-1:0];
        end
      end
      if (rho_i.valid) begin
        rho_q      <= rho_i.rho;
        rho_tag_q  <= rho_i.tag;
        rho_seen_q <= 1'b1;
      end
    end
  end

  function automatic int tower_at(input int row, input int phi);
    if (row < 0 || row >= N_ROWS) return 0;
    return int'(row_et_q[row][(phi+N_PHI)%N_PHI]);
  endfunction

  function automatic int box_at(input int row, input int phi, input int half);
    int total;
    total = 0;
    for (int dr = -half; dr <= half; dr++) begin
      for (int dp = -half; dp <= half; dp++) total += tower_at(row + dr, phi + dp);
    end
    return total;
  endfunction

  function automatic logic [ISO_ET_BIN_W-1:0] iso_bin(input clus_et_t field);
    int top;
    if (field < 8) return ISO_ET_BIN_W'(field / 4);
    top = 0;
    for (int b = 0; b < CLUS_ET_W; b++) if (field[b]) top = b;
    if (2 * (top - 3) + 2 + int'(field[top-1]) > N_ISO_ET_BINS - 1) return '1;
    return ISO_ET_BIN_W'(2 * (top - 3) + 2 + int'(field[top-1]));
  endfunction

  cluster_settings_t row_settings;
  logic term_known;
  int eg_term;
  int tau_term;
  logic eg_iso_by_term;
  logic tau_iso_by_term;
  logic eg_full_with_term;
  logic tau_full_with_term;

  assign row_settings = settings_i[row_ctl_o.tag.bank];
  assign term_known = row_ctl_o.valid && rho_seen_q && rho_tag_q == row_ctl_o.tag;
  assign eg_term = int'(rho_term(rho_q, row_settings.rho_eg_area[row_ctl_o.row]));
  assign tau_term = int'(rho_term(rho_q, row_settings.rho_tau_area[row_ctl_o.row]));

  always_comb begin
    eg_iso_by_term = 1'b0;
    tau_iso_by_term = 1'b0;
    eg_full_with_term = 1'b0;
    tau_full_with_term = 1'b0;
    for (int s = 0; s < N_CLUS_SLOTS; s++) begin
      clus_slot_t eg;
      clus_slot_t tau;
      int row;
      int eg_sum;
      int tau_sum;
      int edge_max;
      int eg_limit;
      int tau_limit;
      eg = eg_slots_o[s];
      tau = tau_slots_o[s];
      row = int'(row_ctl_o.row);
      if (term_known && eg.valid && 32'(eg.phi) < N_PHI) begin
        edge_max = tower_at(row - 1, int'(eg.phi));
        if (tower_at(row + 1, int'(eg.phi)) > edge_max) edge_max = tower_at(row + 1, int'(eg.phi));
        if (tower_at(row, int'(eg.phi) - 1) > edge_max) edge_max = tower_at(row, int'(eg.phi) - 1);
        if (tower_at(row, int'(eg.phi) + 1) > edge_max) edge_max = tower_at(row, int'(eg.phi) + 1);
        eg_sum = box_at(row, int'(eg.phi), 2) - tower_at(row, int'(eg.phi)) - edge_max;
        eg_limit = int'(eg_thr_q[row_settings.calib_bin[row]][iso_bin(eg.et)]);
        if (eg.iso && eg_limit != 32'(ISO_THR_MAX) && eg_sum > eg_limit && eg_term > 0) eg_iso_by_term = 1'b1;
        if (eg_limit == 32'(ISO_THR_MAX) && eg_term > 0) eg_full_with_term = 1'b1;
      end
      if (term_known && tau.valid && 32'(tau.phi) < N_PHI) begin
        tau_sum = box_at(row, int'(tau.phi), 4) - box_at(row, int'(tau.phi), 1);
        tau_limit = int'(tau_thr_q[row_settings.calib_bin[row]][iso_bin(tau.et)]);
        if (tau.iso && tau_limit != 32'(ISO_THR_MAX) && tau_sum > tau_limit && tau_term > 0) begin
          tau_iso_by_term = 1'b1;
        end
        if (tau_limit == 32'(ISO_THR_MAX) && tau_term > 0) tau_full_with_term = 1'b1;
      end
    end
  end

  `VY_COVER(c_clus_eg_iso_by_term, eg_iso_by_term)
  `VY_COVER(c_clus_tau_iso_by_term, tau_iso_by_term)
  `VY_COVER(c_clus_eg_full_threshold_with_term, eg_full_with_term)
  `VY_COVER(c_clus_tau_full_threshold_with_term, tau_full_with_term)

  // TABLE PORT
  `VY_COVER(c_iso_write_during_rows, iso_rsp_o.ack && iso_req_i.write && row_ctl_i.valid)
  `VY_COVER(c_iso_read, iso_rsp_o.ack && !iso_req_i.write)

endmodule

bind vy_cluster vy_cluster_cover u_cover (
    .*,
    .eg_seed_i (u_find.eg_seed),
    .tau_seed_i(u_find.tau_seed),
    .central_i (u_find.central1_q)
);
