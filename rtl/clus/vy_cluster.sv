// Electron, photon and tau candidates of every row, with their isolation flags.
`include "vy_assert.svh"

module vy_cluster
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input cluster_settings_t [1:0] settings_i,
    input rho_t                    rho_i,

    input row_ctl_t    row_ctl_i,
    input ctower_row_t row_towers_i,

    // 9x9 window sums of centre row c, LAT_WSUM clocks after row c entered.
    // Their control is read by the alignment check only.
    /* verilator lint_off UNUSEDSIGNAL */
    input row_ctl_t                            wsum_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [N_PHI-1:0][WIN_SUM_W-1:0] wsum_i,

    input  tbl_req_t iso_req_i,
    output tbl_rsp_t iso_rsp_o,

    output row_ctl_t  row_ctl_o,
    output clus_row_t eg_slots_o,
    output clus_row_t tau_slots_o
);

  // Clocks the rows wait before the search, so that the slots meet the 9x9
  // sums of their row
  localparam int unsigned HOLD = (LAT_WSUM > TAU_READY) ? LAT_WSUM - TAU_READY : 0;
  localparam int unsigned BIN_STAGE = HOLD + LINE_LAT - 2;  // eta bin from this row control
  localparam int unsigned COMPARE_STAGE = HOLD + LINE_LAT;  // thresholds, terms and slots meet
  localparam int unsigned TERM_LAT = 3;  // area select and two multiply stages
  localparam int unsigned AREA_STAGE = COMPARE_STAGE - TERM_LAT;  // row areas from this control

  typedef struct packed {
    logic eg_sat;
    logic tau_sat;
    logic eg_iso;
    logic [EG_ET_W-1:0] eg_et;
    logic [TAU_ET_W-1:0] tau_et;
    logic [ISO_LIMIT_W-1:0] tau_limit;  // tau isolated when the 9x9 sum is at most this
  } ready_slot_t;

  // ROW CONTROL
  row_ctl_t [LAT_CLUSTER:1] ctl_q;

  vy_delay #(
      .WIDTH($bits(row_ctl_t)),
      .DEPTH(LAT_CLUSTER)
  ) u_ctl_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(row_ctl_i),
      .taps_o(ctl_q)
  );

  // INPUT DELAY
  // The rows wait here rather than the slots after the search. A row of
  // towers (864 bits) is narrower than the 36 slots with their sums
  // (1,728 bits).
  row_ctl_t find_ctl;
  ctower_row_t find_towers;

  if (HOLD == 0) begin : g_no_delay
    assign find_ctl = row_ctl_i;
    assign find_towers = row_towers_i;
  end else begin : g_delay
    ctower_row_t [HOLD:1] towers_q;

    always_ff @(posedge clk_i) begin
      towers_q[1] <= row_towers_i;
      for (int stage = 2; stage <= HOLD; stage++) begin
        towers_q[stage] <= towers_q[stage-1];
      end
    end

    assign find_ctl = ctl_q[HOLD];
    assign find_towers = towers_q[HOLD];
  end

  // SEEDS, SUMS AND COMPACTION
  tower_et_t [1:0] eg_seed_threshold;
  tower_et_t [1:0] tau_seed_threshold;
  seed_slot_t [N_CLUS_SLOTS-1:0] seeds;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign eg_seed_threshold[bank]  = settings_i[bank].eg_seed_threshold;
    assign tau_seed_threshold[bank] = settings_i[bank].tau_seed_threshold;
  end

  vy_cluster_find u_find (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .eg_seed_threshold_i (eg_seed_threshold),
      .tau_seed_threshold_i(tau_seed_threshold),
      .row_ctl_i           (find_ctl),
      .row_towers_i        (find_towers),
      .slots_o             (seeds)
  );

  // ISOLATION TABLES
  logic [CALIB_BIN_W-1:0] eta_bin_q;
  iso_line_t eg_line;
  iso_line_t tau_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eta_bin_q <= '0;
    end else begin
      eta_bin_q <= settings_i[ctl_q[BIN_STAGE].tag.bank].calib_bin[ctl_q[BIN_STAGE].row];
    end
  end

  vy_cluster_iso_table u_iso_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .row_read_i(ctl_q[BIN_STAGE+1].valid),
      .row_bin_i (eta_bin_q),
      .eg_line_o (eg_line),
      .tau_line_o(tau_line),
      .iso_req_i (iso_req_i),
      .iso_rsp_o (iso_rsp_o)
  );

  // PILE-UP TERMS
  rho_area_t [1:0][N_ROWS-1:0] eg_area;
  rho_area_t [1:0][N_ROWS-1:0] tau_area;
  rho_term_t eg_term;
  rho_term_t tau_term;

  for (genvar bank = 0; bank < 2; bank++) begin : g_area
    assign eg_area[bank]  = settings_i[bank].rho_eg_area;
    assign tau_area[bank] = settings_i[bank].rho_tau_area;
  end

  vy_cluster_rho u_rho (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .eg_area_i (eg_area),
      .tau_area_i(tau_area),
      .rho_i     (rho_i),
      .row_ctl_i (ctl_q[AREA_STAGE]),
      .eg_term_o (eg_term),
      .tau_term_o(tau_term)
  );

  // THRESHOLDS, E/GAMMA ISOLATION AND TAU LIMIT
  // The term raises the limit of the row. The tau test S - ET <= T + term is
  // made as S <= T + ET + term, so the add is done before the 9x9 sums
  // arrive and only the compare waits for them. A threshold of 65,535 passes
  // every sum, also the tau sums above it, whatever the term, so it gives the
  // largest limit. No limit wraps, see a_limits_fit.
  seed_flags_t [N_CLUS_SLOTS-1:0] ready_flags_q;
  ready_slot_t [N_CLUS_SLOTS-1:0] ready_q;

`ifdef VY_ASSERTIONS_ON
  logic [N_CLUS_SLOTS-1:0] eg_by_term;
  logic [N_CLUS_SLOTS-1:0] eg_full_large_term;
  logic [N_CLUS_SLOTS-1:0] tau_full_large_term;
  logic [N_CLUS_SLOTS-1:0][ISO_LIMIT_W-1:0] tau_base_q;  // tau limit without the term
  logic [N_CLUS_SLOTS-1:0] tau_by_term;
`endif

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_threshold
    seed_sums_t sums;
    logic [ISO_THR_W-1:0] eg_threshold;
    logic [ISO_THR_W-1:0] tau_threshold;
    logic [EG_ISO_W-1:0] eg_iso_sum;
    logic [ISO_LIMIT_W-1:0] eg_limit;
    logic eg_iso;
    logic [ISO_LIMIT_W-1:0] tau_limit;

    assign sums = seeds[s].sums;
    assign eg_threshold = eg_line[sums.eg_bin];
    assign tau_threshold = tau_line[sums.tau_bin];
    assign eg_iso_sum = EG_ISO_W'(sums.box - BOX_W'(sums.eg_et));
    assign eg_limit = ISO_LIMIT_W'(eg_threshold) + ISO_LIMIT_W'(eg_term);
    assign eg_iso = (eg_threshold == '1) || (ISO_LIMIT_W'(eg_iso_sum) <= eg_limit);
    assign tau_limit = (tau_threshold == '1) ? '1 :
        ISO_LIMIT_W'(tau_threshold) + ISO_LIMIT_W'(sums.tau_et) + ISO_LIMIT_W'(tau_term);

    always_ff @(posedge clk_i) begin
      ready_q[s].eg_sat    <= sums.eg_sat;
      ready_q[s].tau_sat   <= sums.tau_sat;
      ready_q[s].eg_iso    <= eg_iso;
      ready_q[s].eg_et     <= sums.eg_et;
      ready_q[s].tau_et    <= sums.tau_et;
      ready_q[s].tau_limit <= tau_limit;
    end

    `VY_ASSERT(a_eg_iso_sum_not_negative, seeds[s].flags.eg |-> (BOX_W'(sums.eg_et) <= sums.box))

`ifdef VY_ASSERTIONS_ON
    // Candidates whose flag the term decides, and full thresholds with a
    // term of 8,192 or more
    logic [ISO_LIMIT_W-1:0] tau_base;

    assign eg_by_term[s] = seeds[s].flags.eg && (eg_threshold != '1) &&
        (ISO_LIMIT_W'(eg_iso_sum) > ISO_LIMIT_W'(eg_threshold)) && eg_iso;
    assign eg_full_large_term[s] = seeds[s].flags.eg && (eg_threshold == '1) &&
        eg_term[RHO_TERM_W-1];
    assign tau_full_large_term[s] = seeds[s].flags.tau && (tau_threshold == '1) &&
        tau_term[RHO_TERM_W-1];
    assign tau_base = (tau_threshold == '1) ? '1 :
        ISO_LIMIT_W'(tau_threshold) + ISO_LIMIT_W'(sums.tau_et);

    always_ff @(posedge clk_i) begin
      tau_base_q[s] <= tau_base;
    end
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_flags_q <= '0;
    end else begin
      for (int s = 0; s < N_CLUS_SLOTS; s++) begin
        ready_flags_q[s] <= seeds[s].flags;
      end
    end
  end

  // TAU ISOLATION AND SLOT RECORDS
  clus_row_t eg_slots_d;
  clus_row_t tau_slots_d;
  clus_row_t eg_slots_q;
  clus_row_t tau_slots_q;

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_slot
    localparam int unsigned EVEN = CLUS_SLOT_SPAN * s;

    phi_t phi;
    logic [WIN_SUM_W-1:0] window_sum;
    logic tau_iso;

    assign phi = phi_t'(EVEN) + phi_t'(ready_flags_q[s].odd);
    assign window_sum = ready_flags_q[s].odd ? wsum_i[EVEN+1] : wsum_i[EVEN];
    assign tau_iso = (ISO_LIMIT_W'(window_sum) <= ready_q[s].tau_limit);

    always_comb begin
      eg_slots_d[s] = '0;
      if (ready_flags_q[s].eg) begin
        eg_slots_d[s].valid = 1'b1;
        eg_slots_d[s].sat   = ready_q[s].eg_sat;
        eg_slots_d[s].iso   = ready_q[s].eg_iso;
        eg_slots_d[s].phi   = phi;
        eg_slots_d[s].et    = ready_q[s].eg_sat ? CLUS_ET_FULL : CLUS_ET_W'(ready_q[s].eg_et);
      end
    end

    always_comb begin
      tau_slots_d[s] = '0;
      if (ready_flags_q[s].tau) begin
        tau_slots_d[s].valid = 1'b1;
        tau_slots_d[s].sat   = ready_q[s].tau_sat;
        tau_slots_d[s].iso   = tau_iso;
        tau_slots_d[s].phi   = phi;
        tau_slots_d[s].et    = ready_q[s].tau_sat ? CLUS_ET_FULL : CLUS_ET_W'(ready_q[s].tau_et);
      end
    end

    `VY_ASSERT(a_tau_iso_sum_not_negative,
               ready_flags_q[s].tau |-> (WIN_SUM_W'(ready_q[s].tau_et) <= window_sum))

`ifdef VY_ASSERTIONS_ON
    assign tau_by_term[s] = ready_flags_q[s].tau &&
        (ISO_LIMIT_W'(window_sum) > tau_base_q[s]) && tau_iso;
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_slots_q  <= '0;
      tau_slots_q <= '0;
    end else begin
      eg_slots_q  <= eg_slots_d;
      tau_slots_q <= tau_slots_d;
    end
  end

  assign row_ctl_o   = ctl_q[LAT_CLUSTER];
  assign eg_slots_o  = eg_slots_q;
  assign tau_slots_o = tau_slots_q;

  // ASSERTIONS
`ifdef VY_ASSERTIONS_ON
  localparam int unsigned RHO_AFTER_ROW0 = PHASE_RHO - PHASE_COND_ROW0;

  // Largest tau limit for any operand values, 98,301
  localparam int unsigned LIMIT_MAX = (2 ** ISO_THR_W - 1) + (2 ** TAU_ET_W - 1) +
      (2 ** RHO_TERM_W - 1);
`endif

  `VY_ASSERT_INIT(a_latency_budget, LAT_CLUSTER == LAT_WSUM + 1)
  `VY_ASSERT_INIT(a_sums_after_slots, LAT_WSUM >= TAU_READY)
  `VY_ASSERT_INIT(a_lines_with_slots, LINE_LAT == FIND_LAT)
  `VY_ASSERT_INIT(a_term_after_rho, (AREA_STAGE >= RHO_AFTER_ROW0) && (AREA_STAGE >= 1))
  `VY_ASSERT_INIT(a_sums_in_compares, (ISO_LIMIT_W >= EG_ISO_W) && (ISO_LIMIT_W >= WIN_SUM_W))
  `VY_ASSERT_INIT(a_limits_fit, LIMIT_MAX < 2 ** ISO_LIMIT_W)
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)
  `VY_ASSERT(a_row_latency_fwd, row_ctl_i.valid |-> ##LAT_CLUSTER row_ctl_o == $past(row_ctl_i,
                                                                                     LAT_CLUSTER))
  `VY_ASSERT(a_row_latency_back, row_ctl_o.valid |-> $past(row_ctl_i.valid, LAT_CLUSTER))
  `VY_ASSERT(a_wsum_aligned,
             (wsum_ctl_i.valid || ctl_q[LAT_WSUM].valid) |-> (wsum_ctl_i == ctl_q[LAT_WSUM]))

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_slot_check
    `VY_ASSERT(a_eg_empty_zero, !eg_slots_o[s].valid |-> (eg_slots_o[s] == '0))
    `VY_ASSERT(a_tau_empty_zero, !tau_slots_o[s].valid |-> (tau_slots_o[s] == '0))
    `VY_ASSERT(a_eg_sat_full, eg_slots_o[s].sat |-> (eg_slots_o[s].et == CLUS_ET_FULL))
    `VY_ASSERT(a_tau_sat_full, tau_slots_o[s].sat |-> (tau_slots_o[s].et == CLUS_ET_FULL))
    `VY_ASSERT(
        a_same_seed,
        (eg_slots_o[s].valid && tau_slots_o[s].valid) |-> (eg_slots_o[s].phi == tau_slots_o[s].phi))
    `VY_ASSERT(a_slots_in_rows, (eg_slots_o[s].valid || tau_slots_o[s].valid) |-> row_ctl_o.valid)
    `VY_ASSERT(a_slots_in_central_rows,
               (eg_slots_o[s].valid || tau_slots_o[s].valid) |->
               (row_ctl_o.row >= row_t'(ROW_CENTRAL_FIRST)) &&
               (row_ctl_o.row <= row_t'(ROW_CENTRAL_LAST)))
  end

  `VY_COVER(c_eg_iso_by_term, eg_by_term != '0)
  `VY_COVER(c_tau_iso_by_term, tau_by_term != '0)
  `VY_COVER(c_eg_iso_full_large_term, eg_full_large_term != '0)
  `VY_COVER(c_tau_iso_full_large_term, tau_full_large_term != '0)

endmodule
