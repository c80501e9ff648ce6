// Proof harness for the row positions of the listed jets of the pair-mass engine.
module vy_pair_positions_formal
  import vy_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input mass_settings_t [1:0] settings_i,
    input logic                 list_valid_i,
    input event_tag_t           list_tag_i,
    input jet_list_t            list_i
);

  logic       masses_valid;
  event_tag_t masses_tag;
  masses_t    masses;

  // Lists arrive at any clock, closer than the event spacing as well.
  vy_pair_mass u_mass (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .settings_i    (settings_i),
      .list_valid_i  (list_valid_i),
      .list_tag_i    (list_tag_i),
      .list_i        (list_i),
      .masses_valid_o(masses_valid),
      .masses_tag_o  (masses_tag),
      .masses_o      (masses)
  );

  function automatic logic [DETA_W-1:0] reference_deta(input jet_t a, input jet_t b);
    int position_a;
    int position_b;
    position_a = int'(eta_position(32'(a.row)));
    position_b = int'(eta_position(32'(b.row)));
    if (!(a.valid && b.valid)) begin
      return '0;
    end
    return DETA_W'((position_a > position_b) ? position_a - position_b : position_b - position_a);
  endfunction

  // RESET
  // The reset is asserted in the first clock and free after it, so resets in
  // traffic are covered as well.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // LOAD SINCE RESET
  // The positions hold their reset value exactly while no list has been
  // taken since the last reset.
  logic loaded_q;
  logic ever_loaded_q = 1'b0;
  logic reset_after_load_q = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (list_valid_i) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && list_valid_i) begin
      ever_loaded_q <= 1'b1;
    end
    if (!rst_ni && ever_loaded_q) begin
      reset_after_load_q <= 1'b1;
    end
  end

  // PROPERTIES
  // A jet beside a position not loaded since reset is never valid, and a
  // valid jet carries the position of its own row. Each pair's dEta index
  // then follows from the captured list alone and is 0 for an invalid pair,
  // so the reset value of the positions never reaches a pair.
  jet_list_t list;

  assign list = u_mass.list_q;

  always_comb begin
    if (!first_q) begin
      for (int j = 0; j < N_JETS; j++) begin
        assert (loaded_q || !list[j].valid);
        if (list[j].valid) begin
          assert (u_mass.position_q[j] == eta_position(32'(list[j].row)));
        end
      end
    end
  end

  for (genvar i = 0; i < N_JETS - 1; i++) begin : g_first
    for (genvar j = i + 1; j < N_JETS; j++) begin : g_second
      always_comb begin
        if (!first_q) begin
          assert (u_mass.g_first[i].g_second[j].u_pair.deta_index ==
                  reference_deta(list[i], list[j]));
        end
      end
    end
  end

  // COVERS
  // The widest dEta of a valid pair, an invalid pair of two different rows
  // beside a valid jet, and a list taken again after a reset in traffic.
  logic [DETA_W-1:0] deta_widest;
  logic [DETA_W-1:0] deta_mixed;

  assign deta_widest = u_mass.g_first[0].g_second[N_JETS-1].u_pair.deta_index;
  assign deta_mixed  = u_mass.g_first[0].g_second[1].u_pair.deta_index;

  always_comb begin
    if (!first_q && rst_ni) begin
      cover (deta_widest == DETA_W'(DETA_MAX));
      cover (list[0].valid && !list[1].valid && (list[0].row != list[1].row) && (deta_mixed == '0));
      cover (reset_after_load_q && loaded_q && list[0].valid);
    end
  end

endmodule
