// Shared widths, records and settings of the Veery-L1T trigger.
package vy_pkg;

  // Not every build uses every constant of the package.
  /* verilator lint_off UNUSEDPARAM */

  // GEOMETRY
  localparam int unsigned N_LANES = 36;
  localparam int unsigned N_ROWS = 64;
  localparam int unsigned N_FWD_ROWS = 4;  // forward rows on each side
  localparam int unsigned ROW_CENTRAL_FIRST = N_FWD_ROWS;  // 4
  localparam int unsigned ROW_CENTRAL_LAST = N_ROWS - N_FWD_ROWS - 1;  // 59
  localparam int unsigned N_PHI = 72;
  localparam int unsigned N_TOWERS = N_ROWS * N_PHI;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned PHI_W = 7;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned TOWERS_PER_LANE = 2;

  // ROW POSITIONS
  // Centre of every row in units of 0.087 counted from the lower outer edge,
  // minus one half. Forward rows are 3, 5, 7 and 9 units wide going outwards.
  localparam int unsigned ETA_POS_W = 7;
  typedef logic [ETA_POS_W-1:0] eta_pos_t;

  function automatic eta_pos_t eta_position(input int unsigned row);
    case (row)
      0: return eta_pos_t'(4);
      1: return eta_pos_t'(12);
      2: return eta_pos_t'(18);
      3: return eta_pos_t'(22);
      60: return eta_pos_t'(81);
      61: return eta_pos_t'(85);
      62: return eta_pos_t'(91);
      63: return eta_pos_t'(99);
      default: return eta_pos_t'(row + 20);
    endcase
  endfunction

  function automatic logic [N_ROWS-1:0][ETA_POS_W-1:0] eta_position_table();
    logic [N_ROWS-1:0][ETA_POS_W-1:0] table_value;
    for (int unsigned r = 0; r < N_ROWS; r++) table_value[r] = eta_position(r);
    return table_value;
  endfunction

  localparam logic [N_ROWS-1:0][ETA_POS_W-1:0] ETA_POS = eta_position_table();

  // EVENT TIMEBASE
  localparam int unsigned EVENT_CLKS = 81;
  localparam int unsigned PHASE_W = 8;
  localparam int unsigned SKEW_MAX = 4;  // lane header after its nominal one
  localparam int unsigned JITTER_MAX = 2;  // lane header before its nominal one
  localparam int unsigned RX_DELAY = 2;
  localparam int unsigned FRAME_WORDS = 66;
  localparam int unsigned SKEW_FIFO_DEPTH = 16;

  // Phase 0 is the header of the lanes that won the lock. Their nominal
  // header can lie anywhere in their span of JITTER_MAX + SKEW_MAX, so a
  // lane is on time from that many clocks before phase 0 to as many after.
  localparam int unsigned LOCK_SPAN = JITTER_MAX + SKEW_MAX;  // 6
  localparam int unsigned ON_TIME_EARLY = LOCK_SPAN;
  localparam int unsigned ON_TIME_LATE = LOCK_SPAN;
  localparam int unsigned PERIOD_LEAD = ON_TIME_EARLY - RX_DELAY;  // lane period start before phase 0
  localparam int unsigned PHASE_TRAILER = 65;
  localparam int unsigned PHASE_ROW0_DUE = 1 + ON_TIME_LATE + RX_DELAY;  // 9
  localparam int unsigned PHASE_VERDICT = PHASE_TRAILER + ON_TIME_LATE + RX_DELAY + 1;  // 74
  localparam int unsigned PHASE_RELEASE = PHASE_VERDICT + 1;  // 75
  localparam int unsigned LOCK_WINDOW_A = 81;
  localparam int unsigned LOCK_WINDOW_B = 162;
  localparam int unsigned LOCK_RECORD_END = 324;
  localparam int unsigned LOCK_START_MIN = 405;  // q of the first period start

  // LATENCY BUDGET (clocks from a row entering a unit to the same row leaving)
  localparam int unsigned LAT_COND = 3;
  localparam int unsigned LAT_WINLM = 16;  // window 12 incl. flush rows, local max 4
  localparam int unsigned LAT_CALIB = 4;
  localparam int unsigned LAT_SORT_ROW = 4;
  localparam int unsigned LAT_SORT_MERGE = 3;  // last sorted row to event list
  localparam int unsigned LAT_PAIR = 11;  // event list to masses, sums beside
  localparam int unsigned LAT_PAIR_CODES = 8;  // event list to the registered pair codes
  localparam int unsigned LAT_TRIJET = LAT_PAIR - LAT_PAIR_CODES;  // pair codes to trijet counts
  localparam int unsigned LAT_TRIJET_MAX = 2;  // trijet counts to the largest trijet code
  localparam int unsigned LAT_MENU = 1;
  localparam int unsigned LAT_THROTTLE = 1;  // menu result to decision port

  localparam int unsigned LAT_WSUM = 8;  // conditioned row c in to the 9x9 sums of centre row c out
  localparam int unsigned LAT_CLUSTER = LAT_WSUM + 1;  // conditioned row in to candidate slots out
  localparam int unsigned LAT_CLUS_SORT_ROW = 4;  // 36 slots to the top 12 of a row

  localparam int unsigned PHASE_COND_ROW0 = PHASE_RELEASE + LAT_COND;  // 78
  localparam int unsigned PHASE_CAND_ROW0 = PHASE_COND_ROW0 + LAT_WINLM;  // 94
  localparam int unsigned PHASE_CALIB_ROW0 = PHASE_CAND_ROW0 + LAT_CALIB;  // 98
  localparam int unsigned PHASE_SORT_ROW0 = PHASE_CALIB_ROW0 + LAT_SORT_ROW;  // 102
  localparam int unsigned PHASE_LIST = PHASE_SORT_ROW0 + N_ROWS - 1 + LAT_SORT_MERGE;  // 168
  localparam int unsigned PHASE_CLUS_ROW0 = PHASE_COND_ROW0 + LAT_CLUSTER;
  localparam int unsigned PHASE_CLUS_LIST = PHASE_CLUS_ROW0 + LAT_CLUS_SORT_ROW + N_ROWS - 1 +
      LAT_SORT_MERGE;
  localparam int unsigned PHASE_MASS = PHASE_LIST + LAT_PAIR;  // 179
  localparam int unsigned PHASE_MENU = PHASE_MASS + LAT_MENU;  // 180
  localparam int unsigned PHASE_DECISION = PHASE_MENU + LAT_THROTTLE;  // 181

  // The nominal trailer lies from phase 65 - SKEW_MAX to 65 + JITTER_MAX,
  // wherever in its span the lock saw the headers.
  localparam int unsigned LATENCY_L_MIN = PHASE_DECISION - PHASE_TRAILER - JITTER_MAX;  // 114
  localparam int unsigned LATENCY_L_MAX = PHASE_DECISION - PHASE_TRAILER + SKEW_MAX;  // 120

  // FRAME FORMAT
  localparam int unsigned MARKER_W = 8;
  localparam logic [MARKER_W-1:0] HEADER_MARKER = 8'hF7;
  localparam int unsigned HEADER_RESERVED_W = 2;
  localparam int unsigned BCID_W = 12;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned EVNUM_W = 16;
  localparam logic [BCID_W-1:0] ORBIT_DEFAULT = 12'd3564;
  localparam int unsigned BCID_STEP = 9;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PHI_W-1:0] phi_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [BCID_W-1:0] bcid_t;
  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    logic [MARKER_W-1:0] marker;
    logic [HEADER_RESERVED_W-1:0] reserved;
    lane_t lane;
    logic [SLOT_W-1:0] slot;
    bcid_t bcid;
  } header_t;

  // TOWERS
  localparam int unsigned TOWER_ET_W = 10;
  localparam int unsigned HAD_FRAC_W = 3;
  localparam logic [TOWER_ET_W-1:0] TOWER_ET_FULL = 10'd1023;
  localparam logic [TOWER_ET_W-1:0] TOWER_ET_CLAMP = 10'd1022;
  localparam int unsigned SCALE_W = 10;  // 2.8 fixed point
  localparam int unsigned ZS_COUNT_W = 13;  // 0 to 4608
  localparam int unsigned HOT_LEVEL_W = 8;
  typedef logic [TOWER_ET_W-1:0] tower_et_t;

  typedef struct packed {
    logic parity;
    logic sat;
    logic fine_grain;
    logic [HAD_FRAC_W-1:0] had_frac;
    tower_et_t et;
  } tower_t;  // 16 bits, even parity over all bits

  typedef struct packed {
    logic em;  // electromagnetic shape, clear on every zeroed tower
    logic sat;
    tower_et_t et;
  } ctower_t;  // conditioned tower

  typedef tower_t [N_PHI-1:0] tower_row_t;
  typedef ctower_t [N_PHI-1:0] ctower_row_t;

  // Registered copy of a frame-store write of the aligner
  typedef struct packed {
    logic valid;
    row_t row;
    tower_row_t towers;
  } store_write_t;

  // LANE VERDICTS AND QUALITY
  localparam int unsigned VERDICT_CODE_W = 3;

  typedef enum logic [VERDICT_CODE_W-1:0] {
    VERDICT_GOOD     = 3'd0,
    VERDICT_DISABLED = 3'd1,
    VERDICT_LENGTH   = 3'd2,
    VERDICT_HEADER   = 3'd3,
    VERDICT_CRC      = 3'd4,
    VERDICT_OVERFLOW = 3'd5,
    VERDICT_LATE     = 3'd6
  } verdict_e;

  localparam int unsigned N_ERR_KINDS = 5;  // length, header, crc, overflow, late
  localparam int unsigned ERR_KIND_W = $clog2(N_ERR_KINDS);
  localparam int unsigned QFLAG_W = 16;
  localparam int unsigned QF_LANE_ERROR = 0;
  localparam int unsigned QF_LATE = 1;
  localparam int unsigned QF_CRC = 2;
  localparam int unsigned QF_HEADER = 3;
  localparam int unsigned QF_LENGTH = 4;
  localparam int unsigned QF_OVERFLOW = 5;
  localparam int unsigned QF_PARITY = 6;
  localparam int unsigned QF_SATURATED = 7;
  localparam int unsigned QF_AUTO_MASKED = 8;

  typedef struct packed {
    logic [QFLAG_W-1:0] flags;
    logic [N_LANES-1:0] lanes;  // set for every verdict but good
  } quality_t;

  // ROW STREAM
  typedef struct packed {
    bcid_t bcid;
    logic [EVNUM_W-1:0] event_num;
    logic bank;
  } event_tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    row_t row;
    event_tag_t tag;
  } row_ctl_t;

  // JETS
  localparam int unsigned WIN_SUM_W = 17;  // 81 x 1023 = 82863
  localparam int unsigned STRIP_W = 15;  // 27 x 1023 = 27621
  localparam int unsigned RAW_ET_W = 17;
  localparam int unsigned JET_ET_W = 16;
  localparam logic [JET_ET_W-1:0] JET_ET_FULL = 16'hFFFF;
  localparam int unsigned N_SLOTS = 18;
  localparam int unsigned SLOT_SPAN = 4;
  localparam int unsigned N_JETS = 12;
  localparam int unsigned N_PAIRS = 66;
  localparam int unsigned N_ETA_BINS = 16;
  localparam int unsigned N_ET_BINS = 32;
  localparam int unsigned CALIB_BIN_W = $clog2(N_ETA_BINS);
  localparam int unsigned CALIB_MULT_W = 18;  // 1024 is 1.0
  localparam int unsigned CALIB_OFFSET_W = 16;  // two's complement

  typedef logic [RAW_ET_W-1:0] raw_et_t;
  typedef logic [JET_ET_W-1:0] jet_et_t;

  typedef struct packed {
    logic [N_PHI-1:0][WIN_SUM_W-1:0] sum;
    logic [N_PHI-1:0][STRIP_W-1:0] strip_top;
    logic [N_PHI-1:0][STRIP_W-1:0] strip_bottom;
    logic [N_PHI-1:0][STRIP_W-1:0] strip_left;
    logic [N_PHI-1:0][STRIP_W-1:0] strip_right;
    logic [N_PHI-1:0] sat;
  } window_row_t;

  typedef struct packed {
    logic valid;
    logic sat;
    phi_t phi;
    raw_et_t et;
  } cand_t;  // jet candidate before calibration

  typedef struct packed {
    logic valid;
    logic sat;
    phi_t phi;
    jet_et_t et;
  } cjet_t;  // calibrated jet in a row slot

  typedef struct packed {
    logic valid;
    logic sat;
    row_t row;
    phi_t phi;
    jet_et_t et;
  } jet_t;

  typedef cand_t [N_SLOTS-1:0] cand_row_t;
  typedef cjet_t [N_SLOTS-1:0] cjet_row_t;
  typedef jet_t [N_JETS-1:0] jet_list_t;

  typedef struct packed {
    logic [CALIB_MULT_W-1:0]   mult;
    logic [CALIB_OFFSET_W-1:0] offset;
  } calib_entry_t;

  typedef calib_entry_t [N_ET_BINS-1:0] calib_word_t;

  // ELECTRON, PHOTON AND TAU CANDIDATES
  localparam int unsigned N_CLUS_SLOTS = 36;  // one per pair of adjacent phi
  localparam int unsigned CLUS_SLOT_SPAN = 2;
  localparam int unsigned N_CLUS = 12;  // list length of each kind
  localparam int unsigned CLUS_ET_W = 14;
  localparam logic [CLUS_ET_W-1:0] CLUS_ET_FULL = 14'h3FFF;
  localparam int unsigned EG_ISO_W = 15;  // 5x5 sum minus e/gamma ET, at most 23,529
  localparam int unsigned TAU_ISO_W = 17;  // 9x9 sum minus tau ET, at most 73,656
  localparam int unsigned ISO_THR_W = 16;
  localparam int unsigned N_ISO_ET_BINS = 16;
  localparam int unsigned ISO_ET_BIN_W = $clog2(N_ISO_ET_BINS);
  localparam int unsigned N_CLUS_CONDS = 8;
  localparam int unsigned CLUS_SEL_W = $clog2(N_CLUS_CONDS);
  localparam int unsigned CLUS_COUNT_W = 4;  // 0 to 12 in a list
  localparam int unsigned CLUS_FOUND_W = 10;  // found in an event, saturating
  localparam logic [CLUS_FOUND_W-1:0] CLUS_FOUND_MAX = '1;

  typedef logic [CLUS_ET_W-1:0] clus_et_t;

  typedef struct packed {
    logic valid;
    logic sat;
    logic iso;
    phi_t phi;
    clus_et_t et;
  } clus_slot_t;  // candidate in a row slot

  typedef struct packed {
    logic valid;
    logic sat;
    logic iso;
    row_t row;
    phi_t phi;
    clus_et_t et;
  } clus_t;  // listed candidate, 30 bits

  typedef clus_slot_t [N_CLUS_SLOTS-1:0] clus_row_t;
  typedef clus_t [N_CLUS-1:0] clus_list_t;
  typedef logic [N_ETA_BINS-1:0][N_ISO_ET_BINS-1:0][ISO_THR_W-1:0] iso_table_t;

  // SUMS AND MASSES
  localparam int unsigned HT_W = 20;
  localparam int unsigned MHT_W = 21;
  localparam int unsigned MHT2_W = 41;
  localparam int unsigned TRIG_COS_W = 18;
  localparam int unsigned M2_W = 24;
  localparam int unsigned M2_EXP_W = 6;
  localparam int unsigned M2_MANT_W = 18;
  localparam int unsigned M2_BIAS = 16;
  localparam int unsigned DETA_W = 7;
  localparam int unsigned DETA_MAX = 95;  // rows 0 and 63, in units of 0.087
  localparam int unsigned N_HT_THR = 4;
  localparam int unsigned N_MHT_THR = 4;
  localparam int unsigned N_WINDOWS = 8;
  localparam int unsigned HT_SEL_W = $clog2(N_HT_THR);
  localparam int unsigned MHT_SEL_W = $clog2(N_MHT_THR);
  localparam int unsigned WIN_SEL_W = $clog2(N_WINDOWS);
  localparam int unsigned WIN_COUNT_W = 7;  // 0 to 66
  localparam logic [M2_W-1:0] M2_SATURATED = '1;

  typedef logic [M2_W-1:0] m2_code_t;

  // MHT DIRECTION
  // Tangents of 5 to 40 degrees with 20 fraction bits, for the octant bins
  localparam int unsigned N_MHT_TAN = 8;
  localparam int unsigned MHT_TAN_W = 20;
  localparam int unsigned DPHI_W = 6;
  localparam int unsigned DPHI_MAX = 36;  // wrapped column distance
  typedef logic [DPHI_W-1:0] dphi_t;

  // TRIJETS
  localparam int unsigned N_TRIJET_JETS = 6;  // first jets of the list
  localparam int unsigned N_TRIPLETS = 20;
  localparam int unsigned N_TRIJET_WINDOWS = 4;
  localparam int unsigned TRIJET_SEL_W = $clog2(N_TRIJET_WINDOWS);
  localparam int unsigned TRIJET_COUNT_W = 5;  // 0 to 20

  // JET-MHT CONDITIONS
  localparam int unsigned N_JET_MHT_CONDS = 4;
  localparam int unsigned JET_MHT_SEL_W = $clog2(N_JET_MHT_CONDS);
  localparam int unsigned LEAD_W = 4;  // above 12 acts as 12

  // EVENT-LEVEL PILE-UP DENSITY
  // RHO is the mean ET of the central towers of the good lanes, leaving out
  // towers above RHO_CAP, in 4.12 fixed point. The mean is a multiply by
  // ceil(2^36 / (112 * G)) and a shift by 24, which gives floor(4096 * mean)
  // exactly for every sum and G.
  localparam int unsigned RHO_THRESHOLDS = 16;  // c_t for t = 1 to 16
  localparam int unsigned RHO_CAP_W = 4;  // 0 to 15, 0 gives RHO = 0
  localparam int unsigned RHO_TOWERS_PER_LANE =
      TOWERS_PER_LANE * (ROW_CENTRAL_LAST - ROW_CENTRAL_FIRST + 1);  // 112
  localparam int unsigned RHO_COUNT_W = 7;  // towers of one lane, at most 112
  localparam int unsigned RHO_SUM_W = 16;  // at most 60,480
  localparam int unsigned RHO_W = 16;  // at most 15.0
  localparam int unsigned RHO_FRAC_W = 12;
  localparam int unsigned RHO_GOOD_W = 6;  // good lanes, 0 to 36
  localparam int unsigned RHO_RECIP_W = 30;
  localparam int unsigned RHO_RECIP_SHIFT = 24;
  localparam int unsigned RHO_AREA_W = 16;  // 10.6 fixed point
  localparam int unsigned RHO_AREA_FRAC_W = 6;
  localparam int unsigned RHO_TERM_W = 14;  // floor(RHO * area), at most 15,359
  localparam int unsigned ISO_LIMIT_W = 17;  // isolation compares
  localparam int unsigned PHASE_RHO = PHASE_RELEASE + 7;  // RHO valid pulse, 82

  typedef logic [RHO_W-1:0] rho_value_t;
  typedef logic [RHO_AREA_W-1:0] rho_area_t;
  typedef logic [RHO_TERM_W-1:0] rho_term_t;

  // Reciprocal table, entry 0 for no good lane
  function automatic logic [RHO_RECIP_W-1:0] rho_recip(input int unsigned good);
    longint unsigned divisor;
    if (good == 0) return '0;
    divisor = longint'(RHO_TOWERS_PER_LANE) * longint'(good);
    return RHO_RECIP_W'(((64'd1 << (RHO_FRAC_W + RHO_RECIP_SHIFT)) + divisor - 1) / divisor);
  endfunction

  // Row term floor(RHO * area), both unsigned fixed point
  function automatic rho_term_t rho_term(input rho_value_t rho, input rho_area_t area);
    logic [RHO_W+RHO_AREA_W-1:0] product;
    product = (RHO_W + RHO_AREA_W)'(rho) * (RHO_W + RHO_AREA_W)'(area);
    return rho_term_t'(product >> (RHO_FRAC_W + RHO_AREA_FRAC_W));
  endfunction

  // Result of the estimator for one event
  typedef struct packed {
    logic valid;  // one clock at PHASE_RHO
    event_tag_t tag;
    rho_value_t rho;
    logic [RHO_GOOD_W-1:0] good;
  } rho_t;

  typedef struct packed {
    logic [HT_W-1:0] ht;
    logic signed [MHT_W-1:0] mht_x;
    logic signed [MHT_W-1:0] mht_y;
    logic [MHT2_W-1:0] mht2;
    logic [N_HT_THR-1:0] ht_pass;
    logic [N_MHT_THR-1:0] mht_pass;
    phi_t mht_phi;  // column of the MHT direction, 0 for a zero vector
    logic [N_JETS-1:0][DPHI_W-1:0] dphi_mht;  // listed jet to MHT column
  } sums_t;

  typedef struct packed {
    logic [N_PAIRS-1:0][DETA_W-1:0] deta;
    logic [N_PAIRS-1:0][M2_W-1:0] code;
    m2_code_t max_code;
    logic [N_WINDOWS-1:0][WIN_COUNT_W-1:0] win_count;
  } masses_t;

  // Registered pair results of the engine in the clock they are formed
  typedef struct packed {
    logic [N_PAIRS-1:0] valid;
    logic [N_PAIRS-1:0][DETA_W-1:0] deta;
    logic [N_PAIRS-1:0][M2_W-1:0] code;
  } pair_codes_t;

  typedef struct packed {
    logic [N_TRIPLETS-1:0][M2_W-1:0] code;  // 0 for an invalid triplet
    logic [N_TRIJET_WINDOWS-1:0][TRIJET_COUNT_W-1:0] win_count;
  } trijets_t;

  // MENU AND THROTTLE
  localparam int unsigned N_ITEMS = 32;
  localparam int unsigned ITEM_IDX_W = $clog2(N_ITEMS);
  localparam int unsigned N_JET_CONDS = 8;
  localparam int unsigned JET_COUNT_W = 4;  // 0 to 12
  localparam int unsigned JET_SEL_W = $clog2(N_JET_CONDS);
  localparam int unsigned PRESCALE_W = 24;  // 16.8 fixed point
  localparam int unsigned N_BUCKETS = N_ITEMS + 1;  // global bucket is the last
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned DEPTH_W = 24;
  localparam int unsigned LEVEL_W = 24;
  localparam int unsigned COST_W = 21;  // 65535 + 255 x 4608
  localparam int unsigned N_RULES = 4;
  localparam int unsigned COST_BASE_W = 16;
  localparam int unsigned COST_PER_TOWER_W = 8;
  localparam int unsigned RULE_MAX_W = 5;  // 1 to 16
  localparam int unsigned RULE_WINDOW_W = 12;
  localparam int unsigned N_VETO_CAUSES = 4;
  localparam int unsigned VETO_BUSY = 0;
  localparam int unsigned VETO_RULE = 1;
  localparam int unsigned VETO_GLOBAL = 2;
  localparam int unsigned VETO_NO_ITEM = 3;

  typedef struct packed {
    logic valid;
    event_tag_t tag;
    logic accept;
    logic [N_ITEMS-1:0] fired;
    logic [N_ITEMS-1:0] eligible;
    logic [N_VETO_CAUSES-1:0] veto;
  } decision_t;

  // OUTPUT RECORD
  localparam int unsigned REC_W = 64;
  localparam int unsigned REC_WORDS = 60;
  localparam logic [MARKER_W-1:0] REC_MARKER = 8'hA5;
  localparam int unsigned REC_JET_WORD0 = 2;
  localparam int unsigned REC_PAIR_WORD0 = 14;
  localparam int unsigned REC_EG_WORD0 = 47;
  localparam int unsigned REC_TAU_WORD0 = 53;
  localparam int unsigned REC_TOPO_WORD = 59;
  localparam int unsigned REC_TRIJET_COUNT_LSB = 24;  // window t in bits 8t+28:8t+24
  localparam int unsigned REC_TRIJET_COUNT_STRIDE = 8;
  localparam int unsigned REC_MHT_PHI_LSB = 56;  // 62:56
  localparam int unsigned REC_FORMAT_W = 4;
  localparam logic [REC_FORMAT_W-1:0] REC_FORMAT = 4'd4;  // word 0 bits 23:20, RHO in word 9
  localparam int unsigned REC_RHO_WORD = 9;
  localparam int unsigned REC_RHO_LSB = 32;  // 47:32
  localparam int unsigned REC_RHO_GOOD_LSB = 48;  // 53:48

  // SETTINGS (one bank; the control unit holds the staging copy and two banks)
  typedef struct packed {
    jet_et_t et;
    row_t eta_min;
    row_t eta_max;
  } jet_cond_cfg_t;

  typedef struct packed {
    m2_code_t m2_low;
    m2_code_t m2_high;
    logic [DETA_W-1:0] deta_low;
    logic [DETA_W-1:0] deta_high;
  } window_cfg_t;

  typedef struct packed {
    clus_et_t et;
    row_t eta_min;
    row_t eta_max;
    logic iso;  // isolated candidates only
  } clus_cond_cfg_t;

  typedef struct packed {
    m2_code_t m2_low;
    m2_code_t m2_high;
    jet_et_t et_min;  // every jet of the triplet
    logic [DETA_W-1:0] deta_max;  // largest pair dEta of the triplet
  } trijet_window_cfg_t;

  typedef struct packed {
    jet_et_t et;
    row_t eta_min;
    row_t eta_max;
    dphi_t dphi_low;
    dphi_t dphi_high;
    logic [LEAD_W-1:0] lead;  // listed jets looked at, from the top
    logic [MHT_SEL_W-1:0] mht_sel;  // MHT threshold the event must pass
  } jet_mht_cond_cfg_t;

  typedef struct packed {
    logic use_jet;
    logic [JET_SEL_W-1:0] jet_sel;
    logic [JET_COUNT_W-1:0] jet_min;
    logic use_ht;
    logic [HT_SEL_W-1:0] ht_sel;
    logic use_mht;
    logic [MHT_SEL_W-1:0] mht_sel;
    logic use_mass;
    logic [WIN_SEL_W-1:0] win_sel;
    logic [WIN_COUNT_W-1:0] win_min;
    logic use_veto;
    logic [QFLAG_W-1:0] veto_mask;
    logic use_eg;
    logic [CLUS_SEL_W-1:0] eg_sel;
    logic [CLUS_COUNT_W-1:0] eg_min;
    logic use_tau;
    logic [CLUS_SEL_W-1:0] tau_sel;
    logic [CLUS_COUNT_W-1:0] tau_min;
    logic use_trijet;
    logic [TRIJET_SEL_W-1:0] trijet_sel;
    logic [TRIJET_COUNT_W-1:0] trijet_min;
    logic use_jet_mht;
    logic [JET_MHT_SEL_W-1:0] jet_mht_sel;
    logic jet_mht_at_most;  // count at most N instead of at least N
    logic [JET_COUNT_W-1:0] jet_mht_count;
    logic [PRESCALE_W-1:0] prescale;
  } item_cfg_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] credit;
    logic [DEPTH_W-1:0]  depth;
  } bucket_cfg_t;

  typedef struct packed {
    logic enable;
    logic [RULE_MAX_W-1:0] max_accepts;
    logic [RULE_WINDOW_W-1:0] window;
  } rule_cfg_t;

  typedef struct packed {
    // conditioner and hot towers
    logic [N_ROWS-1:0][SCALE_W-1:0] eta_scale;
    tower_et_t zs_threshold;
    logic hot_enable;
    tower_et_t hot_threshold;
    logic [HOT_LEVEL_W-1:0] hot_rise;
    logic [HOT_LEVEL_W-1:0] hot_fall;
    logic [HOT_LEVEL_W-1:0] hot_mask_level;
    logic [HOT_LEVEL_W-1:0] hot_release_level;
    // jet finding and calibration
    tower_et_t seed_threshold;
    row_t seed_row_min;
    row_t seed_row_max;
    logic [N_ROWS-1:0][CALIB_BIN_W-1:0] calib_bin;
    // event-level pile-up
    logic [RHO_CAP_W-1:0] rho_cap;
    logic pu_mode;  // pile-up of jets by RHO, else by the strips
    rho_area_t [N_ROWS-1:0] rho_jet_area;
    rho_area_t [N_ROWS-1:0] rho_eg_area;
    rho_area_t [N_ROWS-1:0] rho_tau_area;
    // electron, photon and tau candidates
    logic [HAD_FRAC_W-1:0] eg_had_frac_max;
    logic eg_fg_veto;
    tower_et_t eg_seed_threshold;
    tower_et_t tau_seed_threshold;
    clus_cond_cfg_t [N_CLUS_CONDS-1:0] eg_cond;
    clus_cond_cfg_t [N_CLUS_CONDS-1:0] tau_cond;
    // sums
    jet_et_t ht_jet_threshold;
    row_t ht_eta_min;
    row_t ht_eta_max;
    logic [N_HT_THR-1:0][HT_W-1:0] ht_threshold;
    logic [N_MHT_THR-1:0][MHT2_W-1:0] mht2_threshold;
    // masses and menu
    window_cfg_t [N_WINDOWS-1:0] window;
    trijet_window_cfg_t [N_TRIJET_WINDOWS-1:0] trijet_window;
    jet_cond_cfg_t [N_JET_CONDS-1:0] jet_cond;
    jet_mht_cond_cfg_t [N_JET_MHT_CONDS-1:0] jet_mht_cond;
    item_cfg_t [N_ITEMS-1:0] item;
    logic [N_ITEMS-1:0] item_mask;
    // throttle
    logic [COST_BASE_W-1:0] cost_base;
    logic [COST_PER_TOWER_W-1:0] cost_per_tower;
    bucket_cfg_t [N_BUCKETS-1:0] bucket;
    rule_cfg_t [N_RULES-1:0] rule;
  } settings_t;

  // SETTINGS PER UNIT
  // Each unit takes its own fields of both banks and nothing else. The field
  // names are those of the bank, so a unit reads settings_i[bank].field.
  typedef struct packed {
    logic hot_enable;
    tower_et_t hot_threshold;
    logic [HOT_LEVEL_W-1:0] hot_rise;
    logic [HOT_LEVEL_W-1:0] hot_fall;
    logic [HOT_LEVEL_W-1:0] hot_mask_level;
    logic [HOT_LEVEL_W-1:0] hot_release_level;
  } hot_settings_t;

  typedef struct packed {
    logic [N_ROWS-1:0][SCALE_W-1:0] eta_scale;
    tower_et_t zs_threshold;
    logic [HAD_FRAC_W-1:0] eg_had_frac_max;
    logic eg_fg_veto;
    hot_settings_t hot;
  } cond_settings_t;

  typedef struct packed {
    tower_et_t seed_threshold;
    row_t seed_row_min;
    row_t seed_row_max;
    logic pu_mode;
    rho_area_t [N_ROWS-1:0] rho_jet_area;
  } finder_settings_t;

  typedef struct packed {
    logic [RHO_CAP_W-1:0] rho_cap;
  } rho_settings_t;

  typedef struct packed {
    logic [N_ROWS-1:0][CALIB_BIN_W-1:0] calib_bin;
  } calib_settings_t;

  typedef struct packed {
    tower_et_t eg_seed_threshold;
    tower_et_t tau_seed_threshold;
    logic [N_ROWS-1:0][CALIB_BIN_W-1:0] calib_bin;
    rho_area_t [N_ROWS-1:0] rho_eg_area;
    rho_area_t [N_ROWS-1:0] rho_tau_area;
  } cluster_settings_t;

  typedef struct packed {
    jet_et_t ht_jet_threshold;
    row_t ht_eta_min;
    row_t ht_eta_max;
    logic [N_HT_THR-1:0][HT_W-1:0] ht_threshold;
    logic [N_MHT_THR-1:0][MHT2_W-1:0] mht2_threshold;
  } sums_settings_t;

  typedef struct packed {
    window_cfg_t [N_WINDOWS-1:0] window;
  } mass_settings_t;

  typedef struct packed {
    trijet_window_cfg_t [N_TRIJET_WINDOWS-1:0] trijet_window;
  } trijet_settings_t;

  typedef struct packed {
    jet_cond_cfg_t [N_JET_CONDS-1:0] jet_cond;
    clus_cond_cfg_t [N_CLUS_CONDS-1:0] eg_cond;
    clus_cond_cfg_t [N_CLUS_CONDS-1:0] tau_cond;
    jet_mht_cond_cfg_t [N_JET_MHT_CONDS-1:0] jet_mht_cond;
    item_cfg_t [N_ITEMS-1:0] item;
    logic [N_ITEMS-1:0] item_mask;
  } menu_settings_t;

  typedef struct packed {
    logic [COST_BASE_W-1:0] cost_base;
    logic [COST_PER_TOWER_W-1:0] cost_per_tower;
    bucket_cfg_t [N_BUCKETS-1:0] bucket;
    rule_cfg_t [N_RULES-1:0] rule;
  } throttle_settings_t;

  // REGISTER BUS
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // Direct table access from the register block (calibration LUT, mask
  // array, hot-tower memory). A request is held until acknowledged.
  localparam int unsigned TBL_ADDR_W = 14;
  typedef struct packed {
    logic req;
    logic write;
    logic [TBL_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic ack;
    logic [31:0] rdata;
  } tbl_rsp_t;

  // Per-event statistics for the counters of the register block.
  typedef struct packed {
    logic valid;
    logic [N_LANES-1:0][VERDICT_CODE_W-1:0] verdict;
  } link_stats_t;

  // Event-level result of the conditioner, held until its next event.
  typedef struct packed {
    logic valid;
    event_tag_t tag;
    quality_t quality;
    logic [ZS_COUNT_W-1:0] zs_count;
  } cond_event_t;

  typedef struct packed {
    logic valid;
    logic [ZS_COUNT_W-1:0] parity_errors;
    logic [ZS_COUNT_W-1:0] saturated;
    logic [ZS_COUNT_W-1:0] masks_set;
    logic [ZS_COUNT_W-1:0] masks_released;
  } cond_stats_t;

  // DEFAULTS
  function automatic settings_t settings_default();
    settings_t s;
    s = settings_t'(0);
    for (int r = 0; r < N_ROWS; r++) begin
      s.eta_scale[r] = SCALE_W'(256);
      s.calib_bin[r] = 4'((r * N_ETA_BINS) / N_ROWS);
    end
    s.hot_threshold = 10'd1000;
    s.hot_rise = 8'd16;
    s.hot_fall = 8'd1;
    s.hot_mask_level = 8'd128;
    s.hot_release_level = 8'd64;
    s.seed_row_max = row_t'(N_ROWS - 1);
    s.ht_eta_max = row_t'(N_ROWS - 1);
    for (int n = 0; n < N_HT_THR; n++) s.ht_threshold[n] = '1;
    for (int n = 0; n < N_MHT_THR; n++) s.mht2_threshold[n] = '1;
    for (int w = 0; w < N_WINDOWS; w++) begin
      s.window[w].m2_high   = '1;
      s.window[w].deta_high = DETA_W'(DETA_MAX);
    end
    for (int c = 0; c < N_JET_CONDS; c++) s.jet_cond[c].eta_max = row_t'(N_ROWS - 1);
    for (int t = 0; t < N_TRIJET_WINDOWS; t++) begin
      s.trijet_window[t].m2_high  = '1;
      s.trijet_window[t].deta_max = DETA_W'(DETA_MAX);
    end
    for (int c = 0; c < N_JET_MHT_CONDS; c++) begin
      s.jet_mht_cond[c].eta_max = row_t'(N_ROWS - 1);
      s.jet_mht_cond[c].dphi_high = DPHI_W'(DPHI_MAX);
      s.jet_mht_cond[c].lead = LEAD_W'(N_JETS);
    end
    s.eg_had_frac_max = '1;
    for (int c = 0; c < N_CLUS_CONDS; c++) begin
      s.eg_cond[c].eta_max  = row_t'(N_ROWS - 1);
      s.tau_cond[c].eta_max = row_t'(N_ROWS - 1);
    end
    for (int i = 0; i < N_ITEMS; i++) s.item[i].prescale = PRESCALE_W'(256);
    for (int n = 0; n < N_RULES; n++) begin
      s.rule[n].max_accepts = RULE_MAX_W'(1);
      s.rule[n].window = RULE_WINDOW_W'(1);
    end
    return s;
  endfunction


  // UNIT VIEWS OF A BANK
  // Each view reads only its own unit's fields of the bank.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cond_settings_t cond_settings(input settings_t s);
    cond_settings_t u;
    u.eta_scale = s.eta_scale;
    u.zs_threshold = s.zs_threshold;
    u.eg_had_frac_max = s.eg_had_frac_max;
    u.eg_fg_veto = s.eg_fg_veto;
    u.hot.hot_enable = s.hot_enable;
    u.hot.hot_threshold = s.hot_threshold;
    u.hot.hot_rise = s.hot_rise;
    u.hot.hot_fall = s.hot_fall;
    u.hot.hot_mask_level = s.hot_mask_level;
    u.hot.hot_release_level = s.hot_release_level;
    return u;
  endfunction

  function automatic finder_settings_t finder_settings(input settings_t s);
    finder_settings_t u;
    u.seed_threshold = s.seed_threshold;
    u.seed_row_min = s.seed_row_min;
    u.seed_row_max = s.seed_row_max;
    u.pu_mode = s.pu_mode;
    u.rho_jet_area = s.rho_jet_area;
    return u;
  endfunction

  function automatic rho_settings_t rho_settings(input settings_t s);
    rho_settings_t u;
    u.rho_cap = s.rho_cap;
    return u;
  endfunction

  function automatic calib_settings_t calib_settings(input settings_t s);
    calib_settings_t u;
    u.calib_bin = s.calib_bin;
    return u;
  endfunction

  function automatic cluster_settings_t cluster_settings(input settings_t s);
    cluster_settings_t u;
    u.eg_seed_threshold = s.eg_seed_threshold;
    u.tau_seed_threshold = s.tau_seed_threshold;
    u.calib_bin = s.calib_bin;
    u.rho_eg_area = s.rho_eg_area;
    u.rho_tau_area = s.rho_tau_area;
    return u;
  endfunction

  function automatic sums_settings_t sums_settings(input settings_t s);
    sums_settings_t u;
    u.ht_jet_threshold = s.ht_jet_threshold;
    u.ht_eta_min = s.ht_eta_min;
    u.ht_eta_max = s.ht_eta_max;
    u.ht_threshold = s.ht_threshold;
    u.mht2_threshold = s.mht2_threshold;
    return u;
  endfunction

  function automatic mass_settings_t mass_settings(input settings_t s);
    mass_settings_t u;
    u.window = s.window;
    return u;
  endfunction

  function automatic trijet_settings_t trijet_settings(input settings_t s);
    trijet_settings_t u;
    u.trijet_window = s.trijet_window;
    return u;
  endfunction

  function automatic menu_settings_t menu_settings(input settings_t s);
    menu_settings_t u;
    u.jet_cond = s.jet_cond;
    u.eg_cond = s.eg_cond;
    u.tau_cond = s.tau_cond;
    u.jet_mht_cond = s.jet_mht_cond;
    u.item = s.item;
    u.item_mask = s.item_mask;
    return u;
  endfunction

  function automatic throttle_settings_t throttle_settings(input settings_t s);
    throttle_settings_t u;
    u.cost_base = s.cost_base;
    u.cost_per_tower = s.cost_per_tower;
    u.bucket = s.bucket;
    u.rule = s.rule;
    return u;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // HELPERS
  // Isolation ET bin of a candidate ET field: two bins below 8, then two per
  // octave, with everything from 768 up (saturated candidates too) in bin 15.
  function automatic logic [ISO_ET_BIN_W-1:0] iso_et_bin(input clus_et_t et);
    int unsigned msb;
    int unsigned bin;
    if (et < clus_et_t'(8)) return ISO_ET_BIN_W'(et >> 2);
    msb = 3;
    for (int b = 4; b < CLUS_ET_W; b++) begin
      if (et[b]) msb = b;
    end
    bin = 2 * (msb - 3) + 2 + 32'(et[msb-1]);
    return (bin > N_ISO_ET_BINS - 1) ? ISO_ET_BIN_W'(N_ISO_ET_BINS - 1) : ISO_ET_BIN_W'(bin);
  endfunction

  function automatic logic [BCID_W-1:0] bcid_add(
      input logic [BCID_W-1:0] bcid, input logic [BCID_W:0] step, input logic [BCID_W-1:0] orbit);
    logic [BCID_W+1:0] sum;
    sum = {2'b00, bcid} + {1'b0, step};
    if (sum >= {2'b00, orbit}) sum = sum - {2'b00, orbit};
    return sum[BCID_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
