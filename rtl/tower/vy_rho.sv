// Event-level pile-up density RHO from the raw rows as the aligner stores them.
`include "vy_assert.svh"

module vy_rho
  import vy_pkg::*;
(
    input  logic                clk_i,
    // The assertion macros sample the reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  rho_settings_t [1:0] settings_i,     // both banks, the event tag picks one
    input  store_write_t        store_write_i,
    // Only valid, first and the tag of the release are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_ctl_t            row_ctl_i,      // first row carries the event tag and bank
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_stats_t         link_stats_i,   // verdicts, valid with the row 0 release
    output rho_t                rho_o           // one clock at PHASE_RHO
);

  localparam int unsigned RHO_LATENCY = PHASE_RHO - PHASE_RELEASE;  // 7
  localparam int unsigned SUM_LATENCY = 4;  // of vy_rho_sum
  localparam int unsigned RECIP_PARTS = 3;
  localparam int unsigned RECIP_PART_W = RHO_RECIP_W / RECIP_PARTS;
  localparam int unsigned PART_W = RHO_SUM_W + RECIP_PART_W;
  localparam int unsigned PRODUCT_W = RHO_SUM_W + RHO_RECIP_W;
  localparam int unsigned RECIP_ENTRIES = 1 << RHO_GOOD_W;
  localparam int unsigned RHO_MAX = (RHO_THRESHOLDS - 1) << RHO_FRAC_W;

  typedef logic [RHO_RECIP_W-1:0] recip_t;
  typedef logic [RHO_GOOD_W-1:0] good_count_t;
  typedef logic [RHO_SUM_W-1:0] sum_t;
  typedef logic [PART_W-1:0] part_t;

  // Entries above N_LANES are never read and stay zero.
  function automatic recip_t [RECIP_ENTRIES-1:0] recip_table();
    recip_t [RECIP_ENTRIES-1:0] table_value;
    table_value = '0;
    for (int unsigned g = 0; g <= N_LANES; g++) table_value[g] = rho_recip(g);
    return table_value;
  endfunction

  localparam recip_t [RECIP_ENTRIES-1:0] RECIP = recip_table();

  // TOWER ET
  logic [N_LANES-1:0][TOWERS_PER_LANE-1:0][TOWER_ET_W-1:0] et;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k < TOWERS_PER_LANE; k++) begin
        tower_t word;
        word = store_write_i.towers[TOWERS_PER_LANE*l+k];
        if (^word) begin
          et[l][k] = '0;
        end else if (word.sat) begin
          et[l][k] = TOWER_ET_FULL;
        end else begin
          et[l][k] = word.et;
        end
      end
    end
  end

  // RELEASE CAPTURE
  logic release_start;
  logic [N_LANES-1:0] good;
  logic start_q;
  event_tag_t tag_q;
  logic [N_LANES-1:0] good_q;
  logic [RHO_CAP_W-1:0] cap_q;

  assign release_start = row_ctl_i.valid && row_ctl_i.first;

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      good[l] = link_stats_i.verdict[l] == VERDICT_GOOD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= release_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_start) begin
      tag_q  <= row_ctl_i.tag;
      good_q <= good;
      cap_q  <= settings_i[row_ctl_i.tag.bank].rho_cap;
    end
  end

  // COUNTS AND CAPPED SUM
  logic sum_valid;
  sum_t sum;

  vy_rho_sum u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(store_write_i.valid),
      .row_i      (store_write_i.row),
      .et_i       (et),
      .start_i    (start_q),
      .good_i     (good_q),
      .cap_i      (cap_q),
      .sum_valid_o(sum_valid),
      .sum_o      (sum)
  );

  // GOOD LANES AND RECIPROCAL
  good_count_t good_count;
  logic count_valid_q;
  good_count_t good_count_q;
  recip_t recip_q;

  vy_popcount #(
      .WIDTH  (N_LANES),
      .COUNT_W(RHO_GOOD_W)
  ) u_good (
      .bits_i (good_q),
      .count_o(good_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= start_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      good_count_q <= good_count;
    end
    if (count_valid_q) begin
      recip_q <= RECIP[good_count_q];
    end
  end

  // RECIPROCAL PRODUCT
  // The 16x30 product is split into three 16x10 partial products, added in
  // the next clock.
  logic part_valid_q;
  part_t [RECIP_PARTS-1:0] part_q;
  logic rho_valid_q;
  rho_value_t rho_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;  // bits below RHO_RECIP_SHIFT are the dropped fraction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (sum_valid) begin
      for (int k = 0; k < RECIP_PARTS; k++) begin
        part_q[k] <= PART_W'(sum) * PART_W'(recip_q[k*RECIP_PART_W+:RECIP_PART_W]);
      end
    end
  end

  always_comb begin
    product = '0;
    for (int k = 0; k < RECIP_PARTS; k++) begin
      product = product + (PRODUCT_W'(part_q[k]) << (k * RECIP_PART_W));
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      rho_q <= product[RHO_RECIP_SHIFT+:RHO_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      rho_valid_q  <= 1'b0;
    end else begin
      part_valid_q <= sum_valid;
      rho_valid_q  <= part_valid_q;
    end
  end

  // The tag and the lane count are held from the capture to the next one.
  assign rho_o.valid = rho_valid_q;
  assign rho_o.tag   = tag_q;
  assign rho_o.rho   = rho_q;
  assign rho_o.good  = good_count_q;

  // ASSERTIONS
  logic store_row_later;
  row_t store_row_before;

  assign store_row_later  = store_write_i.valid && store_write_i.row != '0;
  assign store_row_before = store_write_i.row - 1'b1;

  `VY_ASSERT_INIT(a_latency_budget, 1 + SUM_LATENCY + 2 == RHO_LATENCY)
  `VY_ASSERT_INIT(a_recip_ends, RECIP[1] == 30'd613566757 && RECIP[N_LANES] == 30'd17043522)
  `VY_ASSERT_INIT(a_recip_split, RECIP_PARTS * RECIP_PART_W == RHO_RECIP_W)
  `VY_ASSERT_INIT(a_rows_before_release, PHASE_ROW0_DUE + ROW_CENTRAL_LAST + 1 < PHASE_RELEASE)
  `VY_ASSERT_INIT(a_next_row0_after_rho,
                  PHASE_RELEASE + 1 + SUM_LATENCY < EVENT_CLKS + PHASE_ROW0_DUE + 1)

  `VY_ASSERT(a_stats_with_release, link_stats_i.valid == release_start)
  `VY_ASSERT(a_rho_at_phase, release_start |-> ##RHO_LATENCY rho_o.valid)
  `VY_ASSERT(a_rho_after_release, rho_o.valid |-> $past(release_start, RHO_LATENCY))
  `VY_ASSERT(a_rho_tag, rho_o.valid |-> rho_o.tag == $past(row_ctl_i.tag, RHO_LATENCY))
  `VY_ASSERT(a_sum_latency, start_q |-> ##SUM_LATENCY sum_valid)
  `VY_ASSERT(a_store_rows_back_to_back, store_row_later |-> $past(store_write_i.valid))
  `VY_ASSERT(a_store_rows_in_order, store_row_later |-> $past(store_write_i.row)
                                    == store_row_before)
  `VY_ASSERT(a_no_row_before_sum, release_start |-> !store_write_i.valid [* (2 + SUM_LATENCY)])
  `VY_ASSERT(a_good_count_in_range, count_valid_q |-> 32'(good_count_q) <= N_LANES)
  `VY_ASSERT(a_product_fits, part_valid_q |-> product[PRODUCT_W-1:RHO_RECIP_SHIFT+RHO_W] == '0)
  `VY_ASSERT(a_rho_bound, rho_o.valid |-> 32'(rho_o.rho) <= RHO_MAX)
  `VY_ASSERT(a_rho_zero_without_lanes, rho_o.valid && rho_o.good == '0 |-> rho_o.rho == '0)
  `VY_ASSERT_KNOWN(a_valid_known, rho_o.valid)
  `VY_COVER(c_rho_no_good_lane, rho_o.valid && rho_o.good == '0)
  `VY_COVER(c_rho_all_good, rho_o.valid && 32'(rho_o.good) == N_LANES)
  `VY_COVER(c_rho_nonzero, rho_o.valid && rho_o.rho != '0)

endmodule
