// Seed test, candidate sums and slot compaction over a five-row tower window.
`include "vy_assert.svh"

module vy_cluster_find
  import vy_pkg::*;
  import vy_cluster_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input tower_et_t [1:0] eg_seed_threshold_i,
    input tower_et_t [1:0] tau_seed_threshold_i,

    input row_ctl_t    row_ctl_i,
    input ctower_row_t row_towers_i,

    // Slots of the centre row that entered FIND_LAT clocks before
    output seed_slot_t [N_CLUS_SLOTS-1:0] slots_o
);

  localparam int unsigned HISTORY = 4;  // rows c+1 down to c-2 behind row c+2
  localparam row_t LAST_ROW = row_t'(N_ROWS - 1);

  typedef tower_et_t [N_PHI-1:0] et_row_t;
  typedef logic [COL3_W-1:0] col3_t;
  typedef logic [COL5_W-1:0] col5_t;

  typedef struct packed {
    logic sat;
    tower_et_t et;
  } edge_t;

  // Largest ET of two towers, saturated when any tower of that ET is
  function automatic edge_t edge_max(input edge_t a, input edge_t b);
    edge_t larger;
    if (a.et > b.et) begin
      larger = a;
    end else if (b.et > a.et) begin
      larger = b;
    end else begin
      larger = '{sat: a.sat || b.sat, et: a.et};
    end
    return larger;
  endfunction

  // INPUT
  // Rows are taken from the first row 0 after reset, so an event cut by reset
  // gives no candidates.
  logic live_q;
  logic admit;
  et_row_t in_et;
  logic [N_PHI-1:0] in_sat;
  logic [N_PHI-1:0] in_em;

  assign admit = row_ctl_i.valid && (live_q || (row_ctl_i.row == '0));

  for (genvar p = 0; p < N_PHI; p++) begin : g_in
    assign in_et[p]  = admit ? row_towers_i[p].et : '0;
    assign in_sat[p] = admit && row_towers_i[p].sat;
    assign in_em[p]  = admit && row_towers_i[p].em;
  end

  // Only valid, row and bank of the row stream are used here.
  logic unused_ctl;
  assign unused_ctl = ^{row_ctl_i.first, row_ctl_i.last, row_ctl_i.tag.bcid,
                        row_ctl_i.tag.event_num};

  // ROW HISTORY
  // Clocks without a row shift in zero. The rows outside the event are
  // masked by the centre row index as well, so no flush rows are needed.
  et_row_t [HISTORY:1] et_q;  // row k clocks back
  logic [2:1][N_PHI-1:0] sat_q;
  logic [N_PHI-1:0] em1_q;

  always_ff @(posedge clk_i) begin
    et_q[1]  <= in_et;
    sat_q[1] <= in_sat;
    em1_q    <= in_em;
    for (int back = 2; back <= HISTORY; back++) begin
      et_q[back] <= et_q[back-1];
    end
    sat_q[2] <= sat_q[1];
  end

  // CENTRE ROW CONTROL
  // The rows around the centre that lie outside the event are flagged one
  // clock ahead, so the flags leave a register.
  logic live_d;
  logic central;
  logic valid1_q;
  logic bank1_q;
  row_t row1_q;
  logic central1_q;  // row c may seed, forward rows never do
  logic above_exists_q;  // row c-1, with row c in et_q[1]
  logic below_exists_q;  // row c+1
  logic top_exists_q;  // row c+2, with row c in et_q[2]
  logic bottom_exists_q;  // row c-2

  assign live_d = live_q || admit;
  assign central = (row_ctl_i.row >= row_t'(ROW_CENTRAL_FIRST)) &&
      (row_ctl_i.row <= row_t'(ROW_CENTRAL_LAST));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q          <= 1'b0;
      valid1_q        <= 1'b0;
      bank1_q         <= 1'b0;
      row1_q          <= '0;
      central1_q      <= 1'b0;
      above_exists_q  <= 1'b0;
      below_exists_q  <= 1'b0;
      top_exists_q    <= 1'b0;
      bottom_exists_q <= 1'b0;
    end else begin
      live_q          <= live_d;
      valid1_q        <= admit;
      bank1_q         <= row_ctl_i.tag.bank;
      row1_q          <= row_ctl_i.row;
      central1_q      <= central;
      above_exists_q  <= (row_ctl_i.row != '0);
      below_exists_q  <= (row_ctl_i.row != LAST_ROW);
      top_exists_q    <= (row1_q < LAST_ROW - row_t'(1));
      bottom_exists_q <= (row1_q > row_t'(1));
    end
  end

  // SEED TEST, COLUMNS AND EDGE MAXIMUM (centre row c in et_q[1])
  et_row_t above_et;
  et_row_t below_et;
  logic [N_PHI-1:0] column_sat;
  logic [N_PHI-1:0] seed;
  logic [N_PHI-1:0] eg_seed;
  logic [N_PHI-1:0] tau_seed;
  col3_t [N_PHI-1:0] col3;
  edge_t [N_PHI-1:0] edge_best;
  tower_et_t eg_threshold;
  tower_et_t tau_threshold;

  assign eg_threshold  = eg_seed_threshold_i[bank1_q];
  assign tau_threshold = tau_seed_threshold_i[bank1_q];

  for (genvar p = 0; p < N_PHI; p++) begin : g_above_below
    assign above_et[p] = above_exists_q ? et_q[2][p] : '0;
    assign below_et[p] = below_exists_q ? in_et[p] : '0;
    assign column_sat[p] = (above_exists_q && sat_q[2][p]) || sat_q[1][p] ||
        (below_exists_q && in_sat[p]);
    assign col3[p] = COL3_W'(above_et[p]) + COL3_W'(et_q[1][p]) + COL3_W'(below_et[p]);
  end

  for (genvar p = 0; p < N_PHI; p++) begin : g_seed
    localparam int unsigned LEFT = (p + N_PHI - 1) % N_PHI;
    localparam int unsigned RIGHT = (p + 1) % N_PHI;

    tower_et_t centre;
    logic earlier_below;
    logic later_not_above;
    edge_t vertical;
    edge_t horizontal;

    assign centre = et_q[1][p];
    assign earlier_below = (centre > above_et[LEFT]) && (centre > above_et[p]) &&
        (centre > above_et[RIGHT]) && (centre > et_q[1][LEFT]);
    assign later_not_above = (centre >= et_q[1][RIGHT]) && (centre >= below_et[LEFT]) &&
        (centre >= below_et[p]) && (centre >= below_et[RIGHT]);
    assign seed[p] = valid1_q && earlier_below && later_not_above;
    assign eg_seed[p] = seed[p] && em1_q[p] && (centre >= eg_threshold);
    assign tau_seed[p] = seed[p] && (centre >= tau_threshold);

    assign vertical = edge_max(
        '{sat: above_exists_q && sat_q[2][p], et: above_et[p]},
        '{sat: below_exists_q && in_sat[p], et: below_et[p]}
    );
    assign horizontal = edge_max(
        '{sat: sat_q[1][LEFT], et: et_q[1][LEFT]}, '{sat: sat_q[1][RIGHT], et: et_q[1][RIGHT]}
    );
    assign edge_best[p] = edge_max(vertical, horizontal);
  end

  // FIRST COMPACTION
  // Two seeds of one row are at least two phi apart, so the seed of a slot
  // is on phi 2s+1 when that phi holds one and on phi 2s otherwise. A seed
  // of a forward row passes the tests above and is dropped here.
  logic [N_CLUS_SLOTS-1:0] eg2_q;
  logic [N_CLUS_SLOTS-1:0] tau2_q;
  logic [N_CLUS_SLOTS-1:0] odd2_q;
  edge_t [N_CLUS_SLOTS-1:0] edge2_q;
  logic [N_CLUS_SLOTS-1:0] tau_sat2_q;
  col3_t [N_PHI-1:0] col3_2_q;

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_compact
    localparam int unsigned EVEN = CLUS_SLOT_SPAN * s;
    localparam int unsigned ODD = EVEN + 1;
    localparam int unsigned BEFORE = (EVEN + N_PHI - 1) % N_PHI;
    localparam int unsigned AFTER = (ODD + 1) % N_PHI;

    logic odd;
    logic even_sat;
    logic odd_sat;

    assign odd = seed[ODD];
    assign even_sat = column_sat[BEFORE] || column_sat[EVEN] || column_sat[ODD];
    assign odd_sat = column_sat[EVEN] || column_sat[ODD] || column_sat[AFTER];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eg2_q[s]  <= 1'b0;
        tau2_q[s] <= 1'b0;
        odd2_q[s] <= 1'b0;
      end else begin
        eg2_q[s]  <= central1_q && (eg_seed[EVEN] || eg_seed[ODD]);
        tau2_q[s] <= central1_q && (tau_seed[EVEN] || tau_seed[ODD]);
        odd2_q[s] <= odd;
      end
    end

    always_ff @(posedge clk_i) begin
      edge2_q[s]    <= odd ? edge_best[ODD] : edge_best[EVEN];
      tau_sat2_q[s] <= odd ? odd_sat : even_sat;
    end

    `VY_ASSERT(a_one_seed_per_slot, $onehot0(seed[ODD:EVEN]))
  end

  always_ff @(posedge clk_i) begin
    col3_2_q <= col3;
  end

  // FIVE-ROW COLUMNS, E/GAMMA AND TAU ET (centre row c in et_q[2])
  col5_t [N_PHI-1:0] col5;

  for (genvar p = 0; p < N_PHI; p++) begin : g_col5
    tower_et_t top;
    tower_et_t bottom;

    assign top = top_exists_q ? in_et[p] : '0;
    assign bottom = bottom_exists_q ? et_q[4][p] : '0;
    assign col5[p] = COL5_W'(col3_2_q[p]) + COL5_W'(top) + COL5_W'(bottom);
  end

  logic [N_CLUS_SLOTS-1:0] eg3_q;
  logic [N_CLUS_SLOTS-1:0] tau3_q;
  logic [N_CLUS_SLOTS-1:0] odd3_q;
  logic [N_CLUS_SLOTS-1:0] eg_sat3_q;
  logic [N_CLUS_SLOTS-1:0] tau_sat3_q;
  logic [N_CLUS_SLOTS-1:0][EG_ET_W-1:0] eg_et3_q;
  logic [N_CLUS_SLOTS-1:0][TAU_ET_W-1:0] tau_et3_q;
  col5_t [N_PHI-1:0] col5_3_q;

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_et
    localparam int unsigned EVEN = CLUS_SLOT_SPAN * s;
    localparam int unsigned ODD = EVEN + 1;
    localparam int unsigned BEFORE = (EVEN + N_PHI - 1) % N_PHI;
    localparam int unsigned AFTER = (ODD + 1) % N_PHI;

    tower_et_t centre;
    logic centre_sat;
    col3_t left;
    col3_t middle;
    col3_t right;

    assign centre = odd2_q[s] ? et_q[2][ODD] : et_q[2][EVEN];
    assign centre_sat = odd2_q[s] ? sat_q[2][ODD] : sat_q[2][EVEN];
    assign left = odd2_q[s] ? col3_2_q[EVEN] : col3_2_q[BEFORE];
    assign middle = odd2_q[s] ? col3_2_q[ODD] : col3_2_q[EVEN];
    assign right = odd2_q[s] ? col3_2_q[AFTER] : col3_2_q[ODD];

    always_ff @(posedge clk_i) begin
      eg_sat3_q[s]  <= centre_sat || edge2_q[s].sat;
      tau_sat3_q[s] <= tau_sat2_q[s];
      eg_et3_q[s]   <= EG_ET_W'(centre) + EG_ET_W'(edge2_q[s].et);
      tau_et3_q[s]  <= TAU_ET_W'(left) + TAU_ET_W'(middle) + TAU_ET_W'(right);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg3_q  <= '0;
      tau3_q <= '0;
      odd3_q <= '0;
    end else begin
      eg3_q  <= eg2_q;
      tau3_q <= tau2_q;
      odd3_q <= odd2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    col5_3_q <= col5;
  end

  // 5X5 SUMS AND ET BINS
  seed_flags_t [N_CLUS_SLOTS-1:0] flags4_q;
  seed_sums_t  [N_CLUS_SLOTS-1:0] sums4_q;

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_box
    localparam int unsigned EVEN = CLUS_SLOT_SPAN * s;

    col5_t [4:0] column;
    logic [BOX_W-1:0] box;
    clus_et_t eg_field;
    clus_et_t tau_field;

    // Columns p-2 to p+2 around the seed
    for (genvar k = 0; k < 5; k++) begin : g_column
      localparam int unsigned FROM_EVEN = (EVEN + N_PHI - 2 + k) % N_PHI;
      localparam int unsigned FROM_ODD = (EVEN + N_PHI - 1 + k) % N_PHI;

      assign column[k] = odd3_q[s] ? col5_3_q[FROM_ODD] : col5_3_q[FROM_EVEN];
    end

    assign box = BOX_W'(column[0]) + BOX_W'(column[1]) + BOX_W'(column[2]) +
        BOX_W'(column[3]) + BOX_W'(column[4]);
    assign eg_field = eg_sat3_q[s] ? CLUS_ET_FULL : CLUS_ET_W'(eg_et3_q[s]);
    assign tau_field = tau_sat3_q[s] ? CLUS_ET_FULL : CLUS_ET_W'(tau_et3_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flags4_q[s] <= '0;
      end else begin
        flags4_q[s].eg  <= eg3_q[s];
        flags4_q[s].tau <= tau3_q[s];
        flags4_q[s].odd <= odd3_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      sums4_q[s].eg_sat  <= eg_sat3_q[s];
      sums4_q[s].tau_sat <= tau_sat3_q[s];
      sums4_q[s].eg_et   <= eg_et3_q[s];
      sums4_q[s].tau_et  <= tau_et3_q[s];
      sums4_q[s].box     <= box;
      sums4_q[s].eg_bin  <= iso_et_bin(eg_field);
      sums4_q[s].tau_bin <= iso_et_bin(tau_field);
    end

    assign slots_o[s].flags = flags4_q[s];
    assign slots_o[s].sums  = sums4_q[s];
  end

  // ASSERTIONS
  `VY_ASSERT_KNOWN(a_row_valid_known, row_ctl_i.valid)

`ifdef VY_ASSERTIONS_ON
  logic admit_later;
  row_t row_prev;

  assign admit_later = admit && (row_ctl_i.row != '0);
  assign row_prev = row_ctl_i.row - 1'b1;

  `VY_ASSERT(a_rows_in_order, admit_later |-> $past(admit) && ($past(row_ctl_i.row) == row_prev))
  `VY_ASSERT(a_seed_of_loaded_row,
             (seed != '0) |-> valid1_q && (central1_q == ((row1_q >= row_t'(ROW_CENTRAL_FIRST)) &&
                                                        (row1_q <= row_t'(ROW_CENTRAL_LAST)))))

  for (genvar s = 0; s < N_CLUS_SLOTS; s++) begin : g_slot_check
    seed_slot_t slot;
    logic found;

    assign slot  = slots_o[s];
    assign found = slot.flags.eg || slot.flags.tau;

    `VY_ASSERT(a_candidate_above_zero, found |-> (slot.sums.eg_et != '0))
    `VY_ASSERT(a_tau_et_covers_eg_et, found |-> (TAU_ET_W'(slot.sums.eg_et) <= slot.sums.tau_et))
    `VY_ASSERT(a_box_covers_tau_et, found |-> (BOX_W'(slot.sums.tau_et) <= slot.sums.box))
  end
`endif

endmodule
