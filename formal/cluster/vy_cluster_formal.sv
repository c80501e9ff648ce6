// Proof harness for the row indices carried by the candidate unit.
module vy_cluster_formal
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input cluster_settings_t [1:0]              settings_i,
    input row_ctl_t                             row_ctl_i,
    input ctower_row_t                          row_towers_i,
    input row_ctl_t                             wsum_ctl_i,
    input logic              [N_PHI-1:0][WIN_SUM_W-1:0] wsum_i,
    input tbl_req_t                             iso_req_i
);

  tbl_rsp_t  iso_rsp;
  row_ctl_t  row_ctl;
  clus_row_t eg_slots;
  clus_row_t tau_slots;

  vy_cluster u_cluster (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .settings_i  (settings_i),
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
  // A valid row of the conditioned stream is one of the 56 eta rows.
  always_comb begin
    assume (rst_ni == !first_q);
    if (row_ctl_i.valid) assume (32'(row_ctl_i.row) < N_ROWS);
  end

  // PROPERTIES
  // Every valid row held in the row control delay line is an eta row, so the
  // range guard of the eta-bin lookup decides only for rows that are not
  // valid, whose bin the isolation tables never read.
  always_comb begin
    if (!first_q) begin
      for (int k = 1; k <= LAT_CLUSTER; k++) begin
        if (u_cluster.ctl_q[k].valid) assert (32'(u_cluster.ctl_q[k].row) < N_ROWS);
      end
    end
  end

endmodule
