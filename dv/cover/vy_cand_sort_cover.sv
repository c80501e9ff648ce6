// Cover points of the candidate sorter.
`include "vy_assert.svh"

module vy_cand_sort_cover
  import vy_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input row_ctl_t                      row_ctl_i,
    input clus_row_t                     slots_i,
    input logic                          list_valid_o,
    input clus_list_t                    list_o,
    input logic       [CLUS_FOUND_W-1:0] found_o
);

  // Candidates of the event so far, without the saturation of the unit.
  localparam int unsigned EVENT_COUNT_W = $clog2(N_ROWS * N_CLUS_SLOTS + 1);

  logic [EVENT_COUNT_W-1:0] event_count_q;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [ N_CLUS_SLOTS-1:0] slot_valid;

  always_comb begin
    for (int s = 0; s < N_CLUS_SLOTS; s++) begin
      slot_valid[s] = slots_i[s].valid;
    end
    event_count = (row_ctl_i.first ? '0 : event_count_q) + EVENT_COUNT_W'($countones(slot_valid));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_count_q <= '0;
    end else if (row_ctl_i.valid) begin
      event_count_q <= event_count;
    end
  end

  // Neighbouring list entries of equal ET, from two rows or from one.
  logic tie_across_rows;
  logic tie_in_row;

  always_comb begin
    tie_across_rows = 1'b0;
    tie_in_row = 1'b0;
    for (int p = 0; p + 1 < N_CLUS; p++) begin
      if (list_o[p+1].valid && list_o[p].et == list_o[p+1].et) begin
        if (list_o[p].row != list_o[p+1].row) tie_across_rows = 1'b1;
        if (list_o[p].row == list_o[p+1].row) tie_in_row = 1'b1;
      end
    end
  end

  `VY_COVER(c_found_saturated,
            row_ctl_i.valid && row_ctl_i.last && 32'(event_count) > 32'(CLUS_FOUND_MAX))
  `VY_COVER(c_found_max_out, list_valid_o && found_o == CLUS_FOUND_MAX)
  `VY_COVER(c_row_all_slots, row_ctl_i.valid && &slot_valid)
  `VY_COVER(c_more_than_list, list_valid_o && 32'(found_o) > N_CLUS)
  `VY_COVER(c_tie_across_rows, list_valid_o && tie_across_rows)
  `VY_COVER(c_tie_in_row, list_valid_o && tie_in_row)

endmodule

bind vy_cand_sort vy_cand_sort_cover u_cover (.*);
