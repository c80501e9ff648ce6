// Proof harness for the bounds of one leaky bucket at a small size.
module vy_bucket_formal #(
    parameter int unsigned LEVEL_BITS   = 8,
    parameter int unsigned CREDIT_BITS  = 4,
    parameter int unsigned COST_BITS    = 6,
    parameter int unsigned WINDOW_TICKS = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   tick_i,
    input logic                   charge_i,
    input logic [CREDIT_BITS-1:0] credit_i,
    input logic [ LEVEL_BITS-1:0] depth_i,
    input logic [  COST_BITS-1:0] cost_i
);

  localparam int unsigned SUM_BITS = LEVEL_BITS + $clog2(WINDOW_TICKS) + 1;
  localparam int unsigned COST_MAX = (1 << COST_BITS) - 1;

  typedef logic [SUM_BITS-1:0] sum_t;

  logic enough;

  vy_bucket #(
      .LEVEL_BITS (LEVEL_BITS),
      .DEPTH_BITS (LEVEL_BITS),
      .CREDIT_BITS(CREDIT_BITS),
      .COST_BITS  (COST_BITS)
  ) u_bucket (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tick_i  (tick_i),
      .credit_i(credit_i),
      .depth_i (depth_i),
      .cost_i  (cost_i),
      .charge_i(charge_i),
      .enough_o(enough)
  );

  logic [LEVEL_BITS-1:0] level;

  assign level = u_bucket.level_q;

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // STIMULUS AS THE THROTTLE DRIVES IT
  // Credit and depth stay fixed. An event is open from its tick to its
  // charge, and the charge comes at most once per event, in any clock after
  // its tick and before the next one, and only when the bucket holds the
  // cost. Ticks come at any time and the cost is free.
  logic [CREDIT_BITS-1:0] credit_q;
  logic [ LEVEL_BITS-1:0] depth_q;
  logic                   tick_q = 1'b0;
  logic                   open_q = 1'b0;

  always_ff @(posedge clk_i) begin
    credit_q <= credit_i;
    depth_q  <= depth_i;
    tick_q   <= tick_i;
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (tick_i) begin
      open_q <= 1'b1;
    end else if (charge_i) begin
      open_q <= 1'b0;
    end
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q) begin
      assume (credit_i == credit_q);
      assume (depth_i == depth_q);
    end
    assume (!(tick_i && charge_i));
    if (charge_i) begin
      assume (open_q && enough);
    end
  end

  // CHARGED BYTES OF THE LAST WINDOW_TICKS EVENTS
  // Entry 0 collects the charge of the event whose tick came last.
  sum_t [WINDOW_TICKS-1:0] charged_q;
  sum_t                    window_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
    end else if (tick_i) begin
      charged_q <= {charged_q[WINDOW_TICKS-2:0], sum_t'(0)};
    end else if (charge_i) begin
      charged_q[0] <= charged_q[0] + sum_t'(cost_i);
    end
  end

  // Running sums over the newest j + 1 events. The bound on every one of
  // them, not only on the whole window, is what makes the proof inductive.
  sum_t [WINDOW_TICKS-1:0] recent_sum;

  always_comb begin
    recent_sum[0] = charged_q[0];
    for (int j = 1; j < WINDOW_TICKS; j++) begin
      recent_sum[j] = recent_sum[j-1] + charged_q[j];
    end
  end

  assign window_sum = recent_sum[WINDOW_TICKS-1];

  // PROPERTIES
  logic [LEVEL_BITS-1:0] level_q;
  logic                  charge_q = 1'b0;

  always_ff @(posedge clk_i) begin
    level_q  <= level;
    charge_q <= charge_i;
  end

  always_comb begin
    if (!first_q && rst_ni) begin
      assert (level <= depth_i);
      if (tick_q) begin
        assert (level <= depth_q);
      end
      if (charge_q) begin
        assert (level <= level_q);
      end
      assert (window_sum <= sum_t'(credit_i) * sum_t'(WINDOW_TICKS) + sum_t'(depth_i));
      for (int j = 0; j < WINDOW_TICKS; j++) begin
        assert (sum_t'(level) + recent_sum[j] <= sum_t'(credit_i) * sum_t'(j + 1) + sum_t'(depth_i));
        assert (charged_q[j] <= sum_t'(COST_MAX));
      end
      if (open_q) begin
        assert (charged_q[0] == '0);
      end
    end
  end

  // COVERS
  // The window bound is met tightly only after refills, so show both. The
  // throttle charges two or more clocks after the tick, so show that too.
  always_comb begin
    if (!first_q && rst_ni) begin
      cover (charge_i && cost_i != '0 && level == depth_i);
      cover (charge_i && cost_i != '0 && !tick_q);
      cover (window_sum > sum_t'(depth_i) && depth_i != '0 && charge_q);
    end
  end

endmodule
