// Proof harness for the rows of the candidates of the candidate unit.
module vy_cluster_formal
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input cluster_settings_t [1:0]                      settings_i,
    input rho_t                                         rho_i,
    input row_ctl_t                                     row_ctl_i,
    input ctower_row_t                                  row_towers_i,
    input row_ctl_t                                     wsum_ctl_i,
    input logic              [N_PHI-1:0][WIN_SUM_W-1:0] wsum_i,
    input tbl_req_t                                     iso_req_i
);

  // Rows wait this long before the search, as in the unit.
  localparam int unsigned HOLD = LAT_WSUM - TAU_READY;

  function automatic logic central(input row_t row);
    return (row >= row_t'(ROW_CENTRAL_FIRST)) && (row <= row_t'(ROW_CENTRAL_LAST));
  endfunction

  tbl_rsp_t  iso_rsp;
  row_ctl_t  row_ctl;
  clus_row_t eg_slots;
  clus_row_t tau_slots;

  vy_cluster u_cluster (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .settings_i  (settings_i),
      .rho_i       (rho_i),
      .row_ctl_i   (row_ctl_i),
      .row_towers_i(row_towers_i),
      .wsum_ctl_i  (wsum_ctl_i),
      .wsum_i      (wsum_i),
      .iso_req_i   (iso_req_i),
      .iso_rsp_o   (iso_rsp),
      .row_ctl_o   (row_ctl),
      .eg_slots_o  (eg_slots),
      .tau_slots_o (tau_slots)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // INPUTS
  // Every input is free after the reset, row order included.
  always_comb begin
    assume (rst_ni == !first_q);
  end

  // SLOTS BY STAGE
  logic [N_CLUS_SLOTS-1:0] stage2;
  logic [N_CLUS_SLOTS-1:0] stage3;
  logic [N_CLUS_SLOTS-1:0] stage4;
  logic [N_CLUS_SLOTS-1:0] stage5;
  logic [N_CLUS_SLOTS-1:0] slots_out;

  always_comb begin
    for (int s = 0; s < N_CLUS_SLOTS; s++) begin
      stage2[s] = u_cluster.u_find.eg2_q[s] || u_cluster.u_find.tau2_q[s];
      stage3[s] = u_cluster.u_find.eg3_q[s] || u_cluster.u_find.tau3_q[s];
      stage4[s] = u_cluster.u_find.flags4_q[s].eg || u_cluster.u_find.flags4_q[s].tau;
      stage5[s] = u_cluster.ready_flags_q[s].eg || u_cluster.ready_flags_q[s].tau;
      slots_out[s] = eg_slots[s].valid || tau_slots[s].valid;
    end
  end

  // PROPERTIES
  // A valid candidate of either kind leaves only with a valid central row.
  // The stage checks before it follow a seed down the unit, each against
  // the row control tap of its own clock, and make the proof inductive.
  always_comb begin
    if (!first_q) begin
      assert ((slots_out == '0) || (row_ctl.valid && central(row_ctl.row)));

      assert (u_cluster.u_find.central1_q == central(u_cluster.ctl_q[HOLD+1].row));
      assert (!u_cluster.u_find.valid1_q || u_cluster.ctl_q[HOLD+1].valid);
      assert ((stage2 == '0) ||
              (u_cluster.ctl_q[HOLD+2].valid && central(u_cluster.ctl_q[HOLD+2].row)));
      assert ((stage3 == '0) ||
              (u_cluster.ctl_q[HOLD+3].valid && central(u_cluster.ctl_q[HOLD+3].row)));
      assert ((stage4 == '0) ||
              (u_cluster.ctl_q[HOLD+4].valid && central(u_cluster.ctl_q[HOLD+4].row)));
      assert ((stage5 == '0) ||
              (u_cluster.ctl_q[HOLD+5].valid && central(u_cluster.ctl_q[HOLD+5].row)));
    end
  end

  // COVERS
  // Candidates in the first and last central rows, and seeds of both kinds
  // dropped in a forward row on each side.
  logic eg_out;
  logic tau_out;
  logic forward_low;
  logic forward_high;

  assign eg_out = row_ctl.valid && (eg_slots != '0);
  assign tau_out = row_ctl.valid && (tau_slots != '0);
  assign forward_low = u_cluster.ctl_q[HOLD+1].row < row_t'(ROW_CENTRAL_FIRST);
  assign forward_high = u_cluster.ctl_q[HOLD+1].row > row_t'(ROW_CENTRAL_LAST);

  always_comb begin
    if (!first_q && rst_ni) begin
      cover (eg_out && row_ctl.row == row_t'(ROW_CENTRAL_FIRST));
      cover (tau_out && row_ctl.row == row_t'(ROW_CENTRAL_LAST));
      cover ((u_cluster.u_find.eg_seed != '0) && forward_low);
      cover ((u_cluster.u_find.tau_seed != '0) && forward_high);
    end
  end

endmodule
