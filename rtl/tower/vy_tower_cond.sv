// Tower conditioner: parity, masks, saturation, eta scale and event counts.
`include "vy_assert.svh"

module vy_tower_cond
  import vy_pkg::*;
  import vy_tower_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, no logic does.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input cond_settings_t [1:0] settings_i,

    // Aligned rows
    input row_ctl_t   row_ctl_i,
    input tower_row_t row_towers_i,
    input quality_t   quality_i,

    // Conditioned rows
    output row_ctl_t    row_ctl_o,
    output ctower_row_t row_towers_o,
    output cond_event_t event_o,
    output cond_stats_t stats_o,

    // Tables
    input  tbl_req_t mask_req_i,
    output tbl_rsp_t mask_rsp_o,
    input  tbl_req_t hot_req_i,
    output tbl_rsp_t hot_rsp_o,
    input  logic     hot_clear_i,

    output logic init_done_o
);

  // STAGE 0: LANE AND PARITY
  logic [SCALE_W-1:0] scale0;
  logic [N_PHI-1:0] lane_bad0;
  logic [N_PHI-1:0] parity0;
  logic [N_PHI-1:0] hold0;
  logic [N_PHI-1:0] em0;
  logic [HAD_FRAC_W-1:0] had_frac_max0;
  logic fg_veto0;

  always_comb begin
    scale0 = '0;
    for (int r = 0; r < N_ROWS; r++) begin
      if (row_ctl_i.row == row_t'(r)) begin
        scale0 = settings_i[row_ctl_i.tag.bank].eta_scale[r];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      lane_bad0[p] = quality_i.lanes[p>>LANE_OF_PHI_SHIFT];
      parity0[p]   = !lane_bad0[p] && (^row_towers_i[p]);
      hold0[p]     = lane_bad0[p] || parity0[p];
    end
  end

  // Electromagnetic shape from the raw word
  assign had_frac_max0 = settings_i[row_ctl_i.tag.bank].eg_had_frac_max;
  assign fg_veto0 = settings_i[row_ctl_i.tag.bank].eg_fg_veto;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      em0[p] = (row_towers_i[p].had_frac <= had_frac_max0) &&
          !(row_towers_i[p].fine_grain && fg_veto0);
    end
  end

  row_ctl_t s1_ctl_q;
  logic [N_PHI-1:0][TOWER_ET_W-1:0] s1_et_q;
  logic [N_PHI-1:0] s1_sat_q;
  logic [N_PHI-1:0] s1_zero_q;
  logic [N_PHI-1:0] s1_parity_q;
  logic [N_PHI-1:0] s1_em_q;
  logic [SCALE_W-1:0] s1_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_ctl_q <= '0;
    end else begin
      s1_ctl_q <= row_ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_ctl_i.valid) begin
      for (int p = 0; p < N_PHI; p++) begin
        s1_et_q[p]  <= row_towers_i[p].et;
        s1_sat_q[p] <= row_towers_i[p].sat;
      end
      s1_zero_q   <= hold0;
      s1_parity_q <= parity0;
      s1_em_q     <= em0;
      s1_scale_q  <= scale0;
    end
  end

  // MANUAL MASK
  logic [N_PHI-1:0] manual_mask1;
  logic mask_init_done;
  tbl_req_t mask_req;
  tbl_rsp_t mask_rsp;
  tbl_rsp_t mask_rsp_q;

  // The mask array answers with its read word straight from the array, so
  // the answer is registered here and reaches the port a clock later. The
  // register block still holds the request in the clock of that acknowledge,
  // and the request is kept from the array then to avoid a second access.
  always_comb begin
    mask_req     = mask_req_i;
    mask_req.req = mask_req_i.req && !mask_rsp_q.ack;
  end

  vy_tower_mask u_mask (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(row_ctl_i.valid),
      .row_i      (row_ctl_i.row),
      .mask_o     (manual_mask1),
      .mask_req_i (mask_req),
      .mask_rsp_o (mask_rsp),
      .init_done_o(mask_init_done)
  );

  // HOT-TOWER MONITOR
  logic [N_PHI-1:0] auto_mask1;
  logic [N_PHI-1:0] mask_set3;
  logic [N_PHI-1:0] mask_released3;
  logic hot_init_done;

  vy_hot_tower u_hot_tower (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .settings_i     ({settings_i[1].hot, settings_i[0].hot}),
      .row_valid_i    (row_ctl_i.valid),
      .row_first_i    (row_ctl_i.first),
      .row_i          (row_ctl_i.row),
      .row_bank_i     (row_ctl_i.tag.bank),
      .row_towers_i   (row_towers_i),
      .hold_i         (hold0),
      .hot_clear_i    (hot_clear_i),
      .auto_mask_o    (auto_mask1),
      .mask_set_o     (mask_set3),
      .mask_released_o(mask_released3),
      .hot_req_i      (hot_req_i),
      .hot_rsp_o      (hot_rsp_o),
      .init_done_o    (hot_init_done)
  );

  // TABLE PORT REGISTERS
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_rsp_q  <= '0;
      init_done_q <= 1'b0;
    end else begin
      mask_rsp_q  <= mask_rsp;
      init_done_q <= mask_init_done && hot_init_done;
    end
  end

  assign mask_rsp_o  = mask_rsp_q;
  assign init_done_o = init_done_q;

  // STAGE 1: MASKS, SATURATION AND SCALE PRODUCT
  logic [N_PHI-1:0] zero1;
  logic [N_PHI-1:0] sat1;
  logic [N_PHI-1:0] em1;
  logic [N_PHI-1:0][PRODUCT_W-1:0] product1;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      zero1[p]    = s1_zero_q[p] || manual_mask1[p] || auto_mask1[p];
      sat1[p]     = !zero1[p] && (s1_sat_q[p] || (s1_et_q[p] == TOWER_ET_FULL));
      em1[p]      = !zero1[p] && s1_em_q[p];
      product1[p] = PRODUCT_W'(s1_et_q[p]) * PRODUCT_W'(s1_scale_q);
    end
  end

  row_ctl_t s2_ctl_q;
  logic [N_PHI-1:0] s2_zero_q;
  logic [N_PHI-1:0] s2_sat_q;
  logic [N_PHI-1:0] s2_em_q;
  logic [N_PHI-1:0][PRODUCT_W-1:0] s2_product_q;
  logic [N_PHI-1:0] s2_parity_q;
  logic s2_auto_masked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ctl_q         <= '0;
      s2_auto_masked_q <= 1'b0;
    end else begin
      s2_ctl_q <= s1_ctl_q;
      if (s1_ctl_q.valid) begin
        s2_auto_masked_q <= |auto_mask1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_ctl_q.valid) begin
      s2_zero_q    <= zero1;
      s2_sat_q     <= sat1;
      s2_em_q      <= em1;
      s2_product_q <= product1;
      s2_parity_q  <= s1_parity_q;
    end
  end

  // STAGE 2: CLAMP AND ZERO SUPPRESSION
  tower_et_t zs_threshold2;
  ctower_row_t towers2;
  logic [N_PHI-1:0] above_zs2;

  assign zs_threshold2 = settings_i[s2_ctl_q.tag.bank].zs_threshold;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      logic [PRODUCT_W-SCALE_FRAC_W-1:0] scaled;
      scaled = s2_product_q[p][PRODUCT_W-1:SCALE_FRAC_W];
      towers2[p].sat = s2_sat_q[p];
      towers2[p].em = s2_em_q[p];
      if (s2_zero_q[p]) begin
        towers2[p].et = '0;
      end else if (s2_sat_q[p]) begin
        towers2[p].et = TOWER_ET_FULL;
      end else if (scaled > (PRODUCT_W - SCALE_FRAC_W)'(TOWER_ET_CLAMP)) begin
        towers2[p].et = TOWER_ET_CLAMP;
      end else begin
        towers2[p].et = scaled[TOWER_ET_W-1:0];
      end
      above_zs2[p] = towers2[p].et > zs_threshold2;
    end
  end

  row_ctl_t s3_ctl_q;
  ctower_row_t s3_towers_q;
  logic [N_PHI-1:0] s3_above_zs_q;
  logic [N_PHI-1:0] s3_parity_q;
  logic s3_auto_masked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ctl_q         <= '0;
      s3_auto_masked_q <= 1'b0;
    end else begin
      s3_ctl_q <= s2_ctl_q;
      if (s2_ctl_q.valid) begin
        s3_auto_masked_q <= s2_auto_masked_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_ctl_q.valid) begin
      s3_towers_q   <= towers2;
      s3_above_zs_q <= above_zs2;
      s3_parity_q   <= s2_parity_q;
    end
  end

  assign row_ctl_o = s3_ctl_q;
  assign row_towers_o = s3_towers_q;

  // STAGE 3: EVENT COUNTS
  logic [N_PHI-1:0] sat3;
  logic [ZS_COUNT_W-1:0] zs_sum;
  logic [ZS_COUNT_W-1:0] parity_sum;
  logic [ZS_COUNT_W-1:0] sat_sum;
  logic [ZS_COUNT_W-1:0] set_sum;
  logic [ZS_COUNT_W-1:0] released_sum;
  logic auto_masked_any;
  logic [ZS_COUNT_W-1:0] zs_acc_q;
  logic [ZS_COUNT_W-1:0] parity_acc_q;
  logic [ZS_COUNT_W-1:0] sat_acc_q;
  logic [ZS_COUNT_W-1:0] set_acc_q;
  logic [ZS_COUNT_W-1:0] released_acc_q;
  logic auto_masked_acc_q;
  quality_t quality_q;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      sat3[p] = s3_towers_q[p].sat;
    end
  end

  // Row counts
  localparam int unsigned COUNT_ZS = 0;
  localparam int unsigned COUNT_PARITY = 1;
  localparam int unsigned COUNT_SAT = 2;
  localparam int unsigned COUNT_SET = 3;
  localparam int unsigned COUNT_RELEASED = 4;
  localparam int unsigned N_ROW_COUNTS = 5;

  logic [N_ROW_COUNTS-1:0][N_PHI-1:0] count_bits;
  logic [N_ROW_COUNTS-1:0][ROW_COUNT_W-1:0] row_count;

  assign count_bits[COUNT_ZS] = s3_above_zs_q;
  assign count_bits[COUNT_PARITY] = s3_parity_q;
  assign count_bits[COUNT_SAT] = sat3;
  assign count_bits[COUNT_SET] = mask_set3;
  assign count_bits[COUNT_RELEASED] = mask_released3;

  for (genvar c = 0; c < N_ROW_COUNTS; c++) begin : g_row_count
    vy_popcount #(
        .WIDTH  (N_PHI),
        .COUNT_W(ROW_COUNT_W)
    ) u_count (
        .bits_i (count_bits[c]),
        .count_o(row_count[c])
    );
  end

  // Every sum restarts at row 0 of an event.
  always_comb begin
    zs_sum          = ZS_COUNT_W'(row_count[COUNT_ZS]);
    parity_sum      = ZS_COUNT_W'(row_count[COUNT_PARITY]);
    sat_sum         = ZS_COUNT_W'(row_count[COUNT_SAT]);
    set_sum         = ZS_COUNT_W'(row_count[COUNT_SET]);
    released_sum    = ZS_COUNT_W'(row_count[COUNT_RELEASED]);
    auto_masked_any = s3_auto_masked_q;
    if (!s3_ctl_q.first) begin
      zs_sum          = zs_sum + zs_acc_q;
      parity_sum      = parity_sum + parity_acc_q;
      sat_sum         = sat_sum + sat_acc_q;
      set_sum         = set_sum + set_acc_q;
      released_sum    = released_sum + released_acc_q;
      auto_masked_any = auto_masked_any || auto_masked_acc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zs_acc_q          <= '0;
      parity_acc_q      <= '0;
      sat_acc_q         <= '0;
      set_acc_q         <= '0;
      released_acc_q    <= '0;
      auto_masked_acc_q <= 1'b0;
      quality_q         <= '0;
    end else begin
      if (s3_ctl_q.valid) begin
        zs_acc_q          <= zs_sum;
        parity_acc_q      <= parity_sum;
        sat_acc_q         <= sat_sum;
        set_acc_q         <= set_sum;
        released_acc_q    <= released_sum;
        auto_masked_acc_q <= auto_masked_any;
      end
      if (row_ctl_i.valid) begin
        quality_q <= quality_i;
      end
    end
  end

  // EVENT RESULT
  cond_event_t event_q;
  cond_stats_t stats_q;
  logic event_done;
  logic [QFLAG_W-1:0] tower_flags;

  assign event_done = s3_ctl_q.valid && s3_ctl_q.last;

  always_comb begin
    tower_flags                 = '0;
    tower_flags[QF_PARITY]      = parity_sum != '0;
    tower_flags[QF_SATURATED]   = sat_sum != '0;
    tower_flags[QF_AUTO_MASKED] = auto_masked_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      stats_q <= '0;
    end else begin
      event_q.valid <= event_done;
      stats_q.valid <= event_done;
      if (event_done) begin
        event_q.tag            <= s3_ctl_q.tag;
        event_q.quality.lanes  <= quality_q.lanes;
        event_q.quality.flags  <= quality_q.flags | tower_flags;
        event_q.zs_count       <= zs_sum;
        stats_q.parity_errors  <= parity_sum;
        stats_q.saturated      <= sat_sum;
        stats_q.masks_set      <= set_sum;
        stats_q.masks_released <= released_sum;
      end
    end
  end

  assign event_o = event_q;
  assign stats_o = stats_q;

  // ASSERTIONS
  row_t next_row_q;
  localparam int unsigned SETTLE_W = $clog2(LAT_COND + 1);
  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i) begin
    next_row_q <= row_ctl_i.row + 1'b1;
  end

  // Rows that entered before or during a reset are lost, so the latency check
  // waits until the pipeline holds only rows taken after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q == SETTLE_W'(LAT_COND);

  `VY_ASSERT_INIT(a_counts_hold_event, N_TOWERS < (1 << ZS_COUNT_W))
  `VY_ASSERT(a_valid_latency, settled |-> row_ctl_o.valid == $past(row_ctl_i.valid, LAT_COND))
  `VY_ASSERT(a_ctl_latency, row_ctl_o.valid |-> row_ctl_o == $past(row_ctl_i, LAT_COND))
  `VY_ASSERT_KNOWN(a_valid_known, row_ctl_o.valid)
  `VY_ASSERT(a_ctl_known, row_ctl_o.valid |-> !$isunknown(row_ctl_o))
  `VY_ASSERT(a_towers_known, row_ctl_o.valid |-> !$isunknown(row_towers_o))
  `VY_ASSERT(a_em_clear_when_zeroed, s2_ctl_q.valid |-> (s2_em_q & s2_zero_q) == '0)
  `VY_ASSERT(a_rows_in_order,
             row_ctl_i.valid && !row_ctl_i.last |=> row_ctl_i.valid && row_ctl_i.row == next_row_q)
  `VY_ASSERT(a_first_is_row_0, row_ctl_i.valid |-> row_ctl_i.first == (row_ctl_i.row == '0))
  `VY_ASSERT(a_last_is_last_row,
             row_ctl_i.valid |-> row_ctl_i.last == (row_ctl_i.row == row_t'(N_ROWS - 1)))
  `VY_ASSERT(a_quality_stable, row_ctl_i.valid && !row_ctl_i.first |-> $stable(quality_i))
  `VY_ASSERT(a_link_flags_only, row_ctl_i.valid |-> quality_i.flags[QFLAG_W-1:QF_PARITY] == '0)
  `VY_ASSERT(a_event_held, !event_o.valid |-> $stable(event_o.tag) && $stable(event_o.quality)
                           && $stable(event_o.zs_count))
  `VY_ASSERT(a_stats_with_event, stats_o.valid == event_o.valid)
  `VY_ASSERT(a_mask_ack_pulse, mask_rsp_o.ack |=> !mask_rsp_o.ack)
  `VY_ASSERT(a_mask_ack_on_request, mask_rsp_o.ack |-> mask_req_i.req)
  `VY_ASSERT(a_mask_one_access, mask_rsp_o.ack |-> !mask_req.req)
  `VY_ASSERT(a_table_after_init, mask_req_i.req || hot_req_i.req |-> init_done_o)
  `VY_ASSERT(a_zs_in_range, event_o.valid |-> 32'(event_o.zs_count) <= N_TOWERS)

endmodule
