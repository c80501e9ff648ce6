// Cover points of the calibration.
`include "vy_assert.svh"

module vy_jet_calib_cover
  import vy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input row_ctl_t  row_ctl_i,
    input cand_row_t cands_i,
    input row_ctl_t  row_ctl_o,
    input cjet_row_t jets_o
);

  // Input candidates by row, matched with the output row of the same index.
  cand_row_t [N_ROWS-1:0] cands_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < N_ROWS; r++) cands_q[r] <= '0;
    end else if (row_ctl_i.valid && 32'(row_ctl_i.row) < N_ROWS) begin
      cands_q[row_ctl_i.row] <= cands_i;
    end
  end

  logic clamp_high;
  logic clamp_zero;
  logic bypass;
  cand_t cand;

  always_comb begin
    clamp_high = 1'b0;
    clamp_zero = 1'b0;
    bypass     = 1'b0;
    cand       = '0;
    for (int s = 0; s < N_SLOTS; s++) begin
      cand = (32'(row_ctl_o.row) < N_ROWS) ? cands_q[row_ctl_o.row][s] : '0;
      if (cand.valid && jets_o[s].valid) begin
        if (!cand.sat && jets_o[s].sat && jets_o[s].et == JET_ET_FULL) clamp_high = 1'b1;
        if (cand.et != '0 && jets_o[s].et == '0) clamp_zero = 1'b1;
        if (cand.sat && jets_o[s].sat && jets_o[s].et == JET_ET_FULL) bypass = 1'b1;
      end
    end
  end

  `VY_COVER(c_calib_clamp_high, row_ctl_o.valid && clamp_high)
  `VY_COVER(c_calib_clamp_zero, row_ctl_o.valid && clamp_zero)
  `VY_COVER(c_calib_saturated_bypass, row_ctl_o.valid && bypass)

endmodule

bind vy_jet_calib vy_jet_calib_cover u_cover (.*);
