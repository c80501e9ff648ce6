// Proof harness for the RHO capture of the candidate unit.
module vy_cluster_rho_formal
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input cluster_settings_t [      1:0]                settings_i,
    input rho_t                                         rho_i,
    input row_ctl_t                                     row_ctl_i,
    input ctower_row_t                                  row_towers_i,
    input row_ctl_t                                     wsum_ctl_i,
    input logic              [N_PHI-1:0][WIN_SUM_W-1:0] wsum_i,
    input tbl_req_t                                     iso_req_i
);

  localparam int unsigned HOLD = LAT_WSUM - TAU_READY;
  localparam int unsigned RHO_AFTER_ROW0 = PHASE_RHO - PHASE_COND_ROW0;
  localparam int unsigned READY_STAGE = HOLD + LINE_LAT + 1;  // ready_q and its flags
  // The product that reads RHO is three clocks ahead of the ready registers
  // and four ahead of the slot outputs.
  localparam int unsigned PRODUCT_BACK = 3;
  localparam int unsigned PULSE_AGE = RHO_AFTER_ROW0 + 1;  // row 0 this long ago, RHO taken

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

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // ROW 0 AND RHO HISTORY
  logic row0;
  logic opened_q;  // a row 0 has come since the reset
  logic [LAT_CLUSTER:1] opened_hist_q;  // the same, row of that clock included, k clocks ago
  logic [RHO_AFTER_ROW0:1] row0_hist_q;
  logic captured_q;  // a RHO pulse has come since the reset
  logic [PRODUCT_BACK+1:1] captured_hist_q;
  rho_value_t last_rho_q;

  assign row0 = row_ctl_i.valid && row_ctl_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q        <= 1'b0;
      opened_hist_q   <= '0;
      row0_hist_q     <= '0;
      captured_q      <= 1'b0;
      captured_hist_q <= '0;
      last_rho_q      <= '0;
    end else begin
      opened_q        <= opened_q || row0;
      opened_hist_q   <= {opened_hist_q[LAT_CLUSTER-1:1], opened_q || row0};
      row0_hist_q     <= {row0_hist_q[RHO_AFTER_ROW0-1:1], row0};
      captured_hist_q <= {captured_hist_q[PRODUCT_BACK:1], captured_q};
      if (rho_i.valid) begin
        captured_q <= 1'b1;
        last_rho_q <= rho_i.rho;
      end
    end
  end

  // INPUTS
  // The rows of an event follow its row 0, and its RHO pulses RHO_AFTER_ROW0
  // clocks after that row, as the estimator and the conditioner deliver them
  // in the chip. Every other input is free.
  always_comb begin
    if (!first_q) begin
      if (row_ctl_i.valid && !row_ctl_i.first) begin
        assume (opened_q);
      end
      if (row0_hist_q[RHO_AFTER_ROW0]) begin
        assume (rho_i.valid);
      end
    end
  end

  // A row 0 that came k clocks ago or earlier has had its RHO taken, or its
  // pulse is still to come from the row 0 history.
  function automatic logic pulse_due(input int unsigned k);
    logic due;
    due = 1'b0;
    for (int unsigned j = 1; j <= RHO_AFTER_ROW0; j++) begin
      if (j >= k) begin
        due = due || row0_hist_q[j];
      end
    end
    return due;
  endfunction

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
  // Every slot that leaves valid has its isolation from a term whose product
  // read the RHO register after a pulse since the reset, and the register
  // then holds the last pulse. A slot that leaves invalid is all zero. The
  // reset value of the register therefore never reaches an output.
  always_comb begin
    if (!first_q) begin
      assert (!captured_q || (u_cluster.u_rho.rho_q == last_rho_q));
      assert (!opened_q || captured_q || pulse_due(1));
      for (int unsigned k = 1; k <= LAT_CLUSTER; k++) begin
        assert (!u_cluster.ctl_q[k].valid || opened_hist_q[k]);
        assert (!opened_hist_q[k] || captured_q || pulse_due(k));
      end
      for (int unsigned j = 1; j <= PRODUCT_BACK; j++) begin
        assert (!opened_hist_q[PULSE_AGE+j] || captured_hist_q[j]);
      end
      assert (!u_cluster.u_find.valid1_q || u_cluster.ctl_q[HOLD+1].valid);
      assert ((stage2 == '0) || u_cluster.ctl_q[HOLD+2].valid);
      assert ((stage3 == '0) || u_cluster.ctl_q[HOLD+3].valid);
      assert ((stage4 == '0) || u_cluster.ctl_q[HOLD+4].valid);
      assert ((stage5 == '0) || u_cluster.ctl_q[READY_STAGE].valid);
      assert ((stage5 == '0) || captured_hist_q[PRODUCT_BACK]);
      assert ((slots_out == '0) || captured_hist_q[PRODUCT_BACK+1]);
      for (int s = 0; s < N_CLUS_SLOTS; s++) begin
        assert (eg_slots[s].valid || (eg_slots[s] == '0));
        assert (tau_slots[s].valid || (tau_slots[s] == '0));
      end
    end
  end

  // COVERS
  // A candidate of each kind leaves isolated with a nonzero RHO in the
  // register, and one leaves in the first event after the reset.
  always_comb begin
    if (!first_q && rst_ni) begin
      cover ((eg_slots != '0) && (u_cluster.u_rho.rho_q != '0) && (u_cluster.eg_term != '0));
      cover ((tau_slots != '0) && (u_cluster.u_rho.rho_q != '0));
    end
  end

endmodule
