// Proof harness for the list cuts held by a jet-MHT condition of the menu.
module vy_menu_jet_mht_formal
  import vy_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input jet_mht_cond_cfg_t cond_i,
    input logic              list_valid_i,
    input jet_list_t         list_i,
    input logic              sums_valid_i,
    input sums_t             sums_i
);

  logic [JET_COUNT_W-1:0] count;
  logic                   mht_pass;

  // The condition is taken on its own with every input free, which covers
  // every list and sums stream the menu can give it.
  vy_menu_jet_mht u_cond (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cond_i      (cond_i),
      .list_valid_i(list_valid_i),
      .list_i      (list_i),
      .sums_valid_i(sums_valid_i),
      .sums_i      (sums_i),
      .count_o     (count),
      .mht_pass_o  (mht_pass)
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

  // LAST LIST
  // The list cuts and the dPhi range of the last list taken are kept here
  // without a reset, beside a flag that tells whether a list was taken since
  // the last reset.
  logic               loaded_q;
  logic  [N_JETS-1:0] listed_q;
  dphi_t              dphi_low_q;
  dphi_t              dphi_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (list_valid_i) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && list_valid_i) begin
      for (int j = 0; j < N_JETS; j++) begin
        listed_q[j] <= list_i[j].valid && (32'(j) < 32'(cond_i.lead)) &&
            (list_i[j].et >= cond_i.et) && (list_i[j].row >= cond_i.eta_min) &&
            (list_i[j].row <= cond_i.eta_max);
      end
      dphi_low_q  <= cond_i.dphi_low;
      dphi_high_q <= cond_i.dphi_high;
    end
  end

  // REFERENCE COUNT
  logic [JET_COUNT_W-1:0] count_expected;

  always_comb begin
    count_expected = '0;
    if (loaded_q) begin
      for (int j = 0; j < N_JETS; j++) begin
        if (listed_q[j] && (sums_i.dphi_mht[j] >= dphi_low_q) &&
            (sums_i.dphi_mht[j] <= dphi_high_q)) begin
          count_expected = count_expected + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  // No jet is listed before a list has been taken since the last reset, and
  // from that list on the dPhi bounds are those it was taken with. The count
  // then follows from the last list and the sums alone, so the reset value
  // of the upper bound never reaches it.
  always_comb begin
    if (!first_q) begin
      assert (loaded_q || (u_cond.listed_q == '0));
      if (loaded_q) begin
        assert (u_cond.listed_q == listed_q);
        assert (u_cond.dphi_low_q == dphi_low_q);
        assert (u_cond.dphi_high_q == dphi_high_q);
      end
      assert (count == count_expected);
    end
  end

  // COVERS
  // Every jet counted below the widest bound, a jet cut by the upper bound
  // alone, and a count in the first clock after a list taken in the first
  // clock out of reset.
  logic              fresh_q;
  logic              after_fresh_list_q;
  logic [N_JETS-1:0] high_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q            <= 1'b1;
      after_fresh_list_q <= 1'b0;
    end else begin
      fresh_q            <= 1'b0;
      after_fresh_list_q <= fresh_q && list_valid_i;
    end
  end

  always_comb begin
    for (int j = 0; j < N_JETS; j++) begin
      high_cut[j] = listed_q[j] && (sums_i.dphi_mht[j] >= dphi_low_q) &&
          (sums_i.dphi_mht[j] > dphi_high_q);
    end
  end

  always_comb begin
    if (!first_q && rst_ni) begin
      cover (count == JET_COUNT_W'(N_JETS) && (dphi_high_q < dphi_t'(DPHI_MAX)));
      cover (loaded_q && (high_cut != '0) && (count != '0));
      cover (after_fresh_list_q && (count != '0));
    end
  end

endmodule
