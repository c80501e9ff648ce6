// Proof harness for the slot-pair compares of the candidate sorter's row sort.
module vy_cand_sort_formal
  import vy_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input row_ctl_t  row_ctl_i,
    input clus_row_t slots_i
);

  localparam int unsigned N_SLOT_PAIRS = N_CLUS_SLOTS * (N_CLUS_SLOTS - 1) / 2;
  localparam int unsigned KEY_W = 1 + CLUS_ET_W + PHI_W;

  typedef logic [KEY_W-1:0] key_t;

  logic                          list_valid;
  event_tag_t                    list_tag;
  clus_list_t                    list;
  logic       [CLUS_FOUND_W-1:0] found;

  vy_cand_sort u_sort (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_ctl_i   (row_ctl_i),
      .slots_i     (slots_i),
      .list_valid_o(list_valid),
      .list_tag_o  (list_tag),
      .list_o      (list),
      .found_o     (found)
  );

  // Higher ET first, then lower phi, and an empty slot below every full one
  function automatic key_t slot_key(input logic valid, input clus_slot_t slot);
    return valid ? {1'b1, slot.et, ~slot.phi} : '0;
  endfunction

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // REFERENCE COMPARES
  // Bits are numbered in the order of the pairs (0,1), (0,2) .. (34,35) by a
  // running count rather than by the row sort's index formula.
  clus_slot_t [N_CLUS_SLOTS-1:0] slots0;
  logic [N_SLOT_PAIRS-1:0] high_wins;

  always_comb begin
    int unsigned bit_index;
    for (int s = 0; s < N_CLUS_SLOTS; s++) begin
      slots0[s] = {u_sort.u_sort_row.valid0_q[s], u_sort.u_sort_row.slots0_q[s]};
    end
    bit_index = 0;
    high_wins = '0;
    for (int low = 0; low < N_CLUS_SLOTS; low++) begin
      for (int high = low + 1; high < N_CLUS_SLOTS; high++) begin
        high_wins[bit_index] = slot_key(slots0[high].valid, slots0[high]) >
            slot_key(slots0[low].valid, slots0[low]);
        bit_index++;
      end
    end
  end

  // PROPERTIES
  // Every bit of the compare vector is the compare of its own slot pair for
  // every input. A bit left at the default would differ from its compare for
  // some input, so the default never decides.
  always_comb begin
    if (!first_q) begin
      assert (u_sort.u_sort_row.high_wins_d == high_wins);
    end
  end

  // COVERS
  // A row whose last slot beats its first, and one where a full slot beats
  // an empty one of lower index.
  always_comb begin
    if (!first_q) begin
      cover (u_sort.u_sort_row.high_wins_d[N_CLUS_SLOTS-2] && slots0[0].valid &&
             slots0[N_CLUS_SLOTS-1].valid);
      cover (u_sort.u_sort_row.high_wins_d[N_SLOT_PAIRS-1] && !slots0[N_CLUS_SLOTS-2].valid);
    end
  end

endmodule
