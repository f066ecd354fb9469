#ifndef RD2D_REGS_H
#define RD2D_REGS_H

#include <stdint.h>

#define RD2D_ID_VALUE 0x52443244u

/* register addresses */
#define RD2D_REG_ID             0x000u
#define RD2D_REG_CTRL           0x004u
#define RD2D_REG_CFG_LINK       0x008u
#define RD2D_REG_CFG_OFFSET     0x00Cu
#define RD2D_REG_CFG_WEIGHT     0x010u
#define RD2D_REG_CFG_DWELL      0x014u
#define RD2D_REG_CFG_EYE        0x018u
#define RD2D_REG_CFG_REPLAY     0x01Cu
#define RD2D_REG_CFG_TRAIN      0x020u
#define RD2D_REG_CFG_B_AGE      0x024u
#define RD2D_REG_CFG_SB         0x028u
#define RD2D_REG_STATUS         0x040u
#define RD2D_REG_LATENCY        0x044u
#define RD2D_REG_RX_FAIL0       0x048u
#define RD2D_REG_RX_FAIL1       0x04Cu
#define RD2D_REG_RX_FAIL2       0x050u
#define RD2D_REG_TX_FAIL0       0x054u
#define RD2D_REG_TX_FAIL1       0x058u
#define RD2D_REG_TX_FAIL2       0x05Cu
#define RD2D_REG_CNT_CRC        0x060u
#define RD2D_REG_CNT_REPLAY     0x064u
#define RD2D_REG_CNT_TIMER      0x068u
#define RD2D_REG_CNT_LATE       0x06Cu
#define RD2D_REG_CNT_RETRAIN    0x070u
#define RD2D_REG_CNT_SB_RETX    0x074u
#define RD2D_REG_CNT_DROP       0x078u
#define RD2D_REG_LINKUP_CYCLES  0x07Cu
#define RD2D_REG_IRQ_STATUS     0x080u
#define RD2D_REG_IRQ_ENABLE     0x084u
#define RD2D_REG_RMT_ADDR       0x090u
#define RD2D_REG_RMT_WDATA      0x094u
#define RD2D_REG_RMT_CTRL       0x098u
#define RD2D_REG_RMT_STATUS     0x09Cu
#define RD2D_REG_RMT_RDATA      0x0A0u
#define RD2D_REG_LANE_BASE      0x100u
#define RD2D_LANES              68u
#define RD2D_REG_LANE(lane)     (RD2D_REG_LANE_BASE + 4u * (uint32_t)(lane))

/* bonded build only, unmapped in the x64 build */
#define RD2D_REG_BOND_STATUS     0x0A4u
#define RD2D_REG_M1_RX_FAIL0     0x0A8u
#define RD2D_REG_M1_RX_FAIL1     0x0ACu
#define RD2D_REG_M1_RX_FAIL2     0x0B0u
#define RD2D_REG_M1_TX_FAIL0     0x0B4u
#define RD2D_REG_M1_TX_FAIL1     0x0B8u
#define RD2D_REG_M1_TX_FAIL2     0x0BCu
#define RD2D_REG_S1_CNT_CRC      0x0C0u
#define RD2D_REG_S1_CNT_REPLAY   0x0C4u
#define RD2D_REG_S1_CNT_TIMER    0x0C8u
#define RD2D_REG_S1_CNT_LATE     0x0CCu
#define RD2D_REG_CNT_HELD        0x0D0u
#define RD2D_REG_S1_CNT_HELD     0x0D4u
#define RD2D_REG_M1_LANE_BASE    0x300u
#define RD2D_REG_M1_LANE(lane)   (RD2D_REG_M1_LANE_BASE + 4u * (uint32_t)(lane))

/* crypto build only, unmapped in the other builds */
#define RD2D_REG_CRYPT_CFG       0x600u
#define RD2D_REG_CRYPT_MATCH     0x604u
#define RD2D_REG_CRYPT_CTRL      0x608u
#define RD2D_REG_CRYPT_STATUS    0x60Cu
#define RD2D_REG_CRYPT_KEYVALID  0x610u
#define RD2D_REG_CNT_INTEGRITY   0x614u
#define RD2D_REG_CNT_EPOCH       0x618u
#define RD2D_REG_CRYPT_KEY_BASE  0x800u
#define RD2D_REG_CRYPT_KEY_LAST  0xBFCu

/* key window: word 0 to 7 hold the key, key byte 4 * word + i in bits 8 * i + 7 to 8 * i,
   and a write of word 8, the fixed field, commits the set */
#define RD2D_KEY_SIDE_TX     0u
#define RD2D_KEY_SIDE_RX     1u
#define RD2D_KEY_STREAMS     4u
#define RD2D_KEY_SETS        2u
#define RD2D_KEY_WORDS       8u
#define RD2D_KEY_FIXED_WORD  8u
#define RD2D_KEY_FIXED_MASK  0x7FFFFFFFu
#define RD2D_REG_CRYPT_KEY(side, stream, set, word)                                      \
  (RD2D_REG_CRYPT_KEY_BASE + 0x200u * (uint32_t)(side) + 0x80u * (uint32_t)(stream) + \
   0x40u * (uint32_t)(set) + 4u * (uint32_t)(word))

/* field access */
#define RD2D_FIELD_GET(value, field) \
  (((uint32_t)(value) >> field##_SHIFT) & field##_MASK)
#define RD2D_FIELD_PUT(field, value) \
  (((uint32_t)(value) & field##_MASK) << field##_SHIFT)

/* REG_CTRL, write 1 to act, reads 0 */
#define RD2D_CTRL_RETRAIN_SHIFT    0u
#define RD2D_CTRL_RETRAIN_MASK     0x1u
#define RD2D_CTRL_CNT_CLEAR_SHIFT  1u
#define RD2D_CTRL_CNT_CLEAR_MASK   0x1u

/* REG_CFG_LINK */
#define RD2D_CFG_LINK_RATE_SHIFT       0u
#define RD2D_CFG_LINK_RATE_MASK        0x3u
#define RD2D_CFG_LINK_FORCE_X32_SHIFT  2u
#define RD2D_CFG_LINK_FORCE_X32_MASK   0x1u
#define RD2D_CFG_LINK_LAT_DET_SHIFT    3u
#define RD2D_CFG_LINK_LAT_DET_MASK     0x1u

#define RD2D_RATE_4G27   0u
#define RD2D_RATE_8G53   1u
#define RD2D_RATE_12G8   2u
#define RD2D_RATE_17G07  3u

/* REG_CFG_OFFSET */
#define RD2D_CFG_OFFSET_OFFSET_SHIFT  0u
#define RD2D_CFG_OFFSET_OFFSET_MASK   0xFFu

/* REG_CFG_WEIGHT */
#define RD2D_CFG_WEIGHT_AXI_SHIFT     0u
#define RD2D_CFG_WEIGHT_AXI_MASK      0xFFu
#define RD2D_CFG_WEIGHT_STREAM_SHIFT  8u
#define RD2D_CFG_WEIGHT_STREAM_MASK   0xFFu

/* REG_CFG_DWELL */
#define RD2D_CFG_DWELL_DWELL_SHIFT   0u
#define RD2D_CFG_DWELL_DWELL_MASK    0xFFFFu
#define RD2D_CFG_DWELL_SETTLE_SHIFT  16u
#define RD2D_CFG_DWELL_SETTLE_MASK   0xFFu

/* REG_CFG_EYE */
#define RD2D_CFG_EYE_MIN_EYE_SHIFT  0u
#define RD2D_CFG_EYE_MIN_EYE_MASK   0x7Fu
#define RD2D_CFG_EYE_HYST_SHIFT     8u
#define RD2D_CFG_EYE_HYST_MASK      0xFFu

/* REG_CFG_REPLAY */
#define RD2D_CFG_REPLAY_TIMER_SHIFT          0u
#define RD2D_CFG_REPLAY_TIMER_MASK           0xFFFFu
#define RD2D_CFG_REPLAY_TIMER_RETRAIN_SHIFT  16u
#define RD2D_CFG_REPLAY_TIMER_RETRAIN_MASK   0xFu

/* REG_CFG_TRAIN */
#define RD2D_CFG_TRAIN_STEP_TIMEOUT_SHIFT  0u
#define RD2D_CFG_TRAIN_STEP_TIMEOUT_MASK   0xFFFFu
#define RD2D_CFG_TRAIN_ATTEMPTS_SHIFT      16u
#define RD2D_CFG_TRAIN_ATTEMPTS_MASK       0xFu

/* REG_CFG_B_AGE */
#define RD2D_CFG_B_AGE_SHIFT  0u
#define RD2D_CFG_B_AGE_MASK   0xFFu

/* REG_CFG_SB */
#define RD2D_CFG_SB_TIMEOUT_SHIFT  0u
#define RD2D_CFG_SB_TIMEOUT_MASK   0xFFFFu

/* reset values */
#define RD2D_CFG_LINK_RESET    0x00000003u
#define RD2D_CFG_OFFSET_RESET  0x00000040u
#define RD2D_CFG_WEIGHT_RESET  0x00000404u
#define RD2D_CFG_DWELL_RESET   0x00100200u
#define RD2D_CFG_EYE_RESET     0x0000080Cu
#define RD2D_CFG_REPLAY_RESET  0x00040200u
#define RD2D_CFG_TRAIN_RESET   0x00030800u
#define RD2D_CFG_B_AGE_RESET   0x00000020u
#define RD2D_CFG_SB_RESET      0x00000400u

/* REG_STATUS */
#define RD2D_STATUS_STATE_SHIFT         0u
#define RD2D_STATUS_STATE_MASK          0x1Fu
#define RD2D_STATUS_ACTIVE_SHIFT        5u
#define RD2D_STATUS_ACTIVE_MASK         0x1u
#define RD2D_STATUS_FAILED_SHIFT        6u
#define RD2D_STATUS_FAILED_MASK         0x1u
#define RD2D_STATUS_RATE_SHIFT          7u
#define RD2D_STATUS_RATE_MASK           0x3u
#define RD2D_STATUS_OFFSET_SMALL_SHIFT  9u
#define RD2D_STATUS_OFFSET_SMALL_MASK   0x1u
#define RD2D_STATUS_SB_UP_SHIFT         10u
#define RD2D_STATUS_SB_UP_MASK          0x1u
#define RD2D_STATUS_RX_WIDTH_SHIFT      12u
#define RD2D_STATUS_RX_WIDTH_MASK       0x3u
#define RD2D_STATUS_TX_WIDTH_SHIFT      14u
#define RD2D_STATUS_TX_WIDTH_MASK       0x3u

/* training states */
#define RD2D_TS_RESET     0u
#define RD2D_TS_SB_UP     1u
#define RD2D_TS_CAPS      2u
#define RD2D_TS_PHY_RATE  3u
#define RD2D_TS_CLK_CAL   4u
#define RD2D_TS_EYE       5u
#define RD2D_TS_DESKEW    6u
#define RD2D_TS_REPAIR    7u
#define RD2D_TS_AGREE     8u
#define RD2D_TS_MARKER    9u
#define RD2D_TS_LL_INIT   10u
#define RD2D_TS_ACTIVE    11u
#define RD2D_TS_FAILED    13u

/* link widths */
#define RD2D_WIDTH_X64     0u
#define RD2D_WIDTH_X32_LO  1u
#define RD2D_WIDTH_X32_HI  2u
#define RD2D_WIDTH_NONE    3u

/* REG_BOND_STATUS */
#define RD2D_BOND_STATUS_RX_PLACE_SHIFT     0u
#define RD2D_BOND_STATUS_RX_PLACE_MASK      0x3u
#define RD2D_BOND_STATUS_TX_PLACE_SHIFT     2u
#define RD2D_BOND_STATUS_TX_PLACE_MASK      0x3u
#define RD2D_BOND_STATUS_M1_RX_WIDTH_SHIFT  4u
#define RD2D_BOND_STATUS_M1_RX_WIDTH_MASK   0x3u
#define RD2D_BOND_STATUS_M1_TX_WIDTH_SHIFT  6u
#define RD2D_BOND_STATUS_M1_TX_WIDTH_MASK   0x3u

/* stack placements */
#define RD2D_PLACE_SPLIT  0u
#define RD2D_PLACE_M0     1u
#define RD2D_PLACE_M1     2u

/* REG_LATENCY */
#define RD2D_LATENCY_D_SHIFT  0u
#define RD2D_LATENCY_D_MASK   0xFFu

/* REG_RX_FAIL2, REG_TX_FAIL2 and their module 1 copies */
#define RD2D_FAIL2_SHIFT  0u
#define RD2D_FAIL2_MASK   0xFu

/* REG_CRYPT_CFG */
#define RD2D_CRYPT_CFG_SECURE_SHIFT  0u
#define RD2D_CRYPT_CFG_SECURE_MASK   0xFu
#define RD2D_CRYPT_CFG_EPOCH_SHIFT   8u
#define RD2D_CRYPT_CFG_EPOCH_MASK    0x3Fu
#define RD2D_CRYPT_CFG_RESET         0x00000800u

/* REG_CRYPT_MATCH */
#define RD2D_CRYPT_MATCH_VALUE2_SHIFT  0u
#define RD2D_CRYPT_MATCH_VALUE2_MASK   0xFFu
#define RD2D_CRYPT_MATCH_MASK2_SHIFT   8u
#define RD2D_CRYPT_MATCH_MASK2_MASK    0xFFu
#define RD2D_CRYPT_MATCH_VALUE3_SHIFT  16u
#define RD2D_CRYPT_MATCH_VALUE3_MASK   0xFFu
#define RD2D_CRYPT_MATCH_MASK3_SHIFT   24u
#define RD2D_CRYPT_MATCH_MASK3_MASK    0xFFu
#define RD2D_CRYPT_MATCH_RESET         0x00FF00FFu

/* REG_CRYPT_CTRL, write 1 to act, reads 0 */
#define RD2D_CRYPT_CTRL_SWITCH_SHIFT  0u
#define RD2D_CRYPT_CTRL_SWITCH_MASK   0xFu

/* REG_CRYPT_STATUS */
#define RD2D_CRYPT_STATUS_SECURE_SHIFT          0u
#define RD2D_CRYPT_STATUS_SECURE_MASK           0xFu
#define RD2D_CRYPT_STATUS_BYPASS_SHIFT          4u
#define RD2D_CRYPT_STATUS_BYPASS_MASK           0x1u
#define RD2D_CRYPT_STATUS_SET_HELD_SHIFT        5u
#define RD2D_CRYPT_STATUS_SET_HELD_MASK         0x1u
#define RD2D_CRYPT_STATUS_TX_SET_SHIFT          8u
#define RD2D_CRYPT_STATUS_TX_SET_MASK           0xFu
#define RD2D_CRYPT_STATUS_RX_SET_SHIFT          12u
#define RD2D_CRYPT_STATUS_RX_SET_MASK           0xFu
#define RD2D_CRYPT_STATUS_SWITCH_PENDING_SHIFT  16u
#define RD2D_CRYPT_STATUS_SWITCH_PENDING_MASK   0xFu
#define RD2D_CRYPT_STATUS_CTR_MAX_SHIFT         20u
#define RD2D_CRYPT_STATUS_CTR_MAX_MASK          0xFu
#define RD2D_CRYPT_STATUS_INTEGRITY_SHIFT       24u
#define RD2D_CRYPT_STATUS_INTEGRITY_MASK        0xFu

/* REG_CRYPT_KEYVALID */
#define RD2D_CRYPT_KEYVALID_TX_VALID_SHIFT  0u
#define RD2D_CRYPT_KEYVALID_TX_VALID_MASK   0xFFu
#define RD2D_CRYPT_KEYVALID_RX_VALID_SHIFT  8u
#define RD2D_CRYPT_KEYVALID_RX_VALID_MASK   0xFFu
#define RD2D_CRYPT_KEYVALID_BIT(side, stream, set) \
  (1u << (8u * (uint32_t)(side) + 2u * (uint32_t)(stream) + (uint32_t)(set)))

/* REG_IRQ_STATUS and REG_IRQ_ENABLE */
#define RD2D_IRQ_LINK_UP       (1u << 0)
#define RD2D_IRQ_LINK_DOWN     (1u << 1)
#define RD2D_IRQ_FAILED        (1u << 2)
#define RD2D_IRQ_OFFSET_SMALL  (1u << 3)
#define RD2D_IRQ_CRC_ERR       (1u << 4)
#define RD2D_IRQ_REMOTE_DONE   (1u << 5)
#define RD2D_IRQ_ALL           0x3Fu

/* crypto build only, reserved in the other builds */
#define RD2D_IRQ_INTEGRITY     (1u << 16)
#define RD2D_IRQ_SET_HELD      (1u << 17)
#define RD2D_IRQ_CTR_MAX       (1u << 18)
#define RD2D_IRQ_KEY_REFUSED   (1u << 19)
#define RD2D_IRQ_CRYPT_ALL     0x000F0000u

/* REG_RMT_ADDR */
#define RD2D_RMT_ADDR_SHIFT  0u
#define RD2D_RMT_ADDR_MASK   0xFFFu

/* REG_RMT_CTRL */
#define RD2D_RMT_CTRL_START_SHIFT  0u
#define RD2D_RMT_CTRL_START_MASK   0x1u
#define RD2D_RMT_CTRL_WRITE_SHIFT  1u
#define RD2D_RMT_CTRL_WRITE_MASK   0x1u

/* REG_RMT_STATUS */
#define RD2D_RMT_STATUS_BUSY_SHIFT     0u
#define RD2D_RMT_STATUS_BUSY_MASK      0x1u
#define RD2D_RMT_STATUS_DONE_SHIFT     1u
#define RD2D_RMT_STATUS_DONE_MASK      0x1u
#define RD2D_RMT_STATUS_TIMEOUT_SHIFT  2u
#define RD2D_RMT_STATUS_TIMEOUT_MASK   0x1u
#define RD2D_RMT_STATUS_ERROR_SHIFT    3u
#define RD2D_RMT_STATUS_ERROR_MASK     0x1u

/* REG_LANE and REG_M1_LANE */
#define RD2D_LANE_CODE_SHIFT        0u
#define RD2D_LANE_CODE_MASK         0x3Fu
#define RD2D_LANE_WINDOW_SHIFT      8u
#define RD2D_LANE_WINDOW_MASK       0x7Fu
#define RD2D_LANE_FAIL_SWEEP_SHIFT  16u
#define RD2D_LANE_FAIL_SWEEP_MASK   0x1u
#define RD2D_LANE_FAIL_CORR_SHIFT   17u
#define RD2D_LANE_FAIL_CORR_MASK    0x1u

#endif
