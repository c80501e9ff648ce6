// Cover points of the MHT direction and the jet angles.
`include "vy_assert.svh"

module vy_energy_sums_cover
  import vy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    // Only the valid bits and columns of the list and the MHT fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sums_settings_t [1:0] settings_i,
    input logic                 list_valid_i,
    input event_tag_t           list_tag_i,
    input jet_list_t            list_i,
    input logic                 sums_valid_o,
    input event_tag_t           sums_tag_o,
    input sums_t                sums_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned N_OCTANTS = 8;
  localparam int unsigned OCTANT_COLUMNS = N_PHI / N_OCTANTS;

  typedef logic signed [MHT_W-1:0] component_t;
  typedef logic [MHT_W-1:0] magnitude_t;

  // LIST AT THE SUMS
  // Lists may come on any clock, so the valid bits and columns travel
  // beside the sums pipeline.
  logic [LAT_PAIR:1][N_JETS-1:0] valid_q;
  phi_t [LAT_PAIR:1][N_JETS-1:0] phi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      phi_q   <= '0;
    end else begin
      for (int k = 0; k < N_JETS; k++) begin
        valid_q[1][k] <= list_valid_i && list_i[k].valid;
        phi_q[1][k]   <= list_i[k].phi;
      end
      for (int s = 2; s <= LAT_PAIR; s++) begin
        valid_q[s] <= valid_q[s-1];
        phi_q[s]   <= phi_q[s-1];
      end
    end
  end

  // DIRECTION
  component_t                 mht_x;
  component_t                 mht_y;
  logic                       zero_vector;
  magnitude_t                 abs_x;
  magnitude_t                 abs_y;
  logic                       below_diagonal;
  logic       [N_OCTANTS-1:0] octant;

  assign mht_x = sums_o.mht_x;
  assign mht_y = sums_o.mht_y;
  assign zero_vector = mht_x == '0 && mht_y == '0;
  assign abs_x = mht_x < 0 ? magnitude_t'(-mht_x) : magnitude_t'(mht_x);
  assign abs_y = mht_y < 0 ? magnitude_t'(-mht_y) : magnitude_t'(mht_y);

  // Quadrants 0 and 2 compare |Y| with |X|, quadrants 1 and 3 the other way.
  always_comb begin
    if ((mht_x > 0 && mht_y >= 0) || (mht_x < 0 && mht_y <= 0)) begin
      below_diagonal = abs_y < abs_x;
    end else begin
      below_diagonal = abs_x < abs_y;
    end
    for (int o = 0; o < N_OCTANTS; o++) begin
      octant[o] = sums_valid_o && !zero_vector && sums_o.mht_phi >= PHI_W'(OCTANT_COLUMNS * o)
          && sums_o.mht_phi < PHI_W'(OCTANT_COLUMNS * (o + 1));
    end
  end

  `VY_COVER(c_octant0, octant[0])
  `VY_COVER(c_octant1, octant[1])
  `VY_COVER(c_octant2, octant[2])
  `VY_COVER(c_octant3, octant[3])
  `VY_COVER(c_octant4, octant[4])
  `VY_COVER(c_octant5, octant[5])
  `VY_COVER(c_octant6, octant[6])
  `VY_COVER(c_octant7, octant[7])
  `VY_COVER(c_below_diagonal, sums_valid_o && !zero_vector && below_diagonal)
  `VY_COVER(c_on_or_above_diagonal, sums_valid_o && !zero_vector && !below_diagonal)
  `VY_COVER(c_positive_x_axis, sums_valid_o && mht_x > 0 && mht_y == 0)
  `VY_COVER(c_positive_y_axis, sums_valid_o && mht_x == 0 && mht_y > 0)
  `VY_COVER(c_negative_x_axis, sums_valid_o && mht_x < 0 && mht_y == 0)
  `VY_COVER(c_negative_y_axis, sums_valid_o && mht_x == 0 && mht_y < 0)
  `VY_COVER(c_diagonal, sums_valid_o && !zero_vector && abs_x == abs_y)
  `VY_COVER(c_zero_vector_with_jets, sums_valid_o && zero_vector && valid_q[LAT_PAIR] != '0)

  // JET ANGLES
  logic dphi_zero;
  logic dphi_largest;
  logic wrapped;

  always_comb begin
    phi_t difference;
    dphi_zero = 1'b0;
    dphi_largest = 1'b0;
    wrapped = 1'b0;
    for (int k = 0; k < N_JETS; k++) begin
      difference = (phi_q[LAT_PAIR][k] > sums_o.mht_phi) ? phi_q[LAT_PAIR][k] - sums_o.mht_phi
                                                         : sums_o.mht_phi - phi_q[LAT_PAIR][k];
      if (sums_valid_o && valid_q[LAT_PAIR][k]) begin
        if (sums_o.dphi_mht[k] == '0) dphi_zero = 1'b1;
        if (sums_o.dphi_mht[k] == DPHI_W'(DPHI_MAX)) dphi_largest = 1'b1;
        if (difference > PHI_W'(DPHI_MAX)) wrapped = 1'b1;
      end
    end
  end

  `VY_COVER(c_dphi_zero, dphi_zero)
  `VY_COVER(c_dphi_largest, dphi_largest)
  `VY_COVER(c_jet_wrapped_across_column0, wrapped)

endmodule

bind vy_energy_sums vy_energy_sums_cover u_cover (.*);
