// Nine-row line buffer, 9x9 window sums and pile-up strips for every phi.
`include "vy_assert.svh"

module vy_window
  import vy_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input row_ctl_t    row_ctl_i,
    input ctower_row_t row_towers_i,

    output row_ctl_t    row_ctl_o,
    output window_row_t window_o,

    // 9x9 sums of every centre, as soon as its last row is in
    output row_ctl_t                            wsum_ctl_o,
    output logic     [N_PHI-1:0][WIN_SUM_W-1:0] wsum_o
);

  // GEOMETRY AND TIMING
  localparam int unsigned WIN_ROWS = 9;
  localparam int unsigned STRIP_ROWS = 3;
  localparam int unsigned TOP_OFFSET = 7;  // last row of the top strip above the centre
  localparam int unsigned SIDE_OFFSET = 6;  // middle phi of a side strip
  localparam int unsigned PHI_GROUP = 3;  // phi in a partial sum, and the step between them
  localparam int unsigned BOTTOM_DISTANCE = 12;  // bottom strip is the top strip of row c-12
  localparam int unsigned SUM_DELAY = 3;  // window columns wait for the top strip
  localparam int unsigned FLUSH_ROWS = TOP_OFFSET;  // rows 64 to 70 close the top strip of row 63
  localparam int unsigned LATENCY = 12;
  localparam int unsigned WIN_HALF = WIN_ROWS / 2;
  localparam int unsigned WSUM_STAGES = 4;  // input, line buffer read, column sums, phi sums
  localparam int unsigned WSUM_LATENCY = WIN_HALF + WSUM_STAGES;
  localparam row_t LAST_ROW = row_t'(N_ROWS - 1);
  localparam int unsigned INDEX_W = ROW_W + 1;

  // WIDTHS
  localparam int unsigned ET_MAX = int'(TOWER_ET_FULL);
  localparam int unsigned COL9_W = $clog2(WIN_ROWS * ET_MAX + 1);  // 14
  localparam int unsigned COL3_W = $clog2(STRIP_ROWS * ET_MAX + 1);  // 12
  localparam int unsigned TOP3_W = $clog2(PHI_GROUP * STRIP_ROWS * ET_MAX + 1);  // 14
  localparam int unsigned FLUSH_W = $clog2(FLUSH_ROWS + 1);
  localparam int unsigned AGE_W = $clog2(WIN_ROWS + 1);
  localparam logic [AGE_W-1:0] AGE_NONE = AGE_W'(WIN_ROWS);  // no saturated tower in the window

  typedef logic [N_PHI-1:0][TOWER_ET_W-1:0] et_row_t;
  typedef logic [N_PHI-1:0][COL9_W-1:0] col9_row_t;
  typedef logic [N_PHI-1:0][COL3_W-1:0] col3_row_t;
  typedef logic [N_PHI-1:0][TOP3_W-1:0] top3_row_t;
  typedef logic [N_PHI-1:0][STRIP_W-1:0] strip_row_t;
  typedef logic [N_PHI-1:0][WIN_SUM_W-1:0] sum_row_t;
  typedef logic [N_PHI-1:0][AGE_W-1:0] age_row_t;

  // The flush rows count on past the last row in an extra bit, so they never
  // alias row 0 of the next event.
  typedef logic [INDEX_W-1:0] index_t;

  // INPUT AND FLUSH ROWS
  // Rows are taken from the first row 0 after reset, so the rest of an event
  // cut by reset never reaches the running sums.
  logic live_q;
  logic admit;
  logic in_valid_d;
  logic in_valid_q;
  index_t in_row_d;
  index_t in_row_q;
  logic [FLUSH_W-1:0] flush_left_d;
  logic [FLUSH_W-1:0] flush_left_q;
  et_row_t in_et_d;
  et_row_t in_et_q;
  logic [N_PHI-1:0] in_sat_d;
  logic [N_PHI-1:0] in_sat_q;

  assign admit = row_ctl_i.valid && (live_q || (row_ctl_i.row == '0));

  always_comb begin
    in_valid_d   = 1'b0;
    in_row_d     = in_row_q;
    flush_left_d = flush_left_q;
    if (admit) begin
      in_valid_d   = 1'b1;
      in_row_d     = index_t'(row_ctl_i.row);
      flush_left_d = (row_ctl_i.row == LAST_ROW) ? FLUSH_W'(FLUSH_ROWS) : '0;
    end else if (flush_left_q != '0) begin
      in_valid_d   = 1'b1;
      in_row_d     = in_row_q + 1'b1;
      flush_left_d = flush_left_q - 1'b1;
    end
  end

  for (genvar p = 0; p < N_PHI; p++) begin : g_in
    assign in_et_d[p]  = admit ? row_towers_i[p].et : '0;
    assign in_sat_d[p] = admit && row_towers_i[p].sat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      in_valid_q   <= 1'b0;
      in_row_q     <= '0;
      flush_left_q <= '0;
    end else begin
      live_q       <= live_q || admit;
      in_valid_q   <= in_valid_d;
      in_row_q     <= in_row_d;
      flush_left_q <= flush_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    in_et_q  <= in_et_d;
    in_sat_q <= in_sat_d;
  end

  // LINE BUFFER
  et_row_t old_et;  // row k-9, zero before row 0

  // The line buffer is one of the memories placed as SRAM macros, although
  // each parity bank holds less than the wrapper's flop limit.
  vy_window_rowdelay #(
      .WIDTH      ($bits(et_row_t)),
      .DISTANCE   (WIN_ROWS),
      .FORCE_MACRO(1'b1),
      .INDEX_W    (INDEX_W)
  ) u_line_buffer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_en_i (in_valid_q),
      .wr_row_i(in_row_q),
      .wdata_i (in_et_q),
      .rdata_o (old_et)
  );

  // ROW HISTORY
  logic c1_valid_q;
  index_t c1_row_q;
  et_row_t c1_et_q;
  et_row_t prev1_et_q;
  et_row_t prev2_et_q;
  logic [N_PHI-1:0] c1_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_row_q   <= '0;
    end else begin
      c1_valid_q <= in_valid_q;
      c1_row_q   <= in_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c1_et_q    <= in_et_q;
    c1_sat_q   <= in_sat_q;
    prev1_et_q <= c1_et_q;
    prev2_et_q <= prev1_et_q;
  end

  // COLUMN SUMS
  // The 9-row sums restart at row 0 and the line buffer gives zero for rows
  // before it, so nothing of an earlier event or of reset reaches them.
  logic col_valid_q;
  index_t col_row_q;
  col9_row_t col9_d;
  col9_row_t col9_q;
  col3_row_t col3_d;
  col3_row_t col3_q;
  age_row_t age_d;
  age_row_t age_q;
  logic [N_PHI-1:0] colsat_d;
  logic [N_PHI-1:0] colsat_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_col
    logic [COL9_W-1:0] col9_base;
    logic [TOWER_ET_W-1:0] prev1;
    logic [TOWER_ET_W-1:0] prev2;

    assign col9_base = (c1_row_q == '0) ? '0 : col9_q[p];
    assign col9_d[p] = col9_base + COL9_W'(c1_et_q[p]) - COL9_W'(old_et[p]);

    assign prev1 = (c1_row_q >= index_t'(1)) ? prev1_et_q[p] : '0;
    assign prev2 = (c1_row_q >= index_t'(2)) ? prev2_et_q[p] : '0;
    assign col3_d[p] = COL3_W'(c1_et_q[p]) + COL3_W'(prev1) + COL3_W'(prev2);

    // Rows since the last saturated tower of the column
    always_comb begin
      if (c1_sat_q[p]) begin
        age_d[p] = '0;
      end else if ((c1_row_q == '0) || (age_q[p] >= AGE_NONE - 1'b1)) begin
        age_d[p] = AGE_NONE;
      end else begin
        age_d[p] = age_q[p] + 1'b1;
      end
    end
    assign colsat_d[p] = (age_d[p] != AGE_NONE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
      col_row_q   <= '0;
    end else begin
      col_valid_q <= c1_valid_q;
      col_row_q   <= c1_row_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (c1_valid_q) begin
      age_q <= age_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      col9_q <= col9_d;
    end
    col3_q   <= col3_d;
    colsat_q <= colsat_d;
  end

  // EARLY NINE-PHI SUMS
  // The column sums of centre c are complete with row c+4, three clocks
  // before the jet path takes them, so a second phi sum is formed here.
  // One carry-save tree per phi keeps a single carry chain in the stage.
  logic wsum_live_d;
  sum_row_t wsum_d;
  sum_row_t wsum_q;

  assign wsum_live_d = col_valid_q && (col_row_q >= index_t'(WIN_HALF)) &&
      (col_row_q <= index_t'(N_ROWS - 1 + WIN_HALF));

  for (genvar p = 0; p < N_PHI; p++) begin : g_wsum
    logic [WIN_ROWS-1:0][WIN_SUM_W-1:0] cols;
    logic [WIN_SUM_W-1:0] sum_row;
    logic [WIN_SUM_W-1:0] carry_row;

    for (genvar d = 0; d < WIN_ROWS; d++) begin : g_col
      assign cols[d] = WIN_SUM_W'(col9_q[(p+N_PHI-WIN_HALF+d)%N_PHI]);
    end

    vy_csa_tree #(
        .ROWS (WIN_ROWS),
        .WIDTH(WIN_SUM_W)
    ) u_tree (
        .rows_i (cols),
        .sum_o  (sum_row),
        .carry_o(carry_row)
    );

    assign wsum_d[p] = wsum_live_d ? sum_row + carry_row : '0;
  end

  always_ff @(posedge clk_i) begin
    wsum_q <= wsum_d;
  end

  // WINDOW COLUMN DELAY
  col9_row_t [SUM_DELAY-1:0] col9_dly_q;
  logic [SUM_DELAY-1:0][N_PHI-1:0] colsat_dly_q;

  always_ff @(posedge clk_i) begin
    col9_dly_q[0]   <= col9_q;
    colsat_dly_q[0] <= colsat_q;
    for (int stage = 1; stage < SUM_DELAY; stage++) begin
      col9_dly_q[stage]   <= col9_dly_q[stage-1];
      colsat_dly_q[stage] <= colsat_dly_q[stage-1];
    end
  end

  // THREE-PHI SUMS
  logic h_valid_q;
  index_t h_row_q;
  strip_row_t win3_d;
  strip_row_t win3_q;
  top3_row_t top3_d;
  top3_row_t top3_q;
  logic [N_PHI-1:0] sat3_d;
  logic [N_PHI-1:0] sat3_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_h3
    localparam int unsigned LO = (p + N_PHI - 1) % N_PHI;
    localparam int unsigned HI = (p + 1) % N_PHI;

    assign win3_d[p] = STRIP_W'(col9_dly_q[SUM_DELAY-1][LO]) +
        STRIP_W'(col9_dly_q[SUM_DELAY-1][p]) + STRIP_W'(col9_dly_q[SUM_DELAY-1][HI]);
    assign top3_d[p] = TOP3_W'(col3_q[LO]) + TOP3_W'(col3_q[p]) + TOP3_W'(col3_q[HI]);
    assign sat3_d[p] = colsat_dly_q[SUM_DELAY-1][LO] || colsat_dly_q[SUM_DELAY-1][p] ||
        colsat_dly_q[SUM_DELAY-1][HI];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
      h_row_q   <= '0;
    end else begin
      h_valid_q <= col_valid_q;
      h_row_q   <= col_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    win3_q <= win3_d;
    top3_q <= top3_d;
    sat3_q <= sat3_d;
  end

  // NINE-PHI SUMS AND SIDE STRIPS
  logic o_valid_q;
  index_t o_row_q;
  sum_row_t sum_d;
  sum_row_t sum_q;
  strip_row_t top_d;
  strip_row_t top_q;
  strip_row_t left_q;
  strip_row_t right_q;
  strip_row_t bottom;
  logic [N_PHI-1:0] sat_d;
  logic [N_PHI-1:0] sat_q;

  for (genvar p = 0; p < N_PHI; p++) begin : g_h9
    localparam int unsigned LO = (p + N_PHI - PHI_GROUP) % N_PHI;
    localparam int unsigned HI = (p + PHI_GROUP) % N_PHI;
    localparam int unsigned LEFT = (p + N_PHI - SIDE_OFFSET) % N_PHI;
    localparam int unsigned RIGHT = (p + SIDE_OFFSET) % N_PHI;

    assign sum_d[p] = WIN_SUM_W'(win3_q[LO]) + WIN_SUM_W'(win3_q[p]) + WIN_SUM_W'(win3_q[HI]);
    assign top_d[p] = STRIP_W'(top3_q[LO]) + STRIP_W'(top3_q[p]) + STRIP_W'(top3_q[HI]);
    assign sat_d[p] = sat3_q[LO] || sat3_q[p] || sat3_q[HI];

    always_ff @(posedge clk_i) begin
      left_q[p]  <= win3_q[LEFT];
      right_q[p] <= win3_q[RIGHT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
      o_row_q   <= '0;
    end else begin
      o_valid_q <= h_valid_q;
      o_row_q   <= h_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
    top_q <= top_d;
    sat_q <= sat_d;
  end

  // BOTTOM STRIP DELAY
  // The top strip written for row k comes back one clock after row k+1 is
  // written, so the read falls in the other bank and returns the strip of
  // the row 12 before the current one.
  vy_window_rowdelay #(
      .WIDTH   ($bits(strip_row_t)),
      .DISTANCE(BOTTOM_DISTANCE - 1),
      .INDEX_W (INDEX_W)
  ) u_strip_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_en_i (o_valid_q),
      .wr_row_i(o_row_q),
      .wdata_i (top_q),
      .rdata_o (bottom)
  );

  // ROW CONTROL
  row_ctl_t [LATENCY:1] ctl_q;  // row_ctl_i of k clocks before in ctl_q[k]

  vy_delay #(
      .WIDTH($bits(row_ctl_t)),
      .DEPTH(LATENCY)
  ) u_ctl_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(row_ctl_i),
      .taps_o(ctl_q)
  );

  // OUTPUT
  assign row_ctl_o             = ctl_q[LATENCY];
  assign wsum_ctl_o            = ctl_q[WSUM_LATENCY];
  assign wsum_o                = wsum_q;
  assign window_o.sum          = sum_q;
  assign window_o.strip_top    = top_q;
  assign window_o.strip_bottom = bottom;
  assign window_o.strip_left   = left_q;
  assign window_o.strip_right  = right_q;
  assign window_o.sat          = sat_q;

  // ASSERTIONS
  `VY_ASSERT_INIT(a_wsum_latency_budget, WSUM_LATENCY == LAT_WSUM)
  `VY_ASSERT_KNOWN(a_ctl_valid_known, row_ctl_i.valid)
  `VY_ASSERT(a_no_row_while_flushing, admit |-> (flush_left_q == '0))

`ifdef VY_ASSERTIONS_ON
  logic in_flush_row;

  assign in_flush_row = in_valid_q && (in_row_q > index_t'(LAST_ROW));

  `VY_ASSERT(a_flush_past_last_row,
             in_flush_row |-> (in_row_q <= index_t'(N_ROWS - 1 + FLUSH_ROWS)))
`endif

`ifdef VY_ASSERTIONS_ON
  logic admit_later;
  row_t row_prev;
  logic o_centre_valid;
  row_t o_centre;

  assign admit_later = admit && (row_ctl_i.row != '0);
  assign row_prev = row_ctl_i.row - 1'b1;
  assign o_centre_valid = o_valid_q && (o_row_q >= index_t'(TOP_OFFSET)) &&
      (o_row_q <= index_t'(N_ROWS - 1 + TOP_OFFSET));
  assign o_centre = row_t'(o_row_q - index_t'(TOP_OFFSET));

  `VY_ASSERT(a_rows_in_order, admit_later |-> $past(admit) && ($past(row_ctl_i.row) == row_prev))
  `VY_ASSERT(a_output_aligned, o_centre_valid |-> row_ctl_o.valid && (row_ctl_o.row == o_centre))

  // Centre of the early sums, from the window's own row count
  logic wsum_live_q;
  row_t wsum_centre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsum_live_q   <= 1'b0;
      wsum_centre_q <= '0;
    end else begin
      wsum_live_q   <= wsum_live_d;
      wsum_centre_q <= row_t'(col_row_q - index_t'(WIN_HALF));
    end
  end

  `VY_ASSERT(a_wsum_aligned, wsum_live_q |-> wsum_ctl_o.valid && (wsum_ctl_o.row == wsum_centre_q))
  `VY_ASSERT(a_wsum_known, wsum_ctl_o.valid |-> !$isunknown(wsum_o))
`endif

endmodule
