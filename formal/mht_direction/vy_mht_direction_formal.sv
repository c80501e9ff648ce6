// Proof harness of the MHT direction at a reduced component width.
module vy_mht_direction_formal
  import vy_pkg::*;
#(
    parameter int unsigned COMPONENT_W = 12
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          valid_i,
    input logic signed [COMPONENT_W-1:0] x_i,
    input logic signed [COMPONENT_W-1:0] y_i
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned FRACTION_BITS = 20;
  localparam int unsigned CROSS_W = COMPONENT_W + FRACTION_BITS + 2;
  localparam int unsigned N_TANGENTS = 8;

  typedef logic signed [COMPONENT_W-1:0] component_t;
  typedef logic signed [CROSS_W-1:0] cross_t;

  // Tangents of 5 to 40 degrees as the specification lists them
  localparam cross_t [N_TANGENTS-1:0] TANGENT = {
    cross_t'(879860),
    cross_t'(734221),
    cross_t'(605396),
    cross_t'(488959),
    cross_t'(381650),
    cross_t'(280965),
    cross_t'(184892),
    cross_t'(91739)
  };

  logic valid;
  phi_t phi;

  vy_mht_direction #(
      .COMPONENT_W(COMPONENT_W)
  ) u_direction (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .x_i    (x_i),
      .y_i    (y_i),
      .valid_o(valid),
      .phi_o  (phi)
  );

  // RESET AT THE START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // REFERENCE
  // The rules of the specification on the unswapped folded vector, with the
  // full cross-products y * 2^20 and x * tan compared.
  component_t [LATENCY:1] x_q;
  component_t [LATENCY:1] y_q;

  always_ff @(posedge clk_i) begin
    x_q <= {x_q[LATENCY-1:1], x_i};
    y_q <= {y_q[LATENCY-1:1], y_i};
  end

  function automatic phi_t reference_phi(input component_t x, input component_t y);
    cross_t vx;
    cross_t vy;
    cross_t fx;
    cross_t fy;
    int quadrant;
    int column;
    vx = cross_t'(x);
    vy = cross_t'(y);
    if (vx == 0 && vy == 0) begin
      return '0;
    end
    if (vx > 0 && vy >= 0) begin
      quadrant = 0;
      fx = vx;
      fy = vy;
    end else if (vx <= 0 && vy > 0) begin
      quadrant = 1;
      fx = vy;
      fy = -vx;
    end else if (vx < 0 && vy <= 0) begin
      quadrant = 2;
      fx = -vx;
      fy = -vy;
    end else begin
      quadrant = 3;
      fx = -vy;
      fy = vx;
    end
    column = 0;
    if (fy < fx) begin
      for (int k = 0; k < N_TANGENTS; k++) begin
        if ((fy <<< FRACTION_BITS) >= fx * TANGENT[k]) column++;
      end
    end else begin
      column = 9;
      for (int k = 0; k < N_TANGENTS; k++) begin
        if ((fx <<< FRACTION_BITS) <= fy * TANGENT[k]) column++;
      end
    end
    return PHI_W'(18 * quadrant + column);
  endfunction

  phi_t expected;

  assign expected = reference_phi(x_q[LATENCY], y_q[LATENCY]);

  // PROPERTIES
  always_comb begin
    if (!first_q && valid) begin
      assert (phi == expected);
      assert (phi < PHI_W'(N_PHI));
    end
  end

  // COVERS
  // The first and last column of every octant, each side of a tangent line
  // within one unit of the smaller component, the zero vector and the most
  // negative component. A vector exactly on a tangent line needs a component that is
  // a multiple of 2^18, which the reduced width does not reach.
  localparam component_t MOST_NEGATIVE = component_t'(1) <<< (COMPONENT_W - 1);
  localparam cross_t ONE_UNIT = cross_t'(1) <<< FRACTION_BITS;

  logic just_above_line;
  logic just_below_line;

  always_comb begin
    cross_t ax;
    cross_t ay;
    cross_t minor;
    cross_t major;
    cross_t distance;
    ax = cross_t'(x_q[LATENCY]);
    ay = cross_t'(y_q[LATENCY]);
    ax = ax < 0 ? -ax : ax;
    ay = ay < 0 ? -ay : ay;
    minor = ay < ax ? ay : ax;
    major = ay < ax ? ax : ay;
    just_above_line = 1'b0;
    just_below_line = 1'b0;
    for (int k = 0; k < N_TANGENTS; k++) begin
      distance = (minor <<< FRACTION_BITS) - major * TANGENT[k];
      if (distance > 0 && distance < ONE_UNIT) just_above_line = 1'b1;
      if (distance < 0 && distance > -ONE_UNIT) just_below_line = 1'b1;
    end
  end

  always_comb begin
    if (!first_q && valid) begin
      cover (phi == PHI_W'(0) && x_q[LATENCY] != '0);
      cover (phi == PHI_W'(8));
      cover (phi == PHI_W'(9));
      cover (phi == PHI_W'(17));
      cover (phi == PHI_W'(18));
      cover (phi == PHI_W'(26));
      cover (phi == PHI_W'(27));
      cover (phi == PHI_W'(35));
      cover (phi == PHI_W'(36));
      cover (phi == PHI_W'(44));
      cover (phi == PHI_W'(45));
      cover (phi == PHI_W'(53));
      cover (phi == PHI_W'(54));
      cover (phi == PHI_W'(62));
      cover (phi == PHI_W'(63));
      cover (phi == PHI_W'(71));
      cover (just_above_line);
      cover (just_below_line);
      cover (x_q[LATENCY] == '0 && y_q[LATENCY] == '0);
      cover (x_q[LATENCY] == MOST_NEGATIVE && y_q[LATENCY] == MOST_NEGATIVE);
      cover (x_q[LATENCY] == '0 && y_q[LATENCY] == MOST_NEGATIVE);
    end
  end

endmodule
