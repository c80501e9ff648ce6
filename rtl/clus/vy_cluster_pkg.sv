// Widths and records inside the electron, photon and tau candidate finder.
package vy_cluster_pkg;

  import vy_pkg::*;

  // Not every module of the unit uses every constant.
  /* verilator lint_off UNUSEDPARAM */

  // SUM WIDTHS
  localparam int unsigned ET_MAX = int'(TOWER_ET_FULL);
  localparam int unsigned COL3_W = $clog2(3 * ET_MAX + 1);  // 12
  localparam int unsigned COL5_W = $clog2(5 * ET_MAX + 1);  // 13
  localparam int unsigned EG_ET_W = $clog2(2 * ET_MAX + 1);  // 11
  localparam int unsigned TAU_ET_W = $clog2(9 * ET_MAX + 1);  // 14
  localparam int unsigned BOX_W = $clog2(25 * ET_MAX + 1);  // 15, the 5x5 sum
  localparam int unsigned TAU_LIMIT_W = ISO_THR_W + 1;  // threshold plus tau ET, at most 74,742

  // TIMING (clocks after the row reaches the search)
  localparam int unsigned FIND_LAT = 4;  // seed slots with their sums and ET bins
  localparam int unsigned LINE_LAT = 4;  // threshold lines of the row's eta bin
  localparam int unsigned TAU_READY = 5;  // first clock the 9x9 sums can be compared

  typedef logic [N_ISO_ET_BINS-1:0][ISO_THR_W-1:0] iso_line_t;  // one eta bin of a table

  // A slot pair holds at most one seed, so both kinds share its position.
  typedef struct packed {
    logic eg;
    logic tau;
    logic odd;  // seed on phi 2s+1
  } seed_flags_t;

  typedef struct packed {
    logic eg_sat;
    logic tau_sat;
    logic [EG_ET_W-1:0] eg_et;
    logic [TAU_ET_W-1:0] tau_et;
    logic [BOX_W-1:0] box;
    logic [ISO_ET_BIN_W-1:0] eg_bin;
    logic [ISO_ET_BIN_W-1:0] tau_bin;
  } seed_sums_t;

  typedef struct packed {
    seed_flags_t flags;
    seed_sums_t  sums;
  } seed_slot_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
