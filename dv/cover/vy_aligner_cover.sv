// Cover points of the aligner.
`include "vy_assert.svh"

module vy_aligner_cover
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input rx_to_align_t [N_LANES-1:0] rx_i,
    input logic         [N_LANES-1:0] lane_enable_i,
    input logic         [ SLOT_W-1:0] slot_i,
    input logic                       locked_o,
    input link_stats_t                link_stats_o
);

  // VERDICT KINDS
  logic [VERDICT_OVERFLOW:0] kind_seen;
  logic                      late_seen;

  always_comb begin
    kind_seen = '0;
    late_seen = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k <= VERDICT_OVERFLOW; k++) begin
        if (link_stats_o.verdict[l] == VERDICT_CODE_W'(k)) kind_seen[k] = 1'b1;
      end
      if (link_stats_o.verdict[l] == VERDICT_LATE) late_seen = 1'b1;
    end
  end

  `VY_COVER(c_verdict_good, link_stats_o.valid && kind_seen[VERDICT_GOOD])
  `VY_COVER(c_verdict_disabled, link_stats_o.valid && kind_seen[VERDICT_DISABLED])
  `VY_COVER(c_verdict_length, link_stats_o.valid && kind_seen[VERDICT_LENGTH])
  `VY_COVER(c_verdict_header, link_stats_o.valid && kind_seen[VERDICT_HEADER])
  `VY_COVER(c_verdict_crc, link_stats_o.valid && kind_seen[VERDICT_CRC])
  `VY_COVER(c_verdict_overflow, link_stats_o.valid && kind_seen[VERDICT_OVERFLOW])
  `VY_COVER(c_verdict_late, link_stats_o.valid && late_seen)

  // WRONG CROSSING ID IN A RUN
  // A header verdict whose header had a good marker, lane number and slot
  // can only come from the crossing ID.
  logic [N_LANES-1:0] fields_ok_q;
  logic [N_LANES-1:0] good_before_q;
  logic [N_LANES-1:0] bcid_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_ok_q   <= '0;
      good_before_q <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        if (rx_i[l].header) fields_ok_q[l] <= rx_i[l].header_ok && rx_i[l].slot == slot_i;
        if (link_stats_o.valid) good_before_q[l] <= link_stats_o.verdict[l] == VERDICT_GOOD;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      bcid_only[l] = link_stats_o.verdict[l] == VERDICT_HEADER && fields_ok_q[l] && good_before_q[l];
    end
  end

  `VY_COVER(c_wrong_bcid_mid_run, link_stats_o.valid && locked_o && bcid_only != '0)

  // LOCK WITHOUT LANES
  `VY_COVER(c_lock_no_lane, !$past(locked_o) && locked_o && lane_enable_i == '0)

endmodule

bind vy_aligner vy_aligner_cover u_cover (.*);
