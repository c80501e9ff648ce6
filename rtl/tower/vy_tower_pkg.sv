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

endpackage
