// Proof harness for the central-row flag of the seed search.
module vy_cluster_central_formal
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input tower_et_t   [1:0] eg_seed_threshold_i,
    input tower_et_t   [1:0] tau_seed_threshold_i,
    input row_ctl_t          row_ctl_i,
    input ctower_row_t       row_towers_i
);

  localparam int unsigned CLOCKS_W = 4;

  function automatic logic central(input row_t row);
    return (row >= row_t'(ROW_CENTRAL_FIRST)) && (row <= row_t'(ROW_CENTRAL_LAST));
  endfunction

  seed_slot_t [N_CLUS_SLOTS-1:0] slots;

  // Rows come in any order, and the find stage is taken on its own with every
  // input free, which covers every row stream of the unit.
  vy_cluster_find u_find (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .eg_seed_threshold_i (eg_seed_threshold_i),
      .tau_seed_threshold_i(tau_seed_threshold_i),
      .row_ctl_i           (row_ctl_i),
      .row_towers_i        (row_towers_i),
      .slots_o             (slots)
  );

  // RESET
  // The reset is asserted in the first clock and free after it.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // CLOCKS SINCE RESET
  // The flag holds its reset value until the first clock edge out of reset,
  // which is when this count leaves 0.
  logic [CLOCKS_W-1:0] clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clocks_q <= '0;
    end else if (clocks_q != '1) begin
      clocks_q <= clocks_q + 1'b1;
    end
  end

  // PROPERTIES
  // Every seed that the flag gates comes from a row taken after the reset,
  // and the flag then tells exactly whether that row is central.
  logic [N_PHI-1:0] seed;

  assign seed = u_find.seed;

  always_comb begin
    if (!first_q && (seed != '0)) begin
      assert (clocks_q != '0);
      assert (u_find.valid1_q);
      assert (u_find.central1_q == central(u_find.row1_q));
    end
  end

  // COVERS
  // A forward seed dropped in the first clock that can hold a seed, and the
  // first central seeds of both kinds after reset reaching the next stage.
  always_comb begin
    if (!first_q && rst_ni) begin
      cover ((seed != '0) && (clocks_q == CLOCKS_W'(1)) && !u_find.central1_q);
      cover ((u_find.eg2_q != '0) && (u_find.row1_q == row_t'(ROW_CENTRAL_FIRST + 1)) &&
             (clocks_q == CLOCKS_W'(ROW_CENTRAL_FIRST + 2)));
      cover ((u_find.tau2_q != '0) && (u_find.eg2_q == '0) &&
             (clocks_q == CLOCKS_W'(ROW_CENTRAL_FIRST + 2)));
    end
  end

endmodule
