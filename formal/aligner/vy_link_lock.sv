// Stand-in for the lock search in the aligner proof, with every output free.
module vy_link_lock
  import vy_pkg::*;
  import vy_link_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                search_i,
    input  logic                restart_i,
    input  logic  [N_LANES-1:0] lane_enable_i,
    input  bcid_t               orbit_i,
    input  logic  [N_LANES-1:0] header_i,
    input  logic  [N_LANES-1:0] header_good_i,
    input  bcid_t [N_LANES-1:0] bcid_i,
    input  logic  [N_LANES-1:0] frame_end_i,
    input  logic  [N_LANES-1:0] frame_good_i,
    output logic  [    Q_W-1:0] q_o,
    output logic                decide_o,
    output logic                lock_o,
    output logic  [    H_W-1:0] phase0_h_o,
    output bcid_t               bcid_o
);

  // The proof script turns these undriven nets into values chosen anew in
  // every clock, so the properties hold for any lock outcome at any time.
  logic [Q_W-1:0] free_q;
  logic free_decide;
  logic free_lock;
  logic [H_W-1:0] free_h;
  bcid_t free_bcid;

  assign q_o = free_q;
  assign decide_o = free_decide;
  assign lock_o = free_lock;
  assign phase0_h_o = free_h;
  assign bcid_o = free_bcid;

endmodule
