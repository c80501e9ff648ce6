// Aligner under proof, fed by rx and answering on align, reset in the first clock.

  vy_aligner u_aligner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_i         (rx),
      .rx_o         (align),
      .run_i        (run_i),
      .resync_i     (resync_i),
      .lane_enable_i(lane_enable_i),
      .slot_i       (slot_i),
      .orbit_i      (orbit_i),
      .init_done_i  (init_done_i),
      .active_bank_i(active_bank_i),
      .locked_o     (locked),
      .searching_o  (searching),
      .row_ctl_o    (row_ctl),
      .row_towers_o (row_towers),
      .quality_o    (quality),
      .link_stats_o (link_stats)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end
