// Harness of the 36 link receivers and the aligner, connected as in the top level.
`include "vy_assert.svh"

module vy_aligner_tb
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lanes
    input  logic [N_LANES-1:0]             lane_tvalid_i,
    output logic [N_LANES-1:0]             lane_tready_o,
    input  logic [N_LANES-1:0][WORD_W-1:0] lane_tdata_i,
    input  logic [N_LANES-1:0]             lane_tlast_i,

    // Control
    input logic                run_i,
    input logic                resync_i,
    input logic  [N_LANES-1:0] lane_enable_i,
    input logic  [ SLOT_W-1:0] slot_i,
    input bcid_t               orbit_i,
    input logic                init_done_i,
    input logic                active_bank_i,

    // Results
    output logic        locked_o,
    output logic        searching_o,
    output row_ctl_t    row_ctl_o,
    output tower_row_t  row_towers_o,
    output quality_t    quality_o,
    output link_stats_t link_stats_o
);

  rx_to_align_t [N_LANES-1:0] rx_to_align;
  align_to_rx_t [N_LANES-1:0] align_to_rx;

  // RECEIVERS
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    vy_link_rx #(
        .LANE(lane)
    ) u_link_rx (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .s_tvalid_i(lane_tvalid_i[lane]),
        .s_tready_o(lane_tready_o[lane]),
        .s_tdata_i (lane_tdata_i[lane]),
        .s_tlast_i (lane_tlast_i[lane]),
        .align_i   (align_to_rx[lane]),
        .rx_o      (rx_to_align[lane])
    );
  end

  // ALIGNER
  vy_aligner u_aligner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_i         (rx_to_align),
      .rx_o         (align_to_rx),
      .run_i        (run_i),
      .resync_i     (resync_i),
      .lane_enable_i(lane_enable_i),
      .slot_i       (slot_i),
      .orbit_i      (orbit_i),
      .init_done_i  (init_done_i),
      .active_bank_i(active_bank_i),
      .locked_o     (locked_o),
      .searching_o  (searching_o),
      .row_ctl_o    (row_ctl_o),
      .row_towers_o (row_towers_o),
      .quality_o    (quality_o),
      .link_stats_o (link_stats_o)
  );

  // PORT RULES
  logic [$clog2(N_ROWS+1)-1:0] rows_left_q;  // rows still due in the current release

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_left_q <= '0;
    end else if (row_ctl_o.valid && row_ctl_o.first) begin
      rows_left_q <= ($bits(rows_left_q))'(N_ROWS - 1);
    end else if (row_ctl_o.valid && rows_left_q != '0) begin
      rows_left_q <= rows_left_q - 1'b1;
    end
  end

  `VY_ASSERT(a_lanes_ready, $past(rst_ni) |-> lane_tready_o == '1)
  `VY_ASSERT(a_quiet_in_reset, !rst_ni |-> lane_tready_o == '0 && !row_ctl_o.valid, clk_i, 1'b1)
  `VY_ASSERT(a_no_stats_in_reset, !rst_ni |-> !link_stats_o.valid, clk_i, 1'b1)
  `VY_ASSERT(a_release_back_to_back, rows_left_q != '0 |-> row_ctl_o.valid && !row_ctl_o.first)
  `VY_ASSERT(a_release_row_number,
             rows_left_q != '0 |-> row_ctl_o.row == row_t'(N_ROWS - rows_left_q))
  `VY_ASSERT(a_release_starts_at_row0, row_ctl_o.valid && rows_left_q == '0 |-> row_ctl_o.first)
  `VY_ASSERT(a_first_is_row0, row_ctl_o.valid && row_ctl_o.first |-> row_ctl_o.row == '0)
  `VY_ASSERT(a_tag_steady, row_ctl_o.valid && !row_ctl_o.last |=> $stable(row_ctl_o.tag))
  `VY_ASSERT(a_stats_pulse, link_stats_o.valid |=> !link_stats_o.valid)
  `VY_ASSERT_KNOWN(a_ctl_known, row_ctl_o)

endmodule
