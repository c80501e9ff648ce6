// Reference pile-up sum, checked against the sum unit at every result.
`include "vy_assert.svh"

module vy_rho_sum_check
  import vy_pkg::*;
#(
    parameter int unsigned LANES       = N_LANES,
    parameter int unsigned LANE_TOWERS = TOWERS_PER_LANE,
    parameter int unsigned ROW_FIRST   = ROW_CENTRAL_FIRST,
    parameter int unsigned ROW_LAST    = ROW_CENTRAL_LAST,
    parameter int unsigned THRESHOLDS  = RHO_THRESHOLDS,
    parameter int unsigned SUM_W       = RHO_SUM_W,
    parameter int unsigned AGE_MAX     = 15
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          row_valid_i,
    input row_t                                          row_i,
    input logic [LANES-1:0][LANE_TOWERS-1:0][TOWER_ET_W-1:0] et_i,
    input logic                                          start_i,
    input logic [LANES-1:0]                              good_i,
    input logic [$clog2(THRESHOLDS)-1:0]                 cap_i,
    input logic                                          sum_valid_o,
    input logic [SUM_W-1:0]                              sum_o
);

  localparam int unsigned CAPS = 1 << $clog2(THRESHOLDS);
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 2);

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [AGE_W-1:0] age_t;

  // SUM OF EVERY LANE FOR EVERY CAP
  // Kept as the plain sum of e <= cap, not as threshold counts.
  sum_t [LANES-1:0][CAPS-1:0] lane_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sum_q <= '0;
    end else if (row_valid_i) begin
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < CAPS; c++) begin
          sum_t total;
          total = (row_i == '0) ? '0 : lane_sum_q[l][c];
          if (32'(row_i) >= ROW_FIRST && 32'(row_i) <= ROW_LAST) begin
            for (int k = 0; k < LANE_TOWERS; k++) begin
              if (32'(et_i[l][k]) <= c) total = total + sum_t'(et_i[l][k]);
            end
          end
          lane_sum_q[l][c] <= total;
        end
      end
    end
  end

  // EXPECTED RESULT OF THE EVENT
  sum_t expected_d;
  sum_t expected_q;
  logic pending_q;
  age_t age_q;
  age_t latency_q;
  logic latency_known_q;

  always_comb begin
    expected_d = '0;
    for (int l = 0; l < LANES; l++) begin
      if (good_i[l]) expected_d = expected_d + lane_sum_q[l][cap_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q      <= '0;
      pending_q       <= 1'b0;
      age_q           <= '0;
      latency_q       <= '0;
      latency_known_q <= 1'b0;
    end else begin
      if (start_i) begin
        expected_q <= expected_d;
        pending_q  <= 1'b1;
        age_q      <= age_t'(1);
      end else if (sum_valid_o) begin
        pending_q <= 1'b0;
      end else if (pending_q && age_q <= age_t'(AGE_MAX)) begin
        age_q <= age_q + age_t'(1);
      end
      if (sum_valid_o && !latency_known_q) begin
        latency_q       <= age_q;
        latency_known_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // The same four as immediate assertions for the proof, which takes no
  // concurrent form with a reset.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (sum_valid_o) assert (pending_q);
      if (sum_valid_o && pending_q) assert (sum_o == expected_q);
      if (sum_valid_o && latency_known_q) assert (age_q == latency_q);
      if (pending_q) assert (age_q <= age_t'(AGE_MAX));
    end
  end
`else
  `VY_ASSERT(a_sum_after_start, sum_valid_o |-> pending_q)
  `VY_ASSERT(a_sum_value, sum_valid_o && pending_q |-> sum_o == expected_q)
  `VY_ASSERT(a_sum_latency, sum_valid_o && latency_known_q |-> age_q == latency_q)
  `VY_ASSERT(a_sum_in_time, pending_q |-> age_q <= age_t'(AGE_MAX))
  `VY_ASSERT(a_no_row_in_sum, pending_q |-> !row_valid_i && !start_i)
`endif

endmodule
