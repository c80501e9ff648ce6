// Jet finder: window sums, local maximum and pile-up per centre row.
`include "vy_assert.svh"

module vy_jet_finder
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input finder_settings_t [1:0] settings_i,
    input rho_t                   rho_i,

    input row_ctl_t    row_ctl_i,
    input ctower_row_t row_towers_i,

    output row_ctl_t  row_ctl_o,
    output cand_row_t cands_o,

    // 9x9 sums of every centre row, LAT_WSUM clocks after the row enters
    output row_ctl_t                            wsum_ctl_o,
    output logic     [N_PHI-1:0][WIN_SUM_W-1:0] wsum_o
);

  localparam int unsigned WINDOW_LAT = 12;

  // SETTINGS AND TOWER ET
  tower_et_t [1:0] seed_threshold;
  row_t [1:0] seed_row_min;
  row_t [1:0] seed_row_max;
  logic [1:0] pu_mode;
  rho_area_t [1:0][N_ROWS-1:0] jet_area;
  tower_et_t [N_PHI-1:0] row_et;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign seed_threshold[bank] = settings_i[bank].seed_threshold;
    assign seed_row_min[bank]   = settings_i[bank].seed_row_min;
    assign seed_row_max[bank]   = settings_i[bank].seed_row_max;
    assign pu_mode[bank]        = settings_i[bank].pu_mode;
    assign jet_area[bank]       = settings_i[bank].rho_jet_area;
  end

  for (genvar p = 0; p < N_PHI; p++) begin : g_et
    assign row_et[p] = row_towers_i[p].et;
  end

  // WINDOW SUMS
  row_ctl_t win_ctl;
  window_row_t window;

  vy_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_ctl_i   (row_ctl_i),
      .row_towers_i(row_towers_i),
      .row_ctl_o   (win_ctl),
      .window_o    (window),
      .wsum_ctl_o  (wsum_ctl_o),
      .wsum_o      (wsum_o)
  );

  // RHO TERM
  // Ready for the row at the first stage of the local maximum after the window.
  logic rho_mode;
  rho_term_t row_term;

  vy_jet_rho_term #(
      .LATENCY(WINDOW_LAT + 1)
  ) u_rho_term (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .pu_mode_i (pu_mode),
      .area_i    (jet_area),
      .rho_i     (rho_i),
      .row_ctl_i (row_ctl_i),
      .rho_mode_o(rho_mode),
      .term_o    (row_term)
  );

  // LOCAL MAXIMUM AND PILE-UP
  vy_local_max #(
      .WINDOW_LAT(WINDOW_LAT)
  ) u_local_max (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seed_threshold_i(seed_threshold),
      .seed_row_min_i  (seed_row_min),
      .seed_row_max_i  (seed_row_max),
      .row_ctl_i       (row_ctl_i),
      .row_et_i        (row_et),
      .win_ctl_i       (win_ctl),
      .window_i        (window),
      .rho_mode_i      (rho_mode),
      .rho_term_i      (row_term),
      .row_ctl_o       (row_ctl_o),
      .cands_o         (cands_o)
  );

  // ASSERTIONS
  `VY_ASSERT(a_first_is_row_0, row_ctl_i.valid |-> (row_ctl_i.first == (row_ctl_i.row == '0)))
  `VY_ASSERT(a_last_is_last_row,
             row_ctl_i.valid |-> (row_ctl_i.last == (row_ctl_i.row == row_t'(N_ROWS - 1))))

`ifdef VY_ASSERTIONS_ON
  // Clocks since reset, so that the deep $past below starts after it.
  localparam int unsigned SETTLED_W = $clog2(LAT_WINLM + 1);
  localparam logic [SETTLED_W-1:0] SETTLED = SETTLED_W'(LAT_WINLM);
  logic [SETTLED_W-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != SETTLED) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // The check looks back over the whole unit latency on purpose.
  /* verilator lint_off TICKCOUNT */
  `VY_ASSERT(a_row_latency, (settled_q == SETTLED) |-> (row_ctl_o == $past(row_ctl_i, LAT_WINLM)))
  /* verilator lint_on TICKCOUNT */
  `VY_ASSERT(a_wsum_latency, (settled_q == SETTLED) |-> (wsum_ctl_o == $past(row_ctl_i, LAT_WSUM)))
`endif

endmodule
