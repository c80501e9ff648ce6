#ifndef VY_L1T_REGS_H
#define VY_L1T_REGS_H

/* Byte offsets on the APB bus. Every register is 32 bits. */
/* A _RESET value is given where the reset value is not zero. */

/* CONTROL AND STATUS */
#define VY_ID                      0x0000u
#define VY_CONTROL                 0x0004u
#define VY_RESYNC                  0x0008u
#define VY_COMMIT                  0x000Cu
#define VY_STATUS                  0x0010u
#define VY_LANE_ENABLE_LO          0x0014u
#define VY_LANE_ENABLE_HI          0x0018u
#define VY_SLOT                    0x001Cu
#define VY_ORBIT                   0x0020u
#define VY_CFG_ERROR_LO            0x0024u
#define VY_CFG_ERROR_HI            0x0028u
#define VY_COUNTER_CLEAR           0x002Cu
#define VY_HOT_CLEAR               0x0030u
#define VY_SPY_CONTROL             0x0034u
#define VY_SPY_BCID                0x0038u
#define VY_SPY_STATUS              0x003Cu
#define VY_SPY_EVENT               0x0040u
#define VY_SPY_ADDR                0x0044u
#define VY_SPY_DATA                0x0048u

#define VY_ID_VALUE                0x56590104u

#define VY_RESYNC_MASK             0x1u
#define VY_COMMIT_MASK             0x1u
#define VY_COUNTER_CLEAR_MASK      0x1u
#define VY_HOT_CLEAR_MASK          0x1u
#define VY_LANE_ENABLE_HI_MASK     0xFu
#define VY_SLOT_MASK               0xFu
#define VY_ORBIT_MASK              0xFFFu
#define VY_CFG_ERROR_HI_MASK       0x1u
#define VY_SPY_BCID_MASK           0xFFFu
#define VY_SPY_EVENT_MASK          0xFFFFu
#define VY_SPY_ADDR_MASK           0x1FFFu

#define VY_CONTROL_RUN             (1u << 0)
#define VY_STATUS_INIT_DONE        (1u << 0)
#define VY_STATUS_LOCKED           (1u << 1)
#define VY_STATUS_SEARCHING        (1u << 2)
#define VY_STATUS_COMMIT_PENDING   (1u << 3)
#define VY_STATUS_ACTIVE_BANK      (1u << 4)

#define VY_SPY_CONTROL_ARM         (1u << 0)
#define VY_SPY_CONTROL_MODE        (1u << 1)
#define VY_SPY_STATUS_ARMED        (1u << 0)
#define VY_SPY_STATUS_CAPTURED     (1u << 1)
#define VY_SPY_STATUS_BCID(x)      (((x) >> 16) & 0xFFFu)

#define VY_LANE_ENABLE_LO_RESET    0xFFFFFFFFu
#define VY_LANE_ENABLE_HI_RESET    0x0000000Fu
#define VY_ORBIT_RESET             3564u

/* SIZES */
#define VY_N_LANES                 36u
#define VY_N_ROWS                  64u
#define VY_N_PHI                   72u
#define VY_N_ITEMS                 32u
#define VY_N_BUCKETS               33u
#define VY_N_HT_THRESHOLDS         4u
#define VY_N_MHT2_THRESHOLDS       4u
#define VY_N_WINDOWS               8u
#define VY_N_JET_CONDS             8u
#define VY_N_CLUS_CONDS            8u
#define VY_N_RULES                 4u
#define VY_N_TRIJET_WINDOWS        4u
#define VY_N_JET_MHT_CONDS         4u
#define VY_N_ERR_KINDS             5u
#define VY_N_VETO_CAUSES           4u
#define VY_N_MASK_WORDS            3u
#define VY_N_ETA_BINS              16u
#define VY_N_ET_BINS               32u
#define VY_N_ISO_ET_BINS           16u

/* COUNTERS */
#define VY_ERR_LENGTH              0u
#define VY_ERR_HEADER              1u
#define VY_ERR_CRC                 2u
#define VY_ERR_OVERFLOW            3u
#define VY_ERR_LATE                4u
#define VY_LANE_ERR(lane, kind)    (0x0400u + 0x20u * (lane) + 4u * (kind))
#define VY_LANE_ERR_MASK           0xFFFFu

#define VY_PARITY_ERRORS           0x0900u
#define VY_SATURATED_TOWERS        0x0904u
#define VY_MASKS_SET               0x0908u
#define VY_MASKS_RELEASED          0x090Cu
#define VY_EVENTS_DECIDED          0x0910u
#define VY_EVENTS_ACCEPTED         0x0914u
#define VY_RECORDS_DROPPED         0x0918u

#define VY_VETO_BUSY               0u
#define VY_VETO_RULE               1u
#define VY_VETO_GLOBAL             2u
#define VY_VETO_NO_ITEM            3u
#define VY_VETO(cause)             (0x0920u + 4u * (cause))

#define VY_ITEM_FIRED(item)        (0x0A00u + 4u * (item))
#define VY_ITEM_ACCEPTED(item)     (0x0A80u + 4u * (item))

/* STAGING SETTINGS */
#define VY_ETA_SCALE(row)          (0x1000u + 4u * (row))
#define VY_CALIB_BIN(row)          (0x1100u + 4u * (row))
#define VY_ZS_THRESHOLD            0x1200u
#define VY_HOT_ENABLE              0x1204u
#define VY_HOT_THRESHOLD           0x1208u
#define VY_HOT_RISE                0x120Cu
#define VY_HOT_FALL                0x1210u
#define VY_HOT_MASK_LEVEL          0x1214u
#define VY_HOT_RELEASE_LEVEL       0x1218u
#define VY_SEED_THRESHOLD          0x121Cu
#define VY_HT_JET_THRESHOLD        0x1220u
#define VY_HT_ETA_MIN              0x1224u
#define VY_HT_ETA_MAX              0x1228u
#define VY_ITEM_MASK               0x122Cu
#define VY_COST_BASE               0x1230u
#define VY_COST_PER_TOWER          0x1234u
#define VY_EG_SEED_THRESHOLD       0x1238u
#define VY_TAU_SEED_THRESHOLD      0x123Cu
#define VY_HT_THRESHOLD(n)         (0x1240u + 4u * (n))
#define VY_MHT2_THRESHOLD_LO(n)    (0x1260u + 8u * (n))
#define VY_MHT2_THRESHOLD_HI(n)    (0x1264u + 8u * (n))
#define VY_EG_HAD_FRAC_MAX         0x1280u
#define VY_EG_FG_VETO              0x1284u
#define VY_SEED_ROW_MIN            0x1288u
#define VY_SEED_ROW_MAX            0x128Cu
#define VY_RHO_CAP                 0x1290u
#define VY_PU_MODE                 0x1294u
#define VY_WIN_M2_LOW(w)           (0x1300u + 0x10u * (w))
#define VY_WIN_M2_HIGH(w)          (0x1304u + 0x10u * (w))
#define VY_WIN_DETA_LOW(w)         (0x1308u + 0x10u * (w))
#define VY_WIN_DETA_HIGH(w)        (0x130Cu + 0x10u * (w))
#define VY_JET_ET(c)               (0x1380u + 0x10u * (c))
#define VY_JET_ETA_MIN(c)          (0x1384u + 0x10u * (c))
#define VY_JET_ETA_MAX(c)          (0x1388u + 0x10u * (c))
#define VY_ITEM_TERMS(i)           (0x1400u + 0x10u * (i))
#define VY_ITEM_VETO_MASK(i)       (0x1404u + 0x10u * (i))
#define VY_ITEM_PRESCALE(i)        (0x1408u + 0x10u * (i))
#define VY_ITEM_CLUSTER(i)         (0x140Cu + 0x10u * (i))
#define VY_BUCKET_CREDIT(b)        (0x1600u + 8u * (b))
#define VY_BUCKET_DEPTH(b)         (0x1604u + 8u * (b))
#define VY_EG_COND(c)              (0x1720u + 4u * (c))
#define VY_TAU_COND(c)             (0x1740u + 4u * (c))
#define VY_RULE(n)                 (0x1780u + 4u * (n))
#define VY_ITEM_TOPO(i)            (0x1800u + 4u * (i))
#define VY_TRIJET_M2_LOW(t)        (0x1880u + 0x10u * (t))
#define VY_TRIJET_M2_HIGH(t)       (0x1884u + 0x10u * (t))
#define VY_TRIJET_ET_MIN(t)        (0x1888u + 0x10u * (t))
#define VY_TRIJET_DETA_MAX(t)      (0x188Cu + 0x10u * (t))
#define VY_JET_MHT_COND(c)         (0x18C0u + 8u * (c))
#define VY_JET_MHT_RANGE(c)        (0x18C4u + 8u * (c))
#define VY_RHO_JET_AREA(row)       (0x1900u + 4u * (row))
#define VY_RHO_EG_AREA(row)        (0x1A00u + 4u * (row))
#define VY_RHO_TAU_AREA(row)       (0x1B00u + 4u * (row))

#define VY_GLOBAL_BUCKET           32u

/* STAGING FIELDS AND RESET VALUES */
#define VY_ETA_SCALE_MASK          0x3FFu
#define VY_ETA_SCALE_RESET         0x100u
#define VY_CALIB_BIN_MASK          0xFu
#define VY_CALIB_BIN_RESET(row)    ((row) / 4u)
#define VY_ZS_THRESHOLD_MASK       0x3FFu
#define VY_HOT_ENABLE_MASK         0x1u
#define VY_HOT_THRESHOLD_MASK      0x3FFu
#define VY_HOT_THRESHOLD_RESET     0x3E8u
#define VY_HOT_RISE_MASK           0xFFu
#define VY_HOT_RISE_RESET          0x10u
#define VY_HOT_FALL_MASK           0xFFu
#define VY_HOT_FALL_RESET          0x01u
#define VY_HOT_MASK_LEVEL_MASK     0xFFu
#define VY_HOT_MASK_LEVEL_RESET    0x80u
#define VY_HOT_RELEASE_LEVEL_MASK  0xFFu
#define VY_HOT_RELEASE_LEVEL_RESET 0x40u
#define VY_SEED_THRESHOLD_MASK     0x3FFu
#define VY_HT_JET_THRESHOLD_MASK   0xFFFFu
#define VY_HT_ETA_MIN_MASK         0x3Fu
#define VY_HT_ETA_MAX_MASK         0x3Fu
#define VY_HT_ETA_MAX_RESET        0x3Fu
#define VY_COST_BASE_MASK          0xFFFFu
#define VY_COST_PER_TOWER_MASK     0xFFu
#define VY_EG_SEED_THRESHOLD_MASK  0x3FFu
#define VY_TAU_SEED_THRESHOLD_MASK 0x3FFu
#define VY_HT_THRESHOLD_MASK       0xFFFFFu
#define VY_HT_THRESHOLD_RESET      0xFFFFFu
#define VY_MHT2_THRESHOLD_LO_RESET 0xFFFFFFFFu
#define VY_MHT2_THRESHOLD_HI_MASK  0x1FFu
#define VY_MHT2_THRESHOLD_HI_RESET 0x1FFu
#define VY_EG_HAD_FRAC_MAX_MASK    0x7u
#define VY_EG_HAD_FRAC_MAX_RESET   0x7u
#define VY_EG_FG_VETO_MASK         0x1u
#define VY_SEED_ROW_MIN_MASK       0x3Fu
#define VY_SEED_ROW_MAX_MASK       0x3Fu
#define VY_SEED_ROW_MAX_RESET      0x3Fu
#define VY_RHO_CAP_MASK            0xFu
#define VY_PU_MODE_MASK            0x1u
#define VY_WIN_M2_LOW_MASK         0xFFFFFFu
#define VY_WIN_M2_HIGH_MASK        0xFFFFFFu
#define VY_WIN_M2_HIGH_RESET       0xFFFFFFu
#define VY_WIN_DETA_LOW_MASK       0x7Fu
#define VY_WIN_DETA_HIGH_MASK      0x7Fu
#define VY_WIN_DETA_HIGH_RESET     0x5Fu
#define VY_JET_ET_MASK             0xFFFFu
#define VY_JET_ETA_MIN_MASK        0x3Fu
#define VY_JET_ETA_MAX_MASK        0x3Fu
#define VY_JET_ETA_MAX_RESET       0x3Fu
#define VY_ITEM_VETO_MASK_MASK     0xFFFFu
#define VY_ITEM_PRESCALE_MASK      0xFFFFFFu
#define VY_ITEM_PRESCALE_RESET     0x100u
#define VY_BUCKET_CREDIT_MASK      0xFFFFu
#define VY_BUCKET_DEPTH_MASK       0xFFFFFFu
#define VY_EG_COND_RESET           0x3F000000u
#define VY_TAU_COND_RESET          0x3F000000u
#define VY_RULE_RESET              0x00010100u
#define VY_TRIJET_M2_LOW_MASK      0xFFFFFFu
#define VY_TRIJET_M2_HIGH_MASK     0xFFFFFFu
#define VY_TRIJET_M2_HIGH_RESET    0xFFFFFFu
#define VY_TRIJET_ET_MIN_MASK      0xFFFFu
#define VY_TRIJET_DETA_MAX_MASK    0x7Fu
#define VY_TRIJET_DETA_MAX_RESET   0x5Fu
#define VY_JET_MHT_COND_RESET      0x000C0000u
#define VY_JET_MHT_RANGE_RESET     0x24003F00u
#define VY_RHO_JET_AREA_MASK       0xFFFFu
#define VY_RHO_EG_AREA_MASK        0xFFFFu
#define VY_RHO_TAU_AREA_MASK       0xFFFFu

/* ITEM_TERMS fields */
#define VY_TERMS_USE_JET           (1u << 0)
#define VY_TERMS_USE_HT            (1u << 1)
#define VY_TERMS_USE_MHT           (1u << 2)
#define VY_TERMS_USE_MASS          (1u << 3)
#define VY_TERMS_USE_VETO          (1u << 4)
#define VY_TERMS_JET_SEL(x)        (((x) & 0x7u) << 8)
#define VY_TERMS_JET_MIN(x)        (((x) & 0xFu) << 12)
#define VY_TERMS_HT_SEL(x)         (((x) & 0x3u) << 16)
#define VY_TERMS_MHT_SEL(x)        (((x) & 0x3u) << 18)
#define VY_TERMS_WIN_SEL(x)        (((x) & 0x7u) << 20)
#define VY_TERMS_WIN_MIN(x)        (((x) & 0x7Fu) << 24)

/* ITEM_CLUSTER fields */
#define VY_CLUSTER_USE_EG          (1u << 0)
#define VY_CLUSTER_USE_TAU         (1u << 1)
#define VY_CLUSTER_EG_SEL(x)       (((x) & 0x7u) << 4)
#define VY_CLUSTER_EG_MIN(x)       (((x) & 0xFu) << 8)
#define VY_CLUSTER_TAU_SEL(x)      (((x) & 0x7u) << 12)
#define VY_CLUSTER_TAU_MIN(x)      (((x) & 0xFu) << 16)

/* ITEM_TOPO fields */
#define VY_TOPO_USE_TRIJET         (1u << 0)
#define VY_TOPO_USE_JET_MHT        (1u << 1)
#define VY_TOPO_JET_MHT_AT_MOST    (1u << 2)
#define VY_TOPO_TRIJET_SEL(x)      (((x) & 0x3u) << 4)
#define VY_TOPO_TRIJET_MIN(x)      (((x) & 0x1Fu) << 8)
#define VY_TOPO_JET_MHT_SEL(x)     (((x) & 0x3u) << 16)
#define VY_TOPO_JET_MHT_N(x)       (((x) & 0xFu) << 20)

/* JET_MHT_COND fields */
#define VY_JMHT_COND_ET(x)         (((x) & 0xFFFFu) << 0)
#define VY_JMHT_COND_LEAD(x)       (((x) & 0xFu) << 16)
#define VY_JMHT_COND_MHT_SEL(x)    (((x) & 0x3u) << 24)

/* JET_MHT_RANGE fields */
#define VY_JMHT_RANGE_ETA_MIN(x)   (((x) & 0x3Fu) << 0)
#define VY_JMHT_RANGE_ETA_MAX(x)   (((x) & 0x3Fu) << 8)
#define VY_JMHT_RANGE_DPHI_LOW(x)  (((x) & 0x3Fu) << 16)
#define VY_JMHT_RANGE_DPHI_HIGH(x) (((x) & 0x3Fu) << 24)

/* EG_COND and TAU_COND fields */
#define VY_CLUS_COND_ET(x)         (((x) & 0x3FFFu) << 0)
#define VY_CLUS_COND_ISO           (1u << 15)
#define VY_CLUS_COND_ETA_MIN(x)    (((x) & 0x3Fu) << 16)
#define VY_CLUS_COND_ETA_MAX(x)    (((x) & 0x3Fu) << 24)

/* RULE fields */
#define VY_RULE_ENABLE             (1u << 0)
#define VY_RULE_MAX_ACCEPTS(x)     (((x) & 0x1Fu) << 8)
#define VY_RULE_WINDOW(x)          (((x) & 0xFFFu) << 16)

/* TABLE WINDOWS */
#define VY_MASK_WORD(row, w)       (0x2000u + 16u * (row) + 4u * (w))
#define VY_LUT_MULT(bin, etbin)    (0x4000u + 256u * (bin) + 8u * (etbin))
#define VY_LUT_OFFSET(bin, etbin)  (0x4004u + 256u * (bin) + 8u * (etbin))
#define VY_EG_ISO(bin, isobin)     (0x5000u + 64u * (bin) + 4u * (isobin))
#define VY_TAU_ISO(bin, isobin)    (0x5400u + 64u * (bin) + 4u * (isobin))
#define VY_HOT_TOWER(row, phi)     (0x8000u + 512u * (row) + 4u * (phi))

#define VY_MASK_LAST_WORD_MASK     0xFFu
#define VY_LUT_MULT_MASK           0x3FFFFu
#define VY_LUT_OFFSET_MASK         0xFFFFu
#define VY_ISO_THRESHOLD_MASK      0xFFFFu

#define VY_HOT_COUNT_MASK          0xFFu
#define VY_HOT_AUTO_MASK           (1u << 8)

#endif
