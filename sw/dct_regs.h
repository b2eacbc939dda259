/* dct register map */
#ifndef DCT_REGS_H
#define DCT_REGS_H

#include <stdint.h>

#define DCT_ID_VALUE 0x0DC70002u

/* Registers */
#define DCT_REG_ID              0x0000u
#define DCT_REG_CAPS            0x0004u
#define DCT_REG_LINK_CTRL       0x0010u
#define DCT_REG_LINK_STATUS     0x0014u
#define DCT_REG_LANE_MASK_LO    0x0018u
#define DCT_REG_LANE_MASK_HI    0x001Cu
#define DCT_REG_LANE_ALIGNED_LO 0x0020u
#define DCT_REG_LANE_ALIGNED_HI 0x0024u
#define DCT_REG_ORBIT_LEN       0x0028u
#define DCT_REG_ORBIT_PRESET    0x002Cu
#define DCT_REG_BCN             0x0030u
#define DCT_REG_ORBIT           0x0034u
#define DCT_REG_HX_CTRL         0x0038u
#define DCT_REG_CFG_CTRL        0x0040u
#define DCT_REG_CFG_STATUS      0x0044u
#define DCT_REG_COMMIT_CRC      0x0048u
#define DCT_REG_COMMIT_ORBIT    0x004Cu
#define DCT_REG_WALK_CRC        0x0050u
#define DCT_REG_TABLE_CLEAR     0x0054u
#define DCT_REG_PARAM_A         0x0100u
#define DCT_REG_PARAM_B         0x0180u

/* Monitor registers */
#define DCT_REG_MON_STATUS       0x0200u
#define DCT_REG_MON_ENABLE       0x0204u
#define DCT_REG_MON_PENDING      0x0208u
#define DCT_REG_MON_CLEAR        0x020Cu
#define DCT_REG_MON_INFO         0x0210u
#define DCT_REG_MON_LANE_CRC     0x0240u
#define DCT_REG_MON_LANE_MARKER  0x0244u
#define DCT_REG_MON_LANE_ID      0x0248u
#define DCT_REG_MON_LANE_BCN     0x024Cu
#define DCT_REG_MON_LANE_BC0     0x0250u
#define DCT_REG_MON_LANE_VALID   0x0254u
#define DCT_REG_MON_LANE_LOST    0x0258u
#define DCT_REG_MON_LANE_BAD     0x025Cu
#define DCT_REG_MON_MEM_CORR_0   0x0260u
#define DCT_REG_MON_MEM_UE_0     0x0290u
#define DCT_REG_MON_WB_DONE      0x02C0u
#define DCT_REG_MON_WB_DROPPED   0x02C4u
#define DCT_REG_MON_SCRUB_PASS_A 0x02C8u
#define DCT_REG_MON_SCRUB_PASS_B 0x02CCu
#define DCT_REG_MON_SLVERR       0x02ECu
#define DCT_REG_MON_OUT_MEM_UE   0x02F0u
#define DCT_REG_MON_OUT_LANE_BAD 0x02F4u
#define DCT_REG_MON_LANE_0       0x0300u

/* Monitor read kinds and counter addresses */
#define DCT_MON_TABLE_CAL   0u
#define DCT_MON_TABLE_JET   1u
#define DCT_MON_KIND_DATAPATH 0u
#define DCT_MON_KIND_SCRUB    1u
#define DCT_MON_KIND_APB      2u
#define DCT_MON_MEM_INDEX(table, bank, kind) (6u * (table) + 3u * (bank) + (kind))
#define DCT_REG_MON_MEM_CORR(table, bank, kind) \
  (DCT_REG_MON_MEM_CORR_0 + 4u * DCT_MON_MEM_INDEX(table, bank, kind))
#define DCT_REG_MON_MEM_UE(table, bank, kind) \
  (DCT_REG_MON_MEM_UE_0 + 4u * DCT_MON_MEM_INDEX(table, bank, kind))
#define DCT_REG_MON_RESULT(code) (0x02CCu + 4u * (code))
#define DCT_REG_MON_LANE(lane) (DCT_REG_MON_LANE_0 + 4u * (lane))
#define DCT_MON_LANE_BAD(v) ((v) & 0xFFFFu)
#define DCT_MON_LANE_LOST(v) (((v) >> 16) & 0xFFFFu)
#define DCT_MON_COUNT_MAX 0xFFFFFFFFu
#define DCT_MON_LANE_COUNT_MAX 0xFFFFu

/* MON_STATUS, MON_ENABLE and MON_PENDING */
#define DCT_MON_LANE_ERROR     (1u << 0)
#define DCT_MON_ALIGN_LOST     (1u << 1)
#define DCT_MON_CAL_UE_A       (1u << 2)
#define DCT_MON_CAL_UE_B       (1u << 3)
#define DCT_MON_JET_UE_A       (1u << 4)
#define DCT_MON_JET_UE_B       (1u << 5)
#define DCT_MON_CORRECTED      (1u << 6)
#define DCT_MON_WB_DROPPED     (1u << 7)
#define DCT_MON_COMMIT_DONE    (1u << 8)
#define DCT_MON_COMMIT_FAILED  (1u << 9)
#define DCT_MON_ROLLBACK_DONE  (1u << 10)
#define DCT_MON_SLVERR         (1u << 11)
#define DCT_MON_SPY_TRIGGERED  (1u << 12)
#define DCT_MON_SPY_FROZEN     (1u << 13)
#define DCT_MON_PLAYBACK_DONE  (1u << 14)
#define DCT_MON_PLAYBACK_ERROR (1u << 15)
#define DCT_MON_SATURATED      (1u << 16)
#define DCT_MON_STATUS_MASK    0x1FFFFu

/* MON_CLEAR and MON_INFO */
#define DCT_MON_CLEAR_COUNTERS (1u << 0)
#define DCT_MON_INFO_COUNT_W(v) ((v) & 0xFFu)
#define DCT_MON_INFO_LANE_COUNT_W(v) (((v) >> 8) & 0xFFu)
#define DCT_MON_INFO_LANES(v) (((v) >> 16) & 0xFFu)

/* Table windows, 32 bytes a row, words 0 to 6 mapped */
#define DCT_WIN_CAL_A 0x4000u
#define DCT_WIN_JET_A 0x6000u
#define DCT_WIN_CAL_B 0x8000u
#define DCT_WIN_JET_B 0xA000u
#define DCT_ROW_STRIDE 32u
#define DCT_ROW_WORDS 7u
#define DCT_WIN_CAL(bank) ((bank) ? DCT_WIN_CAL_B : DCT_WIN_CAL_A)
#define DCT_WIN_JET(bank) ((bank) ? DCT_WIN_JET_B : DCT_WIN_JET_A)
#define DCT_REG_PARAM(bank) ((bank) ? DCT_REG_PARAM_B : DCT_REG_PARAM_A)

/* CAPS */
#define DCT_CAPS_EGM (1u << 0)
#define DCT_CAPS_SPY (1u << 1)
#define DCT_CAPS_TAU (1u << 2)
#define DCT_CAPS_LANES(v) (((v) >> 8) & 0xFFu)
#define DCT_CAPS_CORE(v) (((v) >> 16) & 0xFFu)

/* LINK_CTRL and LINK_STATUS */
#define DCT_LINK_CTRL_RESYNC     (1u << 0)
#define DCT_LINK_CTRL_FORCE_LOCK (1u << 1)
#define DCT_LINK_STATUS_LOCKED   (1u << 0)
#define DCT_LINK_STATUS_SEEKING  (1u << 1)
#define DCT_LINK_STATUS_EXCHANGE (1u << 2)

/* HX_CTRL */
#define DCT_HX_CTRL_TX_EN(dirs)  ((dirs) & 0xFFu)
#define DCT_HX_CTRL_RX_EN(dirs)  (((dirs) & 0xFFu) << 8)
#define DCT_HX_CTRL_HOP(h)       (((h) & 0x1Fu) << 16)
#define DCT_HX_CTRL_GET_TX_EN(v) ((v) & 0xFFu)
#define DCT_HX_CTRL_GET_RX_EN(v) (((v) >> 8) & 0xFFu)
#define DCT_HX_CTRL_GET_HOP(v)   (((v) >> 16) & 0x1Fu)
#define DCT_HX_CTRL_RESET        0x000000FFu
#define DCT_HX_HOP_MAX           31u
#define DCT_HX_DELAY             2u

/* Halo exchange directions, bit d of TX_EN and RX_EN */
#define DCT_HX_DIR_ETA_PLUS            (1u << 0)
#define DCT_HX_DIR_ETA_MINUS           (1u << 1)
#define DCT_HX_DIR_PHI_PLUS            (1u << 2)
#define DCT_HX_DIR_PHI_MINUS           (1u << 3)
#define DCT_HX_DIR_ETA_PLUS_PHI_PLUS   (1u << 4)
#define DCT_HX_DIR_ETA_MINUS_PHI_PLUS  (1u << 5)
#define DCT_HX_DIR_ETA_PLUS_PHI_MINUS  (1u << 6)
#define DCT_HX_DIR_ETA_MINUS_PHI_MINUS (1u << 7)
#define DCT_HX_DIR_ALL                 0xFFu
#define DCT_HX_LANES(core)             (4u * ((core) / 4u) + 4u)

/* CFG_CTRL */
#define DCT_CFG_CTRL_COMMIT   (1u << 0)
#define DCT_CFG_CTRL_CANCEL   (1u << 1)
#define DCT_CFG_CTRL_ROLLBACK (1u << 2)

/* CFG_STATUS */
#define DCT_CFG_STATUS_ACTIVE           (1u << 0)
#define DCT_CFG_STATUS_BUSY             (1u << 1)
#define DCT_CFG_STATUS_ARMED            (1u << 2)
#define DCT_CFG_STATUS_ROLLBACK_PENDING (1u << 3)
#define DCT_CFG_STATUS_SHADOW_IN_USE    (1u << 4)
#define DCT_CFG_STATUS_CONFIGURED       (1u << 5)
#define DCT_CFG_STATUS_DIRTY            (1u << 6)
#define DCT_CFG_STATUS_RESULT(v) (((v) >> 8) & 0xFu)
#define DCT_CFG_STATUS_EPOCH(v) (((v) >> 16) & 0xFFu)

/* Commit results */
#define DCT_RESULT_NONE      0u
#define DCT_RESULT_OK        1u
#define DCT_RESULT_MISMATCH  2u
#define DCT_RESULT_UE        3u
#define DCT_RESULT_PAST      4u
#define DCT_RESULT_CANCELLED 5u
#define DCT_RESULT_RESYNC    6u
#define DCT_RESULT_ROLLBACK  7u

/* TABLE_CLEAR */
#define DCT_TABLE_CLEAR_ROW_MASK 0x1FFu
#define DCT_TABLE_CLEAR_JET      (1u << 12)
#define DCT_TABLE_CLEAR_BANK_B   (1u << 13)
#define DCT_TABLE_CLEAR_ROW      (1u << 16)
#define DCT_TABLE_CLEAR_BANK     (1u << 17)

/* Banked parameter words */
#define DCT_PAR_EPOCH         0x00u
#define DCT_PAR_EG_SEED_THR   0x04u
#define DCT_PAR_EG_HE_RATIO   0x08u
#define DCT_PAR_EG_ISO_RATIO  0x0Cu
#define DCT_PAR_JET_SEED_THR  0x10u
#define DCT_PAR_PU_FACTOR     0x14u
#define DCT_PAR_SUM_TOWER_THR 0x18u
#define DCT_PAR_HT_THR        0x1Cu
#define DCT_PAR_PHI_OFFSET    0x20u
#define DCT_PAR_TAU_SEED_THR  0x24u
#define DCT_PAR_TAU_ISO_FLOOR 0x28u
#define DCT_PAR_TAU_ISO_RATIO 0x2Cu
#define DCT_PARAM_WORDS       12u

/* Spy registers (present when CAPS.SPY is set) */
#define DCT_REG_SPY_CTRL       0x0400u
#define DCT_REG_SPY_CONFIG     0x0404u
#define DCT_REG_SPY_STATUS     0x0408u
#define DCT_REG_SPY_POSITION   0x040Cu
#define DCT_REG_SPY_PLAY       0x0410u
#define DCT_REG_PLAY_LANES_LO  0x0414u
#define DCT_REG_PLAY_LANES_HI  0x0418u
#define DCT_REG_SPY_ADDR       0x0420u
#define DCT_REG_SPY_DATA_LO    0x0424u
#define DCT_REG_SPY_DATA_HI    0x0428u
#define DCT_REG_SPY_DATA_VALID 0x042Cu
#define DCT_REG_SPY_TAG        0x0430u
#define DCT_SPY_ENTRIES        64u
#define DCT_SPY_WORDS          9u

/* SPY_CTRL */
#define DCT_SPY_CTRL_ARM     (1u << 0)
#define DCT_SPY_CTRL_TRIGGER (1u << 1)
#define DCT_SPY_CTRL_PLAY    (1u << 2)
#define DCT_SPY_CTRL_STOP    (1u << 3)

/* SPY_CONFIG */
#define DCT_SPY_CONFIG_POST_COUNT(n)    ((n) & 0x3Fu)
#define DCT_SPY_CONFIG_TRIG_LANE_ERROR  (1u << 8)
#define DCT_SPY_CONFIG_TRIG_LANE_LOST   (1u << 9)
#define DCT_SPY_CONFIG_TRIG_MEM_UE      (1u << 10)
#define DCT_SPY_CONFIG_TRIG_COMMIT_FAIL (1u << 11)

/* SPY_STATUS */
#define DCT_SPY_STATUS_ARMED     (1u << 0)
#define DCT_SPY_STATUS_TRIGGERED (1u << 1)
#define DCT_SPY_STATUS_FROZEN    (1u << 2)
#define DCT_SPY_STATUS_WAITING   (1u << 3)
#define DCT_SPY_STATUS_PLAYING   (1u << 4)
#define DCT_SPY_STATUS_BUSY      (1u << 5)
#define DCT_SPY_STATUS_RESULT(v) (((v) >> 8) & 0x7u)

/* Playback results */
#define DCT_PLAY_RESULT_NONE    0u
#define DCT_PLAY_RESULT_DONE    1u
#define DCT_PLAY_RESULT_STOPPED 2u
#define DCT_PLAY_RESULT_NO_BCN  3u
#define DCT_PLAY_RESULT_RESYNC  4u

/* SPY_POSITION */
#define DCT_SPY_POSITION_NEXT(v)    ((v) & 0x3Fu)
#define DCT_SPY_POSITION_OLDEST(v)  (((v) >> 8) & 0x3Fu)
#define DCT_SPY_POSITION_TRIGGER(v) (((v) >> 16) & 0x3Fu)
#define DCT_SPY_POSITION_FILLED(v)  (((v) >> 24) & 0x7Fu)

/* SPY_PLAY */
#define DCT_SPY_PLAY_FIRST(e)       ((e) & 0x3Fu)
#define DCT_SPY_PLAY_LENGTH(c)      ((((c) - 1u) & 0x3Fu) << 8)
#define DCT_SPY_PLAY_LOOP           (1u << 16)
#define DCT_SPY_PLAY_CAPTURE_OUT    (1u << 17)

/* SPY_ADDR */
#define DCT_SPY_ADDR(ring, entry, word, lane) \
  ((((ring) & 1u) << 24) | (((entry) & 0x3Fu) << 16) | (((word) & 0xFu) << 8) | ((lane) & 0x3Fu))

#endif
