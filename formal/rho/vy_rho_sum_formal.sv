// Proof harness of the pile-up sum at a reduced size against a direct sum.
module vy_rho_sum_formal
  import vy_pkg::*;
#(
    parameter int unsigned LANES       = 2,
    parameter int unsigned LANE_TOWERS = 2,
    parameter int unsigned ROW_FIRST   = 1,
    parameter int unsigned ROW_LAST    = 2,
    parameter int unsigned ROWS        = 4,
    parameter int unsigned THRESHOLDS  = 4,
    parameter int unsigned COUNT_W     = 3,
    parameter int unsigned SUM_W       = 5
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              row_valid_i,
    input logic [LANES-1:0][LANE_TOWERS-1:0][TOWER_ET_W-1:0] et_i,
    input logic                                              start_i,
    input logic [LANES-1:0]                                  good_i,
    input logic [$clog2(THRESHOLDS)-1:0]                     cap_i
);

  localparam int unsigned AGE_MAX = 3;
  localparam int unsigned SUM_MAX = LANES * LANE_TOWERS * (ROW_LAST - ROW_FIRST + 1) * (THRESHOLDS - 1);

  logic             sum_valid;
  logic [SUM_W-1:0] sum;
  row_t             row_q;
  logic             rows_done_q;
  logic             pending_q;

  vy_rho_sum #(
      .LANES      (LANES),
      .LANE_TOWERS(LANE_TOWERS),
      .ROW_FIRST  (ROW_FIRST),
      .ROW_LAST   (ROW_LAST),
      .THRESHOLDS (THRESHOLDS),
      .COUNT_W    (COUNT_W),
      .SUM_W      (SUM_W)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(row_valid_i),
      .row_i      (row_q),
      .et_i       (et_i),
      .start_i    (start_i),
      .good_i     (good_i),
      .cap_i      (cap_i),
      .sum_valid_o(sum_valid),
      .sum_o      (sum)
  );

  vy_rho_sum_check #(
      .LANES      (LANES),
      .LANE_TOWERS(LANE_TOWERS),
      .ROW_FIRST  (ROW_FIRST),
      .ROW_LAST   (ROW_LAST),
      .THRESHOLDS (THRESHOLDS),
      .SUM_W      (SUM_W)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(row_valid_i),
      .row_i      (row_q),
      .et_i       (et_i),
      .start_i    (start_i),
      .good_i     (good_i),
      .cap_i      (cap_i),
      .sum_valid_o(sum_valid),
      .sum_o      (sum)
  );

  // RESET AT THE START
  logic [1:0] age_q = '0;

  always_ff @(posedge clk_i) begin
    if (age_q != 2'(AGE_MAX)) age_q <= age_q + 2'd1;
  end

  always_comb begin
    assume (rst_ni == (age_q != '0));
  end

  // ROWS IN ORDER, THEN THE START
  // Rows may have gaps. No row or start comes while a sum is out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q       <= '0;
      rows_done_q <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      if (row_valid_i) begin
        row_q       <= (32'(row_q) == ROWS - 1) ? '0 : row_q + row_t'(1);
        rows_done_q <= 32'(row_q) == ROWS - 1;
      end
      if (start_i) begin
        rows_done_q <= 1'b0;
        pending_q   <= 1'b1;
      end else if (sum_valid) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(row_valid_i && start_i));
      if (start_i) assume (rows_done_q);
      if (pending_q) assume (!row_valid_i && !start_i);
    end else begin
      assume (!row_valid_i && !start_i);
    end
  end

  // COVERS
  logic second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (sum_valid) begin
      second_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && sum_valid) begin
      cover (32'(sum) == SUM_MAX);
      cover (second_q && sum != '0);
    end
    if (rst_ni && start_i) begin
      cover (cap_i == '0 && good_i == '1);
      cover (good_i == '0);
    end
  end

endmodule
