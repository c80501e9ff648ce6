// Listed jets inside the ET, row and dPhi cuts of one jet-MHT condition.
`include "vy_assert.svh"

module vy_menu_jet_mht
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator sees as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input jet_mht_cond_cfg_t cond_i,  // bank of the list tag

    // Only the valid bit, ET and row of each jet and the MHT fields of the
    // sums are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      list_valid_i,
    input jet_list_t list_i,

    input logic  sums_valid_i,
    input sums_t sums_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [JET_COUNT_W-1:0] count_o,
    output logic                   mht_pass_o
);

  // LIST CUTS
  // ET, row and place in the list are known with the list, so only the dPhi
  // compare waits for the sums.
  logic  [   N_JETS-1:0] listed;
  logic  [   N_JETS-1:0] listed_q;
  dphi_t                 dphi_low_q;
  dphi_t                 dphi_high_q;
  logic  [MHT_SEL_W-1:0] mht_sel_q;

  always_comb begin
    for (int j = 0; j < N_JETS; j++) begin
      listed[j] = list_i[j].valid && (LEAD_W'(j) < cond_i.lead) && (list_i[j].et >= cond_i.et) &&
          (list_i[j].row >= cond_i.eta_min) && (list_i[j].row <= cond_i.eta_max);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q    <= '0;
      dphi_low_q  <= '0;
      dphi_high_q <= '0;
      mht_sel_q   <= '0;
    end else if (list_valid_i) begin
      listed_q    <= listed;
      dphi_low_q  <= cond_i.dphi_low;
      dphi_high_q <= cond_i.dphi_high;
      mht_sel_q   <= cond_i.mht_sel;
    end
  end

  // DPHI CUT AND COUNT
  logic [N_JETS-1:0] counted;

  always_comb begin
    for (int j = 0; j < N_JETS; j++) begin
      counted[j] = listed_q[j] && (sums_i.dphi_mht[j] >= dphi_low_q) &&
          (sums_i.dphi_mht[j] <= dphi_high_q);
    end
  end

  vy_popcount #(
      .WIDTH  (N_JETS),
      .COUNT_W(JET_COUNT_W)
  ) u_count (
      .bits_i (counted),
      .count_o(count_o)
  );

  assign mht_pass_o = sums_i.mht_pass[mht_sel_q];

  // ASSERTIONS
  `VY_ASSERT(a_list_spacing, list_valid_i |=> !list_valid_i [* LAT_PAIR - 1])
  `VY_ASSERT(a_count_max, sums_valid_i |-> count_o <= JET_COUNT_W'(N_JETS))
  for (genvar j = 0; j < N_JETS; j++) begin : g_dphi_assert
    `VY_ASSERT(a_dphi_max, sums_valid_i |-> sums_i.dphi_mht[j] <= DPHI_W'(DPHI_MAX))
  end
  `VY_ASSERT_KNOWN(a_count_known, sums_valid_i ? {count_o, mht_pass_o} : '0)

endmodule
