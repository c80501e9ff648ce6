// Register offsets of the APB block and the staging word layout.
package vy_reg_pkg;

  import vy_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h5659_0104;  // "VY", version 1.4

  // CONTROL AND STATUS
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CONTROL = 16'h0004;
  localparam logic [15:0] REG_RESYNC = 16'h0008;
  localparam logic [15:0] REG_COMMIT = 16'h000C;
  localparam logic [15:0] REG_STATUS = 16'h0010;
  localparam logic [15:0] REG_LANE_ENABLE_LO = 16'h0014;
  localparam logic [15:0] REG_LANE_ENABLE_HI = 16'h0018;
  localparam logic [15:0] REG_SLOT = 16'h001C;
  localparam logic [15:0] REG_ORBIT = 16'h0020;
  localparam logic [15:0] REG_CFG_ERROR_LO = 16'h0024;
  localparam logic [15:0] REG_CFG_ERROR_HI = 16'h0028;
  localparam logic [15:0] REG_COUNTER_CLEAR = 16'h002C;
  localparam logic [15:0] REG_HOT_CLEAR = 16'h0030;
  localparam logic [15:0] REG_SPY_CONTROL = 16'h0034;
  localparam logic [15:0] REG_SPY_BCID = 16'h0038;
  localparam logic [15:0] REG_SPY_STATUS = 16'h003C;
  localparam logic [15:0] REG_SPY_EVENT = 16'h0040;
  localparam logic [15:0] REG_SPY_ADDR = 16'h0044;
  localparam logic [15:0] REG_SPY_DATA = 16'h0048;

  localparam int unsigned CONTROL_RUN = 0;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_LOCKED = 1;
  localparam int unsigned STATUS_SEARCHING = 2;
  localparam int unsigned STATUS_COMMIT_PENDING = 3;
  localparam int unsigned STATUS_ACTIVE_BANK = 4;
  localparam int unsigned SPY_CONTROL_ARM = 0;
  localparam int unsigned SPY_CONTROL_MODE = 1;
  localparam int unsigned SPY_STATUS_ARMED = 0;
  localparam int unsigned SPY_STATUS_CAPTURED = 1;
  localparam int unsigned SPY_STATUS_BCID = 16;  // 27:16
  localparam int unsigned SPY_ADDR_W = 13;

  // COUNTERS
  localparam logic [15:0] REG_LANE_ERR_BASE = 16'h0400;  // + 0x20 * lane + 4 * kind
  localparam int unsigned LANE_ERR_W = 16;

  localparam logic [15:0] REG_PARITY_ERRORS = 16'h0900;
  localparam logic [15:0] REG_SATURATED_TOWERS = 16'h0904;
  localparam logic [15:0] REG_MASKS_SET = 16'h0908;
  localparam logic [15:0] REG_MASKS_RELEASED = 16'h090C;
  localparam logic [15:0] REG_EVENTS_DECIDED = 16'h0910;
  localparam logic [15:0] REG_EVENTS_ACCEPTED = 16'h0914;
  localparam logic [15:0] REG_RECORDS_DROPPED = 16'h0918;
  localparam logic [15:0] REG_VETO_BASE = 16'h0920;  // + 4 * cause
  localparam logic [15:0] REG_ITEM_FIRED_BASE = 16'h0A00;  // + 4 * item
  localparam logic [15:0] REG_ITEM_ACCEPTED_BASE = 16'h0A80;  // + 4 * item

  // STAGING SETTINGS
  localparam logic [15:0] STAGE_BASE = 16'h1000;
  localparam int unsigned STAGE_WORDS = 1024;
  localparam int unsigned STAGE_IDX_W = 10;

  localparam logic [15:0] REG_ETA_SCALE_BASE = 16'h1000;  // + 4 * row
  localparam logic [15:0] REG_CALIB_BIN_BASE = 16'h1100;  // + 4 * row
  localparam logic [15:0] REG_ZS_THRESHOLD = 16'h1200;
  localparam logic [15:0] REG_HOT_ENABLE = 16'h1204;
  localparam logic [15:0] REG_HOT_THRESHOLD = 16'h1208;
  localparam logic [15:0] REG_HOT_RISE = 16'h120C;
  localparam logic [15:0] REG_HOT_FALL = 16'h1210;
  localparam logic [15:0] REG_HOT_MASK_LEVEL = 16'h1214;
  localparam logic [15:0] REG_HOT_RELEASE_LEVEL = 16'h1218;
  localparam logic [15:0] REG_SEED_THRESHOLD = 16'h121C;
  localparam logic [15:0] REG_HT_JET_THRESHOLD = 16'h1220;
  localparam logic [15:0] REG_HT_ETA_MIN = 16'h1224;
  localparam logic [15:0] REG_HT_ETA_MAX = 16'h1228;
  localparam logic [15:0] REG_ITEM_MASK = 16'h122C;
  localparam logic [15:0] REG_COST_BASE = 16'h1230;
  localparam logic [15:0] REG_COST_PER_TOWER = 16'h1234;
  localparam logic [15:0] REG_EG_SEED_THRESHOLD = 16'h1238;
  localparam logic [15:0] REG_TAU_SEED_THRESHOLD = 16'h123C;
  localparam logic [15:0] REG_HT_THRESHOLD_BASE = 16'h1240;  // + 4 * n
  localparam logic [15:0] REG_MHT2_THRESHOLD_BASE = 16'h1260;  // + 8 * n, LO then HI
  localparam logic [15:0] REG_EG_HAD_FRAC_MAX = 16'h1280;
  localparam logic [15:0] REG_EG_FG_VETO = 16'h1284;
  localparam logic [15:0] REG_SEED_ROW_MIN = 16'h1288;
  localparam logic [15:0] REG_SEED_ROW_MAX = 16'h128C;
  localparam logic [15:0] REG_RHO_CAP = 16'h1290;
  localparam logic [15:0] REG_PU_MODE = 16'h1294;
  localparam logic [15:0] REG_WINDOW_BASE = 16'h1300;  // + 0x10 * window
  localparam logic [15:0] REG_JET_COND_BASE = 16'h1380;  // + 0x10 * condition
  localparam logic [15:0] REG_ITEM_BASE = 16'h1400;  // + 0x10 * item
  localparam logic [15:0] REG_BUCKET_BASE = 16'h1600;  // + 8 * bucket
  localparam logic [15:0] REG_EG_COND_BASE = 16'h1720;  // + 4 * condition
  localparam logic [15:0] REG_TAU_COND_BASE = 16'h1740;  // + 4 * condition
  localparam logic [15:0] REG_RULE_BASE = 16'h1780;  // + 4 * rule
  localparam logic [15:0] REG_ITEM_TOPO_BASE = 16'h1800;  // + 4 * item
  localparam logic [15:0] REG_TRIJET_WINDOW_BASE = 16'h1880;  // + 0x10 * window
  localparam logic [15:0] REG_JET_MHT_BASE = 16'h18C0;  // + 8 * condition
  localparam logic [15:0] REG_RHO_JET_AREA_BASE = 16'h1900;  // + 4 * row
  localparam logic [15:0] REG_RHO_EG_AREA_BASE = 16'h1A00;  // + 4 * row
  localparam logic [15:0] REG_RHO_TAU_AREA_BASE = 16'h1B00;  // + 4 * row

  localparam int unsigned MHT2_STRIDE = 8;
  localparam int unsigned MHT2_LO = 0;
  localparam int unsigned MHT2_HI = 4;
  localparam int unsigned WINDOW_STRIDE = 16;
  localparam int unsigned JET_COND_STRIDE = 16;
  localparam int unsigned ITEM_STRIDE = 16;
  localparam int unsigned BUCKET_STRIDE = 8;
  localparam int unsigned TRIJET_WINDOW_STRIDE = 16;
  localparam int unsigned JET_MHT_STRIDE = 8;

  // word offsets inside a record
  localparam int unsigned WINDOW_M2_LOW = 0;
  localparam int unsigned WINDOW_M2_HIGH = 4;
  localparam int unsigned WINDOW_DETA_LOW = 8;
  localparam int unsigned WINDOW_DETA_HIGH = 12;
  localparam int unsigned JET_COND_ET = 0;
  localparam int unsigned JET_COND_ETA_MIN = 4;
  localparam int unsigned JET_COND_ETA_MAX = 8;
  localparam int unsigned ITEM_TERMS = 0;
  localparam int unsigned ITEM_VETO_MASK = 4;
  localparam int unsigned ITEM_PRESCALE = 8;
  localparam int unsigned ITEM_CLUSTER = 12;
  localparam int unsigned BUCKET_CREDIT = 0;
  localparam int unsigned BUCKET_DEPTH = 4;
  localparam int unsigned TRIJET_M2_LOW = 0;
  localparam int unsigned TRIJET_M2_HIGH = 4;
  localparam int unsigned TRIJET_ET_MIN = 8;
  localparam int unsigned TRIJET_DETA_MAX = 12;
  localparam int unsigned JET_MHT_COND = 0;
  localparam int unsigned JET_MHT_RANGE = 4;

  // ITEM_TERMS fields
  localparam int unsigned TERMS_USE_JET = 0;
  localparam int unsigned TERMS_USE_HT = 1;
  localparam int unsigned TERMS_USE_MHT = 2;
  localparam int unsigned TERMS_USE_MASS = 3;
  localparam int unsigned TERMS_USE_VETO = 4;
  localparam int unsigned TERMS_JET_SEL = 8;  // 10:8
  localparam int unsigned TERMS_JET_MIN = 12;  // 15:12
  localparam int unsigned TERMS_HT_SEL = 16;  // 17:16
  localparam int unsigned TERMS_MHT_SEL = 18;  // 19:18
  localparam int unsigned TERMS_WIN_SEL = 20;  // 22:20
  localparam int unsigned TERMS_WIN_MIN = 24;  // 30:24

  // ITEM_CLUSTER fields
  localparam int unsigned CLUSTER_USE_EG = 0;
  localparam int unsigned CLUSTER_USE_TAU = 1;
  localparam int unsigned CLUSTER_EG_SEL = 4;  // 6:4
  localparam int unsigned CLUSTER_EG_MIN = 8;  // 11:8
  localparam int unsigned CLUSTER_TAU_SEL = 12;  // 14:12
  localparam int unsigned CLUSTER_TAU_MIN = 16;  // 19:16

  // ITEM_TOPO fields
  localparam int unsigned TOPO_USE_TRIJET = 0;
  localparam int unsigned TOPO_USE_JET_MHT = 1;
  localparam int unsigned TOPO_JET_MHT_AT_MOST = 2;
  localparam int unsigned TOPO_TRIJET_SEL = 4;  // 5:4
  localparam int unsigned TOPO_TRIJET_MIN = 8;  // 12:8
  localparam int unsigned TOPO_JET_MHT_SEL = 16;  // 17:16
  localparam int unsigned TOPO_JET_MHT_N = 20;  // 23:20

  // JET_MHT_COND fields
  localparam int unsigned JMHT_COND_ET = 0;  // 15:0
  localparam int unsigned JMHT_COND_LEAD = 16;  // 19:16
  localparam int unsigned JMHT_COND_MHT_SEL = 24;  // 25:24

  // JET_MHT_RANGE fields
  localparam int unsigned JMHT_RANGE_ETA_MIN = 0;  // 5:0
  localparam int unsigned JMHT_RANGE_ETA_MAX = 8;  // 13:8
  localparam int unsigned JMHT_RANGE_DPHI_LOW = 16;  // 21:16
  localparam int unsigned JMHT_RANGE_DPHI_HIGH = 24;  // 29:24

  // EG_COND and TAU_COND fields
  localparam int unsigned CLUS_COND_ET = 0;  // 13:0
  localparam int unsigned CLUS_COND_ISO = 15;
  localparam int unsigned CLUS_COND_ETA_MIN = 16;  // 21:16
  localparam int unsigned CLUS_COND_ETA_MAX = 24;  // 29:24

  // RULE fields
  localparam int unsigned RULE_ENABLE = 0;
  localparam int unsigned RULE_MAX_ACCEPTS = 8;  // 12:8
  localparam int unsigned RULE_WINDOW = 16;  // 27:16

  // TABLE WINDOWS
  localparam logic [15:0] MASK_WINDOW_BASE = 16'h2000;  // + 16 * row + 4 * w
  localparam logic [15:0] LUT_WINDOW_BASE = 16'h4000;  // + 256 * bin + 8 * etbin + 4 * k
  localparam logic [15:0] EG_ISO_WINDOW_BASE = 16'h5000;  // + 64 * bin + 4 * isobin
  localparam logic [15:0] TAU_ISO_WINDOW_BASE = 16'h5400;  // + 64 * bin + 4 * isobin
  localparam logic [15:0] HOT_WINDOW_BASE = 16'h8000;  // + 512 * row + 4 * phi
  localparam int unsigned MASK_WORDS_PER_ROW = 3;

  // window address fields (byte address bits)
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned MASK_WORD_W = 2;  // 3:2 word in row
  localparam int unsigned MASK_ROW_LSB = WORD_LSB + MASK_WORD_W;  // 9:4 row
  localparam int unsigned MASK_ENTRY_W = MASK_WORD_W + ROW_W;  // tbl addr row * 4 + w
  localparam int unsigned LUT_ENTRY_W = 10;  // tbl addr bin * 64 + etbin * 2 + k
  localparam int unsigned ISO_ENTRY_W = 9;  // tbl addr kind * 256 + bin * 16 + isobin
  localparam int unsigned HOT_ROW_LSB = WORD_LSB + PHI_W;  // 14:9 row, 8:2 phi
  localparam int unsigned HOT_ENTRY_W = PHI_W + ROW_W;  // tbl addr row * 128 + phi

  // DECODE
  localparam int unsigned CTRL_IDX_W = 5;
  localparam int unsigned CTRL_WORDS = 19;
  localparam int unsigned COUNTER_IDX_W = 10;
  localparam logic [15:0] COUNTER_END = 16'h0B00;
  localparam logic [15:0] STAGE_END = 16'h2000;
  localparam logic [15:0] MASK_WINDOW_END = 16'h2400;
  localparam logic [15:0] LUT_WINDOW_END = 16'h5000;
  localparam logic [15:0] ISO_WINDOW_END = 16'h5800;
  localparam logic [16:0] HOT_WINDOW_END = 17'h1_0000;  // 64 rows fill the top half

  typedef enum logic [3:0] {
    REGION_NONE    = 4'd0,
    REGION_CTRL    = 4'd1,
    REGION_COUNTER = 4'd2,
    REGION_STAGE   = 4'd3,
    REGION_MASK    = 4'd4,
    REGION_LUT     = 4'd5,
    REGION_HOT     = 4'd6,
    REGION_SPY     = 4'd7,
    REGION_ISO     = 4'd8
  } region_e;

  typedef enum logic [2:0] {
    APB_IDLE   = 3'd0,
    APB_DECODE = 3'd1,
    APB_EXEC   = 3'd2,
    APB_TABLE  = 3'd3,
    APB_READ   = 3'd4,
    APB_DONE   = 3'd5
  } apb_state_e;

  // Word index of a counter, relative to the first lane counter
  function automatic logic [COUNTER_IDX_W-1:0] counter_index(input logic [15:0] offset);
    return COUNTER_IDX_W'((offset - REG_LANE_ERR_BASE) >> 2);
  endfunction

  localparam logic [COUNTER_IDX_W-1:0] CNT_PARITY = counter_index(REG_PARITY_ERRORS);
  localparam logic [COUNTER_IDX_W-1:0] CNT_SATURATED = counter_index(REG_SATURATED_TOWERS);
  localparam logic [COUNTER_IDX_W-1:0] CNT_MASKS_SET = counter_index(REG_MASKS_SET);
  localparam logic [COUNTER_IDX_W-1:0] CNT_MASKS_RELEASED = counter_index(REG_MASKS_RELEASED);
  localparam logic [COUNTER_IDX_W-1:0] CNT_DECIDED = counter_index(REG_EVENTS_DECIDED);
  localparam logic [COUNTER_IDX_W-1:0] CNT_ACCEPTED = counter_index(REG_EVENTS_ACCEPTED);
  localparam logic [COUNTER_IDX_W-1:0] CNT_DROPPED = counter_index(REG_RECORDS_DROPPED);
  localparam logic [COUNTER_IDX_W-1:0] CNT_VETO = counter_index(REG_VETO_BASE);
  localparam logic [COUNTER_IDX_W-1:0] CNT_ITEM_FIRED = counter_index(REG_ITEM_FIRED_BASE);
  localparam logic [COUNTER_IDX_W-1:0] CNT_ITEM_ACCEPTED = counter_index(REG_ITEM_ACCEPTED_BASE);

  function automatic logic counter_mapped(input logic [COUNTER_IDX_W-1:0] index);
    logic [COUNTER_IDX_W-1:0] lane;
    lane = index >> 3;
    if (index < CNT_PARITY)
      return (lane < COUNTER_IDX_W'(N_LANES)) && (index[2:0] < 3'(N_ERR_KINDS));
    if (index >= CNT_PARITY && index <= CNT_DROPPED) return 1'b1;
    if (index >= CNT_VETO && index < CNT_VETO + COUNTER_IDX_W'(N_VETO_CAUSES)) return 1'b1;
    if (index >= CNT_ITEM_FIRED && index < CNT_ITEM_ACCEPTED + COUNTER_IDX_W'(N_ITEMS)) return 1'b1;
    return 1'b0;
  endfunction

  typedef logic [STAGE_WORDS-1:0][31:0] stage_words_t;

  function automatic int unsigned stage_index(input logic [15:0] offset);
    return 32'(offset - STAGE_BASE) >> 2;
  endfunction

  function automatic int unsigned record_index(input logic [15:0] base, input int unsigned stride,
                                               input int unsigned n, input int unsigned field);
    return stage_index(base + 16'(stride * n + field));
  endfunction

  // ITEM_TERMS, ITEM_VETO_MASK, ITEM_PRESCALE, ITEM_CLUSTER and ITEM_TOPO of one item
  function automatic logic [4:0][31:0] item_words(input item_cfg_t item);
    logic [4:0][31:0] t;
    t = '0;
    t[0][TERMS_USE_JET] = item.use_jet;
    t[0][TERMS_USE_HT] = item.use_ht;
    t[0][TERMS_USE_MHT] = item.use_mht;
    t[0][TERMS_USE_MASS] = item.use_mass;
    t[0][TERMS_USE_VETO] = item.use_veto;
    t[0][TERMS_JET_SEL+:JET_SEL_W] = item.jet_sel;
    t[0][TERMS_JET_MIN+:JET_COUNT_W] = item.jet_min;
    t[0][TERMS_HT_SEL+:HT_SEL_W] = item.ht_sel;
    t[0][TERMS_MHT_SEL+:MHT_SEL_W] = item.mht_sel;
    t[0][TERMS_WIN_SEL+:WIN_SEL_W] = item.win_sel;
    t[0][TERMS_WIN_MIN+:WIN_COUNT_W] = item.win_min;
    t[1] = 32'(item.veto_mask);
    t[2] = 32'(item.prescale);
    t[3][CLUSTER_USE_EG] = item.use_eg;
    t[3][CLUSTER_USE_TAU] = item.use_tau;
    t[3][CLUSTER_EG_SEL+:CLUS_SEL_W] = item.eg_sel;
    t[3][CLUSTER_EG_MIN+:CLUS_COUNT_W] = item.eg_min;
    t[3][CLUSTER_TAU_SEL+:CLUS_SEL_W] = item.tau_sel;
    t[3][CLUSTER_TAU_MIN+:CLUS_COUNT_W] = item.tau_min;
    t[4][TOPO_USE_TRIJET] = item.use_trijet;
    t[4][TOPO_USE_JET_MHT] = item.use_jet_mht;
    t[4][TOPO_JET_MHT_AT_MOST] = item.jet_mht_at_most;
    t[4][TOPO_TRIJET_SEL+:TRIJET_SEL_W] = item.trijet_sel;
    t[4][TOPO_TRIJET_MIN+:TRIJET_COUNT_W] = item.trijet_min;
    t[4][TOPO_JET_MHT_SEL+:JET_MHT_SEL_W] = item.jet_mht_sel;
    t[4][TOPO_JET_MHT_N+:JET_COUNT_W] = item.jet_mht_count;
    return t;
  endfunction

  function automatic logic [1:0][31:0] jet_mht_words(input jet_mht_cond_cfg_t cond);
    logic [1:0][31:0] t;
    t = '0;
    t[0][JMHT_COND_ET+:JET_ET_W] = cond.et;
    t[0][JMHT_COND_LEAD+:LEAD_W] = cond.lead;
    t[0][JMHT_COND_MHT_SEL+:MHT_SEL_W] = cond.mht_sel;
    t[1][JMHT_RANGE_ETA_MIN+:ROW_W] = cond.eta_min;
    t[1][JMHT_RANGE_ETA_MAX+:ROW_W] = cond.eta_max;
    t[1][JMHT_RANGE_DPHI_LOW+:DPHI_W] = cond.dphi_low;
    t[1][JMHT_RANGE_DPHI_HIGH+:DPHI_W] = cond.dphi_high;
    return t;
  endfunction

  function automatic jet_mht_cond_cfg_t jet_mht_from_words(input logic [1:0][31:0] t);
    jet_mht_cond_cfg_t cond;
    cond.et = t[0][JMHT_COND_ET+:JET_ET_W];
    cond.lead = t[0][JMHT_COND_LEAD+:LEAD_W];
    cond.mht_sel = t[0][JMHT_COND_MHT_SEL+:MHT_SEL_W];
    cond.eta_min = t[1][JMHT_RANGE_ETA_MIN+:ROW_W];
    cond.eta_max = t[1][JMHT_RANGE_ETA_MAX+:ROW_W];
    cond.dphi_low = t[1][JMHT_RANGE_DPHI_LOW+:DPHI_W];
    cond.dphi_high = t[1][JMHT_RANGE_DPHI_HIGH+:DPHI_W];
    return cond;
  endfunction

  function automatic logic [31:0] clus_cond_word(input clus_cond_cfg_t cond);
    logic [31:0] t;
    t = '0;
    t[CLUS_COND_ET+:CLUS_ET_W] = cond.et;
    t[CLUS_COND_ISO] = cond.iso;
    t[CLUS_COND_ETA_MIN+:ROW_W] = cond.eta_min;
    t[CLUS_COND_ETA_MAX+:ROW_W] = cond.eta_max;
    return t;
  endfunction

  function automatic clus_cond_cfg_t clus_cond_from_word(input logic [31:0] t);
    clus_cond_cfg_t cond;
    cond.et = t[CLUS_COND_ET+:CLUS_ET_W];
    cond.iso = t[CLUS_COND_ISO];
    cond.eta_min = t[CLUS_COND_ETA_MIN+:ROW_W];
    cond.eta_max = t[CLUS_COND_ETA_MAX+:ROW_W];
    return cond;
  endfunction

  function automatic logic [31:0] rule_word(input rule_cfg_t rule);
    logic [31:0] t;
    t = '0;
    t[RULE_ENABLE] = rule.enable;
    t[RULE_MAX_ACCEPTS+:RULE_MAX_W] = rule.max_accepts;
    t[RULE_WINDOW+:RULE_WINDOW_W] = rule.window;
    return t;
  endfunction

  // STAGING WORD LAYOUT
  function automatic stage_words_t stage_from_settings(input settings_t s);
    stage_words_t w;
    for (int i = 0; i < STAGE_WORDS; i++) w[i] = '0;
    for (int r = 0; r < N_ROWS; r++) begin
      w[stage_index(REG_ETA_SCALE_BASE)+r] = 32'(s.eta_scale[r]);
      w[stage_index(REG_CALIB_BIN_BASE)+r] = 32'(s.calib_bin[r]);
      w[stage_index(REG_RHO_JET_AREA_BASE)+r] = 32'(s.rho_jet_area[r]);
      w[stage_index(REG_RHO_EG_AREA_BASE)+r] = 32'(s.rho_eg_area[r]);
      w[stage_index(REG_RHO_TAU_AREA_BASE)+r] = 32'(s.rho_tau_area[r]);
    end
    w[stage_index(REG_ZS_THRESHOLD)] = 32'(s.zs_threshold);
    w[stage_index(REG_HOT_ENABLE)] = 32'(s.hot_enable);
    w[stage_index(REG_HOT_THRESHOLD)] = 32'(s.hot_threshold);
    w[stage_index(REG_HOT_RISE)] = 32'(s.hot_rise);
    w[stage_index(REG_HOT_FALL)] = 32'(s.hot_fall);
    w[stage_index(REG_HOT_MASK_LEVEL)] = 32'(s.hot_mask_level);
    w[stage_index(REG_HOT_RELEASE_LEVEL)] = 32'(s.hot_release_level);
    w[stage_index(REG_SEED_THRESHOLD)] = 32'(s.seed_threshold);
    w[stage_index(REG_SEED_ROW_MIN)] = 32'(s.seed_row_min);
    w[stage_index(REG_SEED_ROW_MAX)] = 32'(s.seed_row_max);
    w[stage_index(REG_RHO_CAP)] = 32'(s.rho_cap);
    w[stage_index(REG_PU_MODE)] = 32'(s.pu_mode);
    w[stage_index(REG_HT_JET_THRESHOLD)] = 32'(s.ht_jet_threshold);
    w[stage_index(REG_HT_ETA_MIN)] = 32'(s.ht_eta_min);
    w[stage_index(REG_HT_ETA_MAX)] = 32'(s.ht_eta_max);
    w[stage_index(REG_ITEM_MASK)] = 32'(s.item_mask);
    w[stage_index(REG_COST_BASE)] = 32'(s.cost_base);
    w[stage_index(REG_COST_PER_TOWER)] = 32'(s.cost_per_tower);
    w[stage_index(REG_EG_SEED_THRESHOLD)] = 32'(s.eg_seed_threshold);
    w[stage_index(REG_TAU_SEED_THRESHOLD)] = 32'(s.tau_seed_threshold);
    w[stage_index(REG_EG_HAD_FRAC_MAX)] = 32'(s.eg_had_frac_max);
    w[stage_index(REG_EG_FG_VETO)] = 32'(s.eg_fg_veto);
    for (int n = 0; n < N_HT_THR; n++) begin
      w[stage_index(REG_HT_THRESHOLD_BASE)+n] = 32'(s.ht_threshold[n]);
    end
    for (int n = 0; n < N_MHT_THR; n++) begin
      w[record_index(REG_MHT2_THRESHOLD_BASE, MHT2_STRIDE, n, MHT2_LO)] = s.mht2_threshold[n][31:0];
      w[record_index(REG_MHT2_THRESHOLD_BASE, MHT2_STRIDE, n, MHT2_HI)] =
          32'(s.mht2_threshold[n][MHT2_W-1:32]);
    end
    for (int n = 0; n < N_WINDOWS; n++) begin
      w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_M2_LOW)] = 32'(s.window[n].m2_low);
      w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_M2_HIGH)] = 32'(s.window[n].m2_high);
      w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_DETA_LOW)] =
          32'(s.window[n].deta_low);
      w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_DETA_HIGH)] =
          32'(s.window[n].deta_high);
    end
    for (int n = 0; n < N_JET_CONDS; n++) begin
      w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ET)] = 32'(s.jet_cond[n].et);
      w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ETA_MIN)] =
          32'(s.jet_cond[n].eta_min);
      w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ETA_MAX)] =
          32'(s.jet_cond[n].eta_max);
    end
    for (int n = 0; n < N_ITEMS; n++) begin
      logic [4:0][31:0] t;
      t = item_words(s.item[n]);
      w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_TERMS)] = t[0];
      w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_VETO_MASK)] = t[1];
      w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_PRESCALE)] = t[2];
      w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_CLUSTER)] = t[3];
      w[stage_index(REG_ITEM_TOPO_BASE)+n] = t[4];
    end
    for (int n = 0; n < N_TRIJET_WINDOWS; n++) begin
      w[record_index(REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_M2_LOW)] =
          32'(s.trijet_window[n].m2_low);
      w[record_index(REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_M2_HIGH)] =
          32'(s.trijet_window[n].m2_high);
      w[record_index(REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_ET_MIN)] =
          32'(s.trijet_window[n].et_min);
      w[record_index(REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_DETA_MAX)] =
          32'(s.trijet_window[n].deta_max);
    end
    for (int c = 0; c < N_JET_MHT_CONDS; c++) begin
      logic [1:0][31:0] t;
      t = jet_mht_words(s.jet_mht_cond[c]);
      w[record_index(REG_JET_MHT_BASE, JET_MHT_STRIDE, c, JET_MHT_COND)] = t[0];
      w[record_index(REG_JET_MHT_BASE, JET_MHT_STRIDE, c, JET_MHT_RANGE)] = t[1];
    end
    for (int n = 0; n < N_BUCKETS; n++) begin
      w[record_index(REG_BUCKET_BASE, BUCKET_STRIDE, n, BUCKET_CREDIT)] = 32'(s.bucket[n].credit);
      w[record_index(REG_BUCKET_BASE, BUCKET_STRIDE, n, BUCKET_DEPTH)]  = 32'(s.bucket[n].depth);
    end
    for (int c = 0; c < N_CLUS_CONDS; c++) begin
      w[stage_index(REG_EG_COND_BASE)+c]  = clus_cond_word(s.eg_cond[c]);
      w[stage_index(REG_TAU_COND_BASE)+c] = clus_cond_word(s.tau_cond[c]);
    end
    for (int n = 0; n < N_RULES; n++) begin
      w[stage_index(REG_RULE_BASE)+n] = rule_word(s.rule[n]);
    end
    return w;
  endfunction

  function automatic settings_t settings_from_stage(input stage_words_t w);
    settings_t s;
    s = settings_t'(0);
    for (int r = 0; r < N_ROWS; r++) begin
      s.eta_scale[r] = w[stage_index(REG_ETA_SCALE_BASE)+r][SCALE_W-1:0];
      s.calib_bin[r] = w[stage_index(REG_CALIB_BIN_BASE)+r][CALIB_BIN_W-1:0];
      s.rho_jet_area[r] = w[stage_index(REG_RHO_JET_AREA_BASE)+r][RHO_AREA_W-1:0];
      s.rho_eg_area[r] = w[stage_index(REG_RHO_EG_AREA_BASE)+r][RHO_AREA_W-1:0];
      s.rho_tau_area[r] = w[stage_index(REG_RHO_TAU_AREA_BASE)+r][RHO_AREA_W-1:0];
    end
    s.zs_threshold = w[stage_index(REG_ZS_THRESHOLD)][TOWER_ET_W-1:0];
    s.hot_enable = w[stage_index(REG_HOT_ENABLE)][0];
    s.hot_threshold = w[stage_index(REG_HOT_THRESHOLD)][TOWER_ET_W-1:0];
    s.hot_rise = w[stage_index(REG_HOT_RISE)][HOT_LEVEL_W-1:0];
    s.hot_fall = w[stage_index(REG_HOT_FALL)][HOT_LEVEL_W-1:0];
    s.hot_mask_level = w[stage_index(REG_HOT_MASK_LEVEL)][HOT_LEVEL_W-1:0];
    s.hot_release_level = w[stage_index(REG_HOT_RELEASE_LEVEL)][HOT_LEVEL_W-1:0];
    s.seed_threshold = w[stage_index(REG_SEED_THRESHOLD)][TOWER_ET_W-1:0];
    s.seed_row_min = w[stage_index(REG_SEED_ROW_MIN)][ROW_W-1:0];
    s.seed_row_max = w[stage_index(REG_SEED_ROW_MAX)][ROW_W-1:0];
    s.rho_cap = w[stage_index(REG_RHO_CAP)][RHO_CAP_W-1:0];
    s.pu_mode = w[stage_index(REG_PU_MODE)][0];
    s.ht_jet_threshold = w[stage_index(REG_HT_JET_THRESHOLD)][JET_ET_W-1:0];
    s.ht_eta_min = w[stage_index(REG_HT_ETA_MIN)][ROW_W-1:0];
    s.ht_eta_max = w[stage_index(REG_HT_ETA_MAX)][ROW_W-1:0];
    s.item_mask = w[stage_index(REG_ITEM_MASK)];
    s.cost_base = w[stage_index(REG_COST_BASE)][COST_BASE_W-1:0];
    s.cost_per_tower = w[stage_index(REG_COST_PER_TOWER)][COST_PER_TOWER_W-1:0];
    s.eg_seed_threshold = w[stage_index(REG_EG_SEED_THRESHOLD)][TOWER_ET_W-1:0];
    s.tau_seed_threshold = w[stage_index(REG_TAU_SEED_THRESHOLD)][TOWER_ET_W-1:0];
    s.eg_had_frac_max = w[stage_index(REG_EG_HAD_FRAC_MAX)][HAD_FRAC_W-1:0];
    s.eg_fg_veto = w[stage_index(REG_EG_FG_VETO)][0];
    for (int n = 0; n < N_HT_THR; n++) begin
      s.ht_threshold[n] = w[stage_index(REG_HT_THRESHOLD_BASE)+n][HT_W-1:0];
    end
    for (int n = 0; n < N_MHT_THR; n++) begin
      s.mht2_threshold[n] = {
        w[record_index(REG_MHT2_THRESHOLD_BASE, MHT2_STRIDE, n, MHT2_HI)][MHT2_W-33:0],
        w[record_index(REG_MHT2_THRESHOLD_BASE, MHT2_STRIDE, n, MHT2_LO)]
      };
    end
    for (int n = 0; n < N_WINDOWS; n++) begin
      s.window[n].m2_low =
          w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_M2_LOW)][M2_W-1:0];
      s.window[n].m2_high =
          w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_M2_HIGH)][M2_W-1:0];
      s.window[n].deta_low =
          w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_DETA_LOW)][DETA_W-1:0];
      s.window[n].deta_high =
          w[record_index(REG_WINDOW_BASE, WINDOW_STRIDE, n, WINDOW_DETA_HIGH)][DETA_W-1:0];
    end
    for (int n = 0; n < N_JET_CONDS; n++) begin
      s.jet_cond[n].et =
          w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ET)][JET_ET_W-1:0];
      s.jet_cond[n].eta_min =
          w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ETA_MIN)][ROW_W-1:0];
      s.jet_cond[n].eta_max =
          w[record_index(REG_JET_COND_BASE, JET_COND_STRIDE, n, JET_COND_ETA_MAX)][ROW_W-1:0];
    end
    for (int n = 0; n < N_ITEMS; n++) begin
      logic [31:0] t;
      t = w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_TERMS)];
      s.item[n].use_jet = t[TERMS_USE_JET];
      s.item[n].use_ht = t[TERMS_USE_HT];
      s.item[n].use_mht = t[TERMS_USE_MHT];
      s.item[n].use_mass = t[TERMS_USE_MASS];
      s.item[n].use_veto = t[TERMS_USE_VETO];
      s.item[n].jet_sel = t[TERMS_JET_SEL+:JET_SEL_W];
      s.item[n].jet_min = t[TERMS_JET_MIN+:JET_COUNT_W];
      s.item[n].ht_sel = t[TERMS_HT_SEL+:HT_SEL_W];
      s.item[n].mht_sel = t[TERMS_MHT_SEL+:MHT_SEL_W];
      s.item[n].win_sel = t[TERMS_WIN_SEL+:WIN_SEL_W];
      s.item[n].win_min = t[TERMS_WIN_MIN+:WIN_COUNT_W];
      s.item[n].veto_mask =
          w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_VETO_MASK)][QFLAG_W-1:0];
      s.item[n].prescale =
          w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_PRESCALE)][PRESCALE_W-1:0];
      t = w[record_index(REG_ITEM_BASE, ITEM_STRIDE, n, ITEM_CLUSTER)];
      s.item[n].use_eg = t[CLUSTER_USE_EG];
      s.item[n].use_tau = t[CLUSTER_USE_TAU];
      s.item[n].eg_sel = t[CLUSTER_EG_SEL+:CLUS_SEL_W];
      s.item[n].eg_min = t[CLUSTER_EG_MIN+:CLUS_COUNT_W];
      s.item[n].tau_sel = t[CLUSTER_TAU_SEL+:CLUS_SEL_W];
      s.item[n].tau_min = t[CLUSTER_TAU_MIN+:CLUS_COUNT_W];
      t = w[stage_index(REG_ITEM_TOPO_BASE)+n];
      s.item[n].use_trijet = t[TOPO_USE_TRIJET];
      s.item[n].use_jet_mht = t[TOPO_USE_JET_MHT];
      s.item[n].jet_mht_at_most = t[TOPO_JET_MHT_AT_MOST];
      s.item[n].trijet_sel = t[TOPO_TRIJET_SEL+:TRIJET_SEL_W];
      s.item[n].trijet_min = t[TOPO_TRIJET_MIN+:TRIJET_COUNT_W];
      s.item[n].jet_mht_sel = t[TOPO_JET_MHT_SEL+:JET_MHT_SEL_W];
      s.item[n].jet_mht_count = t[TOPO_JET_MHT_N+:JET_COUNT_W];
    end
    for (int n = 0; n < N_TRIJET_WINDOWS; n++) begin
      s.trijet_window[n].m2_low = w[record_index(
          REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_M2_LOW)][M2_W-1:0];
      s.trijet_window[n].m2_high = w[record_index(
          REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_M2_HIGH)][M2_W-1:0];
      s.trijet_window[n].et_min = w[record_index(
          REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_ET_MIN)][JET_ET_W-1:0];
      s.trijet_window[n].deta_max = w[record_index(
          REG_TRIJET_WINDOW_BASE, TRIJET_WINDOW_STRIDE, n, TRIJET_DETA_MAX)][DETA_W-1:0];
    end
    for (int c = 0; c < N_JET_MHT_CONDS; c++) begin
      s.jet_mht_cond[c] = jet_mht_from_words({
        w[record_index(REG_JET_MHT_BASE, JET_MHT_STRIDE, c, JET_MHT_RANGE)],
        w[record_index(REG_JET_MHT_BASE, JET_MHT_STRIDE, c, JET_MHT_COND)]
      });
    end
    for (int n = 0; n < N_BUCKETS; n++) begin
      s.bucket[n].credit =
          w[record_index(REG_BUCKET_BASE, BUCKET_STRIDE, n, BUCKET_CREDIT)][CREDIT_W-1:0];
      s.bucket[n].depth =
          w[record_index(REG_BUCKET_BASE, BUCKET_STRIDE, n, BUCKET_DEPTH)][DEPTH_W-1:0];
    end
    for (int c = 0; c < N_CLUS_CONDS; c++) begin
      s.eg_cond[c]  = clus_cond_from_word(w[stage_index(REG_EG_COND_BASE)+c]);
      s.tau_cond[c] = clus_cond_from_word(w[stage_index(REG_TAU_COND_BASE)+c]);
    end
    for (int n = 0; n < N_RULES; n++) begin
      logic [31:0] t;
      t = w[stage_index(REG_RULE_BASE)+n];
      s.rule[n].enable = t[RULE_ENABLE];
      s.rule[n].max_accepts = t[RULE_MAX_ACCEPTS+:RULE_MAX_W];
      s.rule[n].window = t[RULE_WINDOW+:RULE_WINDOW_W];
    end
    return s;
  endfunction

  // Reset values and implemented bits of every staging word. A word with no
  // implemented bit is unmapped.
  localparam stage_words_t STAGE_RESET = stage_from_settings(settings_default());
  localparam stage_words_t STAGE_IMPL = stage_from_settings(~settings_t'(0));

endpackage
