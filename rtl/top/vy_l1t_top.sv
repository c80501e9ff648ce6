// Veery-L1T calorimeter jet and dijet-mass trigger, top level.
`include "vy_assert.svh"

module vy_l1t_top
  import vy_pkg::*;
  import vy_link_pkg::WORD_W;
(
    input logic clk_i,
    input logic rst_ni,

    // Lanes
    input  logic [N_LANES-1:0]             lane_tvalid_i,
    output logic [N_LANES-1:0]             lane_tready_o,
    input  logic [N_LANES-1:0][WORD_W-1:0] lane_tdata_i,
    input  logic [N_LANES-1:0]             lane_tlast_i,

    // Jet record stream
    output logic             jet_tvalid_o,
    input  logic             jet_tready_i,
    output logic [REC_W-1:0] jet_tdata_o,
    output logic             jet_tlast_o,

    // Decision
    output logic                dec_valid_o,
    output logic                dec_accept_o,
    output bcid_t               dec_bcid_o,
    output logic  [N_ITEMS-1:0] dec_items_o,
    input  logic                daq_busy_i,

    // APB4 registers
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [APB_PROT_W-1:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o
);

  logic rst_n;

  vy_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONTROL
  cond_settings_t [1:0] settings_cond;
  finder_settings_t [1:0] settings_finder;
  rho_settings_t [1:0] settings_rho;
  calib_settings_t [1:0] settings_calib;
  cluster_settings_t [1:0] settings_cluster;
  sums_settings_t [1:0] settings_sums;
  mass_settings_t [1:0] settings_mass;
  trijet_settings_t [1:0] settings_trijet;
  menu_settings_t [1:0] settings_menu;
  throttle_settings_t [1:0] settings_throttle;
  logic active_bank;
  logic run;
  logic resync;
  logic [N_LANES-1:0] lane_enable;
  logic [SLOT_W-1:0] slot;
  bcid_t orbit;
  logic locked;
  logic searching;
  logic init_done;
  logic cond_init_done;
  logic calib_init_done;
  link_stats_t link_stats;
  cond_stats_t cond_stats;
  tbl_req_t mask_req;
  tbl_rsp_t mask_rsp;
  tbl_req_t hot_req;
  tbl_rsp_t hot_rsp;
  logic hot_clear;
  tbl_req_t lut_req;
  tbl_rsp_t lut_rsp;
  tbl_req_t iso_req;
  tbl_rsp_t iso_rsp;
  logic record_dropped;
  logic spy_arm;
  logic spy_match_bcid;
  bcid_t spy_bcid;
  logic spy_armed;
  logic spy_captured;
  event_tag_t spy_tag;
  tbl_req_t spy_req;
  tbl_rsp_t spy_rsp;

  // LINK RECEIVERS AND ALIGNER
  vy_link_pkg::rx_to_align_t [N_LANES-1:0] rx_to_align;
  vy_link_pkg::align_to_rx_t [N_LANES-1:0] align_to_rx;
  row_ctl_t aligned_ctl;
  tower_row_t aligned_towers;
  quality_t link_quality;
  store_write_t store_write;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    vy_link_rx #(
        .LANE(lane)
    ) u_link_rx (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .s_tvalid_i(lane_tvalid_i[lane]),
        .s_tready_o(lane_tready_o[lane]),
        .s_tdata_i (lane_tdata_i[lane]),
        .s_tlast_i (lane_tlast_i[lane]),
        .align_i   (align_to_rx[lane]),
        .rx_o      (rx_to_align[lane])
    );
  end

  vy_aligner u_aligner (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rx_i         (rx_to_align),
      .rx_o         (align_to_rx),
      .run_i        (run),
      .resync_i     (resync),
      .lane_enable_i(lane_enable),
      .slot_i       (slot),
      .orbit_i      (orbit),
      .init_done_i  (init_done),
      .active_bank_i(active_bank),
      .locked_o     (locked),
      .searching_o  (searching),
      .row_ctl_o    (aligned_ctl),
      .row_towers_o (aligned_towers),
      .quality_o    (link_quality),
      .link_stats_o (link_stats),
      .store_write_o(store_write)
  );

  // EVENT-LEVEL PILE-UP DENSITY
  rho_t rho;

  vy_rho u_rho (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .settings_i   (settings_rho),
      .store_write_i(store_write),
      .row_ctl_i    (aligned_ctl),
      .link_stats_i (link_stats),
      .rho_o        (rho)
  );

  // TOWER CONDITIONER
  row_ctl_t cond_ctl;
  ctower_row_t cond_towers;
  cond_event_t cond_event;

  vy_tower_cond u_tower_cond (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .settings_i  (settings_cond),
      .row_ctl_i   (aligned_ctl),
      .row_towers_i(aligned_towers),
      .quality_i   (link_quality),
      .row_ctl_o   (cond_ctl),
      .row_towers_o(cond_towers),
      .event_o     (cond_event),
      .stats_o     (cond_stats),
      .mask_req_i  (mask_req),
      .mask_rsp_o  (mask_rsp),
      .hot_req_i   (hot_req),
      .hot_rsp_o   (hot_rsp),
      .hot_clear_i (hot_clear),
      .init_done_o (cond_init_done)
  );

  // SPY BUFFER
  vy_spy u_spy (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .row_ctl_i     (aligned_ctl),
      .row_towers_i  (aligned_towers),
      .link_stats_i  (link_stats),
      .arm_i         (spy_arm),
      .match_bcid_i  (spy_match_bcid),
      .bcid_i        (spy_bcid),
      .spy_req_i     (spy_req),
      .spy_rsp_o     (spy_rsp),
      .armed_o       (spy_armed),
      .captured_o    (spy_captured),
      .captured_tag_o(spy_tag)
  );

  // WINDOW SUMS AND LOCAL MAXIMUM
  row_ctl_t cand_ctl;
  cand_row_t cands;
  row_ctl_t wsum_ctl;
  logic [N_PHI-1:0][WIN_SUM_W-1:0] wsum;

  vy_jet_finder u_jet_finder (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .settings_i  (settings_finder),
      .rho_i       (rho),
      .row_ctl_i   (cond_ctl),
      .row_towers_i(cond_towers),
      .row_ctl_o   (cand_ctl),
      .cands_o     (cands),
      .wsum_ctl_o  (wsum_ctl),
      .wsum_o      (wsum)
  );

  // ELECTRON, PHOTON AND TAU CANDIDATES
  row_ctl_t clus_ctl;
  clus_row_t eg_slots;
  clus_row_t tau_slots;

  vy_cluster u_cluster (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .settings_i  (settings_cluster),
      .rho_i       (rho),
      .row_ctl_i   (cond_ctl),
      .row_towers_i(cond_towers),
      .wsum_ctl_i  (wsum_ctl),
      .wsum_i      (wsum),
      .iso_req_i   (iso_req),
      .iso_rsp_o   (iso_rsp),
      .row_ctl_o   (clus_ctl),
      .eg_slots_o  (eg_slots),
      .tau_slots_o (tau_slots)
  );

  logic eg_valid;
  event_tag_t eg_tag;
  clus_list_t eg_list;
  logic [CLUS_FOUND_W-1:0] eg_found;
  logic tau_valid;
  event_tag_t tau_tag;
  clus_list_t tau_list;
  logic [CLUS_FOUND_W-1:0] tau_found;

  vy_cand_sort u_eg_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .row_ctl_i   (clus_ctl),
      .slots_i     (eg_slots),
      .list_valid_o(eg_valid),
      .list_tag_o  (eg_tag),
      .list_o      (eg_list),
      .found_o     (eg_found)
  );

  vy_cand_sort u_tau_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .row_ctl_i   (clus_ctl),
      .slots_i     (tau_slots),
      .list_valid_o(tau_valid),
      .list_tag_o  (tau_tag),
      .list_o      (tau_list),
      .found_o     (tau_found)
  );

  // CALIBRATION
  row_ctl_t  calib_ctl;
  cjet_row_t calib_jets;

  vy_jet_calib u_jet_calib (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .settings_i (settings_calib),
      .row_ctl_i  (cand_ctl),
      .cands_i    (cands),
      .row_ctl_o  (calib_ctl),
      .jets_o     (calib_jets),
      .lut_req_i  (lut_req),
      .lut_rsp_o  (lut_rsp),
      .init_done_o(calib_init_done)
  );

  // SORTING
  logic list_valid;
  event_tag_t list_tag;
  jet_list_t jet_list;

  vy_jet_sort u_jet_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .row_ctl_i   (calib_ctl),
      .jets_i      (calib_jets),
      .list_valid_o(list_valid),
      .list_tag_o  (list_tag),
      .list_o      (jet_list)
  );

  // SUMS, PAIR MASSES AND TRIJETS
  logic sums_valid;
  event_tag_t sums_tag;
  sums_t sums;
  logic masses_valid;
  event_tag_t masses_tag;
  masses_t masses;
  logic pairs_valid;
  pair_codes_t pairs;
  logic trijets_valid;
  event_tag_t trijets_tag;
  trijets_t trijets;
  logic trijet_max_valid;
  m2_code_t trijet_max;

  vy_energy_sums u_energy_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .settings_i  (settings_sums),
      .list_valid_i(list_valid),
      .list_tag_i  (list_tag),
      .list_i      (jet_list),
      .sums_valid_o(sums_valid),
      .sums_tag_o  (sums_tag),
      .sums_o      (sums)
  );

  vy_pair_mass u_pair_mass (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .settings_i    (settings_mass),
      .list_valid_i  (list_valid),
      .list_tag_i    (list_tag),
      .list_i        (jet_list),
      .masses_valid_o(masses_valid),
      .masses_tag_o  (masses_tag),
      .masses_o      (masses),
      .pairs_valid_o (pairs_valid),
      .pairs_o       (pairs)
  );

  vy_trijet u_trijet (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .settings_i     (settings_trijet),
      .list_valid_i   (list_valid),
      .list_tag_i     (list_tag),
      .list_i         (jet_list),
      .pairs_valid_i  (pairs_valid),
      .pairs_i        (pairs),
      .trijets_valid_o(trijets_valid),
      .trijets_tag_o  (trijets_tag),
      .trijets_o      (trijets),
      .max_valid_o    (trijet_max_valid),
      .max_code_o     (trijet_max)
  );

  // MENU AND THROTTLE
  logic menu_valid;
  event_tag_t menu_tag;
  logic [N_ITEMS-1:0] menu_fired;
  decision_t decision;

  vy_menu u_menu (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .settings_i     (settings_menu),
      .list_valid_i   (list_valid),
      .list_tag_i     (list_tag),
      .list_i         (jet_list),
      .sums_valid_i   (sums_valid),
      .sums_tag_i     (sums_tag),
      .sums_i         (sums),
      .masses_valid_i (masses_valid),
      .masses_tag_i   (masses_tag),
      .masses_i       (masses),
      .trijets_valid_i(trijets_valid),
      .trijets_tag_i  (trijets_tag),
      .trijets_i      (trijets),
      .cond_event_i   (cond_event),
      .eg_valid_i     (eg_valid),
      .eg_tag_i       (eg_tag),
      .eg_list_i      (eg_list),
      .tau_valid_i    (tau_valid),
      .tau_tag_i      (tau_tag),
      .tau_list_i     (tau_list),
      .menu_valid_o   (menu_valid),
      .menu_tag_o     (menu_tag),
      .menu_fired_o   (menu_fired)
  );

  vy_throttle u_throttle (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .settings_i  (settings_throttle),
      .menu_valid_i(menu_valid),
      .menu_tag_i  (menu_tag),
      .menu_fired_i(menu_fired),
      .cond_event_i(cond_event),
      .daq_busy_i  (daq_busy_i),
      .decision_o  (decision)
  );

  // OUTPUTS
  vy_jet_out u_jet_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .list_valid_i      (list_valid),
      .list_tag_i        (list_tag),
      .list_i            (jet_list),
      .sums_valid_i      (sums_valid),
      .sums_i            (sums),
      .masses_valid_i    (masses_valid),
      .masses_i          (masses),
      .trijets_valid_i   (trijets_valid),
      .trijets_i         (trijets),
      .trijet_max_valid_i(trijet_max_valid),
      .trijet_max_i      (trijet_max),
      .cond_event_i      (cond_event),
      .eg_valid_i        (eg_valid),
      .eg_list_i         (eg_list),
      .eg_found_i        (eg_found),
      .tau_valid_i       (tau_valid),
      .tau_list_i        (tau_list),
      .tau_found_i       (tau_found),
      .rho_i             (rho),
      .decision_i        (decision),
      .m_tvalid_o        (jet_tvalid_o),
      .m_tready_i        (jet_tready_i),
      .m_tdata_o         (jet_tdata_o),
      .m_tlast_o         (jet_tlast_o),
      .dropped_o         (record_dropped)
  );

  assign dec_valid_o  = decision.valid;
  assign dec_accept_o = decision.accept;
  assign dec_bcid_o   = decision.tag.bcid;
  assign dec_items_o  = decision.fired;

  // REGISTERS
  vy_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .cond_settings_o    (settings_cond),
      .finder_settings_o  (settings_finder),
      .rho_settings_o     (settings_rho),
      .calib_settings_o   (settings_calib),
      .cluster_settings_o (settings_cluster),
      .sums_settings_o    (settings_sums),
      .mass_settings_o    (settings_mass),
      .trijet_settings_o  (settings_trijet),
      .menu_settings_o    (settings_menu),
      .throttle_settings_o(settings_throttle),
      .active_bank_o      (active_bank),
      .run_o              (run),
      .resync_o           (resync),
      .lane_enable_o      (lane_enable),
      .slot_o             (slot),
      .orbit_o            (orbit),
      .locked_i           (locked),
      .searching_i        (searching),
      .cond_init_done_i   (cond_init_done),
      .calib_init_done_i  (calib_init_done),
      .init_done_o        (init_done),
      .release_ctl_i      (aligned_ctl),
      .decision_i         (decision),
      .link_stats_i       (link_stats),
      .cond_stats_i       (cond_stats),
      .dropped_i          (record_dropped),
      .mask_req_o         (mask_req),
      .mask_rsp_i         (mask_rsp),
      .hot_req_o          (hot_req),
      .hot_rsp_i          (hot_rsp),
      .hot_clear_o        (hot_clear),
      .lut_req_o          (lut_req),
      .lut_rsp_i          (lut_rsp),
      .iso_req_o          (iso_req),
      .iso_rsp_i          (iso_rsp),
      .spy_arm_o          (spy_arm),
      .spy_match_bcid_o   (spy_match_bcid),
      .spy_bcid_o         (spy_bcid),
      .spy_armed_i        (spy_armed),
      .spy_captured_i     (spy_captured),
      .spy_tag_i          (spy_tag),
      .spy_req_o          (spy_req),
      .spy_rsp_i          (spy_rsp)
  );

  // INVARIANTS
  localparam int unsigned RELEASE_TO_DECISION = PHASE_DECISION - PHASE_RELEASE;

  `VY_ASSERT_INIT(a_latency_within_target, LATENCY_L_MAX <= 120)
  `VY_ASSERT_INIT(a_candidates_before_jets, PHASE_CLUS_LIST <= PHASE_LIST)
  `VY_ASSERT_INIT(a_trijet_max_by_decision, PHASE_MASS + LAT_TRIJET_MAX <= PHASE_DECISION)
  `VY_ASSERT(a_no_tready_in_reset, !rst_n |-> lane_tready_o == '0, clk_i, 1'b1)

`ifdef VY_ASSERTIONS_ON
  // Events between release and decision. Two events overlap at most, so a
  // decision with none in flight or a third event is a lost or extra decision.
  logic [1:0] in_flight_q;
  logic release_start;

  assign release_start = aligned_ctl.valid && aligned_ctl.first;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(release_start) - 2'(decision.valid);
    end
  end

  // RHO of every released event at its fixed phase, with its tag
  localparam int unsigned RELEASE_TO_RHO = PHASE_RHO - PHASE_RELEASE;

  property p_rho_at_phase;
    event_tag_t tag;
    (release_start,
    tag = aligned_ctl.tag
    ) |-> ##RELEASE_TO_RHO(rho.valid && rho.tag == tag);
  endproperty

  a_rho_at_phase :
  assert property (@(posedge clk_i) disable iff (!rst_n) p_rho_at_phase)
  else $error("%m: assertion a_rho_at_phase failed");

  property p_decision_at_latency;
    event_tag_t tag;
    (release_start,
    tag = aligned_ctl.tag
    ) |-> ##RELEASE_TO_DECISION(decision.valid && decision.tag == tag);
  endproperty

  a_decision_at_latency :
  assert property (@(posedge clk_i) disable iff (!rst_n) p_decision_at_latency)
  else $error("%m: assertion a_decision_at_latency failed");

  // Candidates of the last four rows of the event by phi. A candidate within
  // 4 rows and 4 phi of another one would mean two overlapping maxima.
  localparam int unsigned NEAR_ROWS = 4;
  localparam int NEAR_PHI = 4;

  logic [NEAR_ROWS-1:0][N_PHI-1:0] recent_q;
  logic [N_PHI-1:0] cand_phi;
  logic [N_PHI-1:0] near_phi;

  always_comb begin
    cand_phi = '0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (cands[s].valid && (32'(cands[s].phi) < N_PHI)) begin
        cand_phi[cands[s].phi] = 1'b1;
      end
    end
    near_phi = '0;
    for (int p = 0; p < N_PHI; p++) begin
      for (int d = -NEAR_PHI; d <= NEAR_PHI; d++) begin
        for (int r = 0; r < NEAR_ROWS; r++) begin
          near_phi[p] = near_phi[p] || recent_q[r][(p+d+N_PHI)%N_PHI];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else if (cand_ctl.valid) begin
      recent_q <= cand_ctl.first ? {{(NEAR_ROWS - 1) {N_PHI'(0)}}, cand_phi}
                                 : {recent_q[NEAR_ROWS-2:0], cand_phi};
    end
  end

  // Trijet counts come with the pair masses, the pair codes and the largest
  // trijet code at their fixed distances from them
  `VY_ASSERT(a_trijets_with_masses, trijets_valid == masses_valid, clk_i, rst_n)
  `VY_ASSERT(a_trijets_tag, trijets_valid |-> trijets_tag == masses_tag, clk_i, rst_n)
  `VY_ASSERT(a_pairs_to_trijets, pairs_valid |-> ##LAT_TRIJET trijets_valid, clk_i, rst_n)
  `VY_ASSERT(a_trijets_to_max, trijets_valid |-> ##LAT_TRIJET_MAX trijet_max_valid, clk_i, rst_n)

  `VY_ASSERT(a_no_overlapping_maxima,
             cand_ctl.valid && !cand_ctl.first |-> (cand_phi & near_phi) == '0, clk_i, rst_n)
  `VY_ASSERT(a_no_decision_without_event, decision.valid |-> in_flight_q != '0, clk_i, rst_n)
  `VY_ASSERT(a_at_most_two_in_flight, in_flight_q <= 2'd2, clk_i, rst_n)
`endif

endmodule
