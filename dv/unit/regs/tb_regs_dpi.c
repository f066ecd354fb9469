#include <stdint.h>

#include "../../../sw/rd2d_regs.h"

/* verilator builds this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

enum reg_kind {
  KIND_RO = 0,
  KIND_RW = 1,
  KIND_WO = 2,
  KIND_W1C = 3,
  KIND_RMT_CTRL = 4,
  KIND_MIRROR = 5,
  KIND_SB = 6,
  KIND_SWITCH = 7,
  KIND_KEY = 8
};

struct reg_entry {
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;
  int kind;
};

#define MASK_OF(field) (field##_MASK << field##_SHIFT)

static const struct reg_entry regs[] = {
  {RD2D_REG_ID, RD2D_ID_VALUE, 0xFFFFFFFFu, KIND_RO},
  {RD2D_REG_CTRL, 0, MASK_OF(RD2D_CTRL_RETRAIN) | MASK_OF(RD2D_CTRL_CNT_CLEAR), KIND_WO},
  {RD2D_REG_CFG_LINK, RD2D_CFG_LINK_RESET,
   MASK_OF(RD2D_CFG_LINK_RATE) | MASK_OF(RD2D_CFG_LINK_FORCE_X32) | MASK_OF(RD2D_CFG_LINK_LAT_DET),
   KIND_RW},
  {RD2D_REG_CFG_OFFSET, RD2D_CFG_OFFSET_RESET, MASK_OF(RD2D_CFG_OFFSET_OFFSET), KIND_RW},
  {RD2D_REG_CFG_WEIGHT, RD2D_CFG_WEIGHT_RESET,
   MASK_OF(RD2D_CFG_WEIGHT_AXI) | MASK_OF(RD2D_CFG_WEIGHT_STREAM), KIND_RW},
  {RD2D_REG_CFG_DWELL, RD2D_CFG_DWELL_RESET,
   MASK_OF(RD2D_CFG_DWELL_DWELL) | MASK_OF(RD2D_CFG_DWELL_SETTLE), KIND_RW},
  {RD2D_REG_CFG_EYE, RD2D_CFG_EYE_RESET, MASK_OF(RD2D_CFG_EYE_MIN_EYE) | MASK_OF(RD2D_CFG_EYE_HYST),
   KIND_RW},
  {RD2D_REG_CFG_REPLAY, RD2D_CFG_REPLAY_RESET,
   MASK_OF(RD2D_CFG_REPLAY_TIMER) | MASK_OF(RD2D_CFG_REPLAY_TIMER_RETRAIN), KIND_RW},
  {RD2D_REG_CFG_TRAIN, RD2D_CFG_TRAIN_RESET,
   MASK_OF(RD2D_CFG_TRAIN_STEP_TIMEOUT) | MASK_OF(RD2D_CFG_TRAIN_ATTEMPTS), KIND_RW},
  {RD2D_REG_CFG_B_AGE, RD2D_CFG_B_AGE_RESET, MASK_OF(RD2D_CFG_B_AGE), KIND_RW},
  {RD2D_REG_CFG_SB, RD2D_CFG_SB_RESET, MASK_OF(RD2D_CFG_SB_TIMEOUT), KIND_RW},
  {RD2D_REG_STATUS, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_LATENCY, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_RX_FAIL0, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_RX_FAIL1, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_RX_FAIL2, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_TX_FAIL0, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_TX_FAIL1, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_TX_FAIL2, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_CRC, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_REPLAY, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_TIMER, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_LATE, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_RETRAIN, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_SB_RETX, 0, 0xFFFFFFFFu, KIND_SB},
  {RD2D_REG_CNT_DROP, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_LINKUP_CYCLES, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_IRQ_STATUS, 0, RD2D_IRQ_ALL, KIND_W1C},
  {RD2D_REG_IRQ_ENABLE, 0, RD2D_IRQ_ALL, KIND_RW},
  {RD2D_REG_RMT_ADDR, 0, MASK_OF(RD2D_RMT_ADDR), KIND_RW},
  {RD2D_REG_RMT_WDATA, 0, 0xFFFFFFFFu, KIND_RW},
  {RD2D_REG_RMT_CTRL, 0, MASK_OF(RD2D_RMT_CTRL_WRITE), KIND_RMT_CTRL},
  {RD2D_REG_RMT_STATUS, 0, 0xFFFFFFFFu, KIND_RO},
  {RD2D_REG_RMT_RDATA, 0, 0xFFFFFFFFu, KIND_RO},
};

/* module 1 and stack 1 copies of the bonded build */
static const struct reg_entry bond_regs[] = {
  {RD2D_REG_BOND_STATUS, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_RX_FAIL0, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_RX_FAIL1, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_RX_FAIL2, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_TX_FAIL0, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_TX_FAIL1, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_M1_TX_FAIL2, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_S1_CNT_CRC, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_S1_CNT_REPLAY, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_S1_CNT_TIMER, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_S1_CNT_LATE, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_HELD, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_S1_CNT_HELD, 0, 0xFFFFFFFFu, KIND_MIRROR},
};

/* crypto build only */
static const struct reg_entry crypt_regs[] = {
  {RD2D_REG_CRYPT_CFG, RD2D_CRYPT_CFG_RESET,
   MASK_OF(RD2D_CRYPT_CFG_SECURE) | MASK_OF(RD2D_CRYPT_CFG_EPOCH), KIND_RW},
  {RD2D_REG_CRYPT_MATCH, RD2D_CRYPT_MATCH_RESET,
   MASK_OF(RD2D_CRYPT_MATCH_VALUE2) | MASK_OF(RD2D_CRYPT_MATCH_MASK2) |
   MASK_OF(RD2D_CRYPT_MATCH_VALUE3) | MASK_OF(RD2D_CRYPT_MATCH_MASK3), KIND_RW},
  {RD2D_REG_CRYPT_CTRL, 0, MASK_OF(RD2D_CRYPT_CTRL_SWITCH), KIND_SWITCH},
  {RD2D_REG_CRYPT_STATUS, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CRYPT_KEYVALID, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_INTEGRITY, 0, 0xFFFFFFFFu, KIND_MIRROR},
  {RD2D_REG_CNT_EPOCH, 0, 0xFFFFFFFFu, KIND_MIRROR},
};

#define CRYPT_REGS ((int)(sizeof(crypt_regs) / sizeof(crypt_regs[0])))
#define KEY_SET_WORDS ((int)RD2D_KEY_FIXED_WORD + 1)
#define KEY_REGS (2 * (int)RD2D_KEY_STREAMS * (int)RD2D_KEY_SETS * KEY_SET_WORDS)

/* the crypto registers, then every word of the key window, set by set */
int tb_regs_crypt_count(void)
{
  return CRYPT_REGS + KEY_REGS;
}

void tb_regs_crypt_entry(int index, unsigned int *addr, unsigned int *reset, unsigned int *mask,
                         int *kind)
{
  int set, word;

  if (index < CRYPT_REGS) {
    *addr = crypt_regs[index].addr;
    *reset = crypt_regs[index].reset;
    *mask = crypt_regs[index].mask;
    *kind = crypt_regs[index].kind;
    return;
  }
  set = (index - CRYPT_REGS) / KEY_SET_WORDS;
  word = (index - CRYPT_REGS) % KEY_SET_WORDS;
  *addr = RD2D_REG_CRYPT_KEY(set / 8, (set / 2) % 4, set % 2, word);
  *reset = 0;
  *mask = word == (int)RD2D_KEY_FIXED_WORD ? RD2D_KEY_FIXED_MASK : 0xFFFFFFFFu;
  *kind = KIND_KEY;
}

unsigned int tb_regs_key_addr(int side, int stream, int set, int word)
{
  return RD2D_REG_CRYPT_KEY(side, stream, set, word);
}

unsigned int tb_regs_crypt_status(unsigned int secure, unsigned int bypass, unsigned int set_held,
                                  unsigned int tx_set, unsigned int rx_set,
                                  unsigned int switch_pending, unsigned int ctr_max,
                                  unsigned int integrity)
{
  return RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_SECURE, secure) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_BYPASS, bypass) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_SET_HELD, set_held) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_TX_SET, tx_set) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_RX_SET, rx_set) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_SWITCH_PENDING, switch_pending) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_CTR_MAX, ctr_max) |
         RD2D_FIELD_PUT(RD2D_CRYPT_STATUS_INTEGRITY, integrity);
}

/* the flags of one side and stream as REG_CRYPT_KEYVALID shows them */
unsigned int tb_regs_keyvalid(int side, int stream, unsigned int sets)
{
  unsigned int value = 0;
  int set;

  for (set = 0; set < (int)RD2D_KEY_SETS; set++)
    if (sets & (1u << set))
      value |= RD2D_CRYPT_KEYVALID_BIT(side, stream, set);
  return value;
}

unsigned int tb_regs_crypt_field(int field, unsigned int value)
{
  switch (field) {
  case 0: return RD2D_FIELD_GET(value, RD2D_CRYPT_CFG_SECURE);
  case 1: return RD2D_FIELD_GET(value, RD2D_CRYPT_CFG_EPOCH);
  case 2: return RD2D_FIELD_GET(value, RD2D_CRYPT_MATCH_VALUE2);
  case 3: return RD2D_FIELD_GET(value, RD2D_CRYPT_MATCH_MASK2);
  case 4: return RD2D_FIELD_GET(value, RD2D_CRYPT_MATCH_VALUE3);
  case 5: return RD2D_FIELD_GET(value, RD2D_CRYPT_MATCH_MASK3);
  default: return 0;
  }
}

#define FIXED_REGS ((int)(sizeof(regs) / sizeof(regs[0])))
#define BOND_REGS ((int)(sizeof(bond_regs) / sizeof(bond_regs[0])))
#define LANE_REGS ((int)RD2D_LANES)

/* the x64 build's registers, then in the bonded build the fixed copies and module 1's lanes */
int tb_regs_count(int modules)
{
  return FIXED_REGS + LANE_REGS + (modules > 1 ? BOND_REGS + LANE_REGS : 0);
}

void tb_regs_entry(int index, unsigned int *addr, unsigned int *reset, unsigned int *mask,
                   int *kind)
{
  const struct reg_entry *entry = 0;

  if (index < FIXED_REGS)
    entry = &regs[index];
  else if (index >= FIXED_REGS + LANE_REGS && index < FIXED_REGS + LANE_REGS + BOND_REGS)
    entry = &bond_regs[index - FIXED_REGS - LANE_REGS];

  if (entry) {
    *addr = entry->addr;
    *reset = entry->reset;
    *mask = entry->mask;
    *kind = entry->kind;
  } else {
    if (index < FIXED_REGS + LANE_REGS)
      *addr = RD2D_REG_LANE(index - FIXED_REGS);
    else
      *addr = RD2D_REG_M1_LANE(index - FIXED_REGS - LANE_REGS - BOND_REGS);
    *reset = 0;
    *mask = 0xFFFFFFFFu;
    *kind = KIND_MIRROR;
  }
}

/* configuration fields in link_cfg_t order of the testbench */
struct field_entry {
  uint32_t addr;
  uint32_t shift;
  uint32_t mask;
};

static const struct field_entry fields[] = {
  {RD2D_REG_CFG_LINK, RD2D_CFG_LINK_RATE_SHIFT, RD2D_CFG_LINK_RATE_MASK},
  {RD2D_REG_CFG_LINK, RD2D_CFG_LINK_FORCE_X32_SHIFT, RD2D_CFG_LINK_FORCE_X32_MASK},
  {RD2D_REG_CFG_LINK, RD2D_CFG_LINK_LAT_DET_SHIFT, RD2D_CFG_LINK_LAT_DET_MASK},
  {RD2D_REG_CFG_OFFSET, RD2D_CFG_OFFSET_OFFSET_SHIFT, RD2D_CFG_OFFSET_OFFSET_MASK},
  {RD2D_REG_CFG_WEIGHT, RD2D_CFG_WEIGHT_AXI_SHIFT, RD2D_CFG_WEIGHT_AXI_MASK},
  {RD2D_REG_CFG_WEIGHT, RD2D_CFG_WEIGHT_STREAM_SHIFT, RD2D_CFG_WEIGHT_STREAM_MASK},
  {RD2D_REG_CFG_DWELL, RD2D_CFG_DWELL_DWELL_SHIFT, RD2D_CFG_DWELL_DWELL_MASK},
  {RD2D_REG_CFG_DWELL, RD2D_CFG_DWELL_SETTLE_SHIFT, RD2D_CFG_DWELL_SETTLE_MASK},
  {RD2D_REG_CFG_EYE, RD2D_CFG_EYE_MIN_EYE_SHIFT, RD2D_CFG_EYE_MIN_EYE_MASK},
  {RD2D_REG_CFG_EYE, RD2D_CFG_EYE_HYST_SHIFT, RD2D_CFG_EYE_HYST_MASK},
  {RD2D_REG_CFG_REPLAY, RD2D_CFG_REPLAY_TIMER_SHIFT, RD2D_CFG_REPLAY_TIMER_MASK},
  {RD2D_REG_CFG_REPLAY, RD2D_CFG_REPLAY_TIMER_RETRAIN_SHIFT, RD2D_CFG_REPLAY_TIMER_RETRAIN_MASK},
  {RD2D_REG_CFG_TRAIN, RD2D_CFG_TRAIN_STEP_TIMEOUT_SHIFT, RD2D_CFG_TRAIN_STEP_TIMEOUT_MASK},
  {RD2D_REG_CFG_TRAIN, RD2D_CFG_TRAIN_ATTEMPTS_SHIFT, RD2D_CFG_TRAIN_ATTEMPTS_MASK},
  {RD2D_REG_CFG_B_AGE, RD2D_CFG_B_AGE_SHIFT, RD2D_CFG_B_AGE_MASK},
};

unsigned int tb_regs_field_addr(int field)
{
  return fields[field].addr;
}

unsigned int tb_regs_field(int field, unsigned int value)
{
  return (value >> fields[field].shift) & fields[field].mask;
}

unsigned int tb_regs_status(unsigned int state, unsigned int active, unsigned int failed,
                            unsigned int rate, unsigned int offset_small, unsigned int sb_up,
                            unsigned int rx_width, unsigned int tx_width)
{
  return RD2D_FIELD_PUT(RD2D_STATUS_STATE, state) | RD2D_FIELD_PUT(RD2D_STATUS_ACTIVE, active) |
         RD2D_FIELD_PUT(RD2D_STATUS_FAILED, failed) | RD2D_FIELD_PUT(RD2D_STATUS_RATE, rate) |
         RD2D_FIELD_PUT(RD2D_STATUS_OFFSET_SMALL, offset_small) |
         RD2D_FIELD_PUT(RD2D_STATUS_SB_UP, sb_up) |
         RD2D_FIELD_PUT(RD2D_STATUS_RX_WIDTH, rx_width) |
         RD2D_FIELD_PUT(RD2D_STATUS_TX_WIDTH, tx_width);
}

unsigned int tb_regs_lane(unsigned int code, unsigned int window, unsigned int fail_sweep,
                          unsigned int fail_corr)
{
  return RD2D_FIELD_PUT(RD2D_LANE_CODE, code) | RD2D_FIELD_PUT(RD2D_LANE_WINDOW, window) |
         RD2D_FIELD_PUT(RD2D_LANE_FAIL_SWEEP, fail_sweep) |
         RD2D_FIELD_PUT(RD2D_LANE_FAIL_CORR, fail_corr);
}

unsigned int tb_regs_bond_status(unsigned int rx_place, unsigned int tx_place,
                                 unsigned int m1_rx_width, unsigned int m1_tx_width)
{
  return RD2D_FIELD_PUT(RD2D_BOND_STATUS_RX_PLACE, rx_place) |
         RD2D_FIELD_PUT(RD2D_BOND_STATUS_TX_PLACE, tx_place) |
         RD2D_FIELD_PUT(RD2D_BOND_STATUS_M1_RX_WIDTH, m1_rx_width) |
         RD2D_FIELD_PUT(RD2D_BOND_STATUS_M1_TX_WIDTH, m1_tx_width);
}

unsigned int tb_regs_rmt_status(unsigned int busy, unsigned int done, unsigned int timeout,
                                unsigned int error)
{
  return RD2D_FIELD_PUT(RD2D_RMT_STATUS_BUSY, busy) | RD2D_FIELD_PUT(RD2D_RMT_STATUS_DONE, done) |
         RD2D_FIELD_PUT(RD2D_RMT_STATUS_TIMEOUT, timeout) |
         RD2D_FIELD_PUT(RD2D_RMT_STATUS_ERROR, error);
}

unsigned int tb_regs_const(int which)
{
  switch (which) {
  case 0: return RD2D_CTRL_RETRAIN_MASK << RD2D_CTRL_RETRAIN_SHIFT;
  case 1: return RD2D_CTRL_CNT_CLEAR_MASK << RD2D_CTRL_CNT_CLEAR_SHIFT;
  case 2: return RD2D_RMT_CTRL_START_MASK << RD2D_RMT_CTRL_START_SHIFT;
  case 3: return RD2D_RMT_CTRL_WRITE_MASK << RD2D_RMT_CTRL_WRITE_SHIFT;
  case 4: return RD2D_IRQ_LINK_UP;
  case 5: return RD2D_IRQ_LINK_DOWN;
  case 6: return RD2D_IRQ_FAILED;
  case 7: return RD2D_IRQ_OFFSET_SMALL;
  case 8: return RD2D_IRQ_CRC_ERR;
  case 9: return RD2D_IRQ_REMOTE_DONE;
  case 10: return RD2D_PLACE_SPLIT;
  case 11: return RD2D_PLACE_M0;
  case 12: return RD2D_PLACE_M1;
  case 13: return RD2D_IRQ_CRYPT_ALL;
  case 14: return RD2D_IRQ_INTEGRITY;
  case 15: return RD2D_IRQ_SET_HELD;
  case 16: return RD2D_IRQ_CTR_MAX;
  case 17: return RD2D_IRQ_KEY_REFUSED;
  case 18: return RD2D_CRYPT_CTRL_SWITCH_MASK << RD2D_CRYPT_CTRL_SWITCH_SHIFT;
  default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
