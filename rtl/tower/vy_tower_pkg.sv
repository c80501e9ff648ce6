// Local widths, table layouts and helpers of the tower conditioner.
package vy_tower_pkg;

  import vy_pkg::*;

  // CONDITIONER
  localparam int unsigned LANE_OF_PHI_SHIFT = $clog2(TOWERS_PER_LANE);
  localparam int unsigned PRODUCT_W = TOWER_ET_W + SCALE_W;
  localparam int unsigned SCALE_FRAC_W = 8;
  localparam int unsigned ROW_COUNT_W = $clog2(N_PHI + 1);  // towers of one row

  // MANUAL MASK TABLE (addr = row * 4 + word)
  localparam int unsigned MASK_WORD_W = 32;
  localparam int unsigned MASK_WORDS = (N_PHI + MASK_WORD_W - 1) / MASK_WORD_W;
  localparam int unsigned MASK_WORD_SEL_W = 2;
  localparam int unsigned MASK_ROW_ADDR_W = $clog2(N_ROWS);

  // HOT-TOWER MEMORY (addr = row * 128 + phi)
  localparam int unsigned HOT_COUNT_W = 8;
  localparam logic [HOT_COUNT_W-1:0] HOT_COUNT_MAX = '1;
  localparam int unsigned HOT_BANKS = 2;  // by row parity
  localparam int unsigned HOT_BANK_DEPTH = N_ROWS / HOT_BANKS;
  localparam int unsigned HOT_BANK_ADDR_W = $clog2(HOT_BANK_DEPTH);
  localparam int unsigned HOT_PHI_ADDR_W = 7;
  localparam int unsigned HOT_WRITE_DELAY = 3;  // read to write-back, must be odd

  typedef struct packed {
    logic mask;
    logic [HOT_COUNT_W-1:0] count;
  } hot_entry_t;

  typedef hot_entry_t [N_PHI-1:0] hot_row_t;

  localparam int unsigned HOT_ROW_W = $bits(hot_row_t);

  // Number of set bits among the towers of one row, as an adder tree.
  function automatic logic [ROW_COUNT_W-1:0] count_towers(input logic [N_PHI-1:0] bits);
    logic [N_PHI/3-1:0][1:0] level0;
    logic [N_PHI/6-1:0][2:0] level1;
    logic [N_PHI/12-1:0][3:0] level2;
    logic [N_PHI/24-1:0][4:0] level3;
    logic [ROW_COUNT_W-1:0] total;

    for (int i = 0; i < N_PHI / 3; i++) begin
      level0[i] = 2'(bits[3*i]) + 2'(bits[3*i+1]) + 2'(bits[3*i+2]);
    end
    for (int i = 0; i < N_PHI / 6; i++) begin
      level1[i] = 3'(level0[2*i]) + 3'(level0[2*i+1]);
    end
    for (int i = 0; i < N_PHI / 12; i++) begin
      level2[i] = 4'(level1[2*i]) + 4'(level1[2*i+1]);
    end
    for (int i = 0; i < N_PHI / 24; i++) begin
      level3[i] = 5'(level2[2*i]) + 5'(level2[2*i+1]);
    end
    total = '0;
    for (int i = 0; i < N_PHI / 24; i++) begin
      total = total + ROW_COUNT_W'(level3[i]);
    end
    return total;
  endfunction

endpackage
