#include <stdint.h>
#include <zlib.h>

#include "rd2d_regs.h"

/* the simulator passes a packed bit vector as 32-bit words, lowest first */
typedef uint32_t svBitVecVal;

/* bytes 0..251 of the flit, byte k in bits 8k+7:8k */
unsigned int rd2d_flit_crc(const svBitVecVal *flit)
{
  unsigned char bytes[252];
  int i;

  for (i = 0; i < 252; i++)
    bytes[i] = (unsigned char)(flit[i / 4] >> (8 * (i % 4)));
  return (unsigned int)crc32(0UL, bytes, 252U);
}

/* index order matches the testbench's register list */
int rd2d_reg_addr(int index)
{
  static const int table[] = {
    RD2D_REG_ID, RD2D_REG_CTRL, RD2D_REG_CFG_LINK, RD2D_REG_CFG_OFFSET, RD2D_REG_CFG_WEIGHT,
    RD2D_REG_CFG_DWELL, RD2D_REG_CFG_EYE, RD2D_REG_CFG_REPLAY, RD2D_REG_CFG_TRAIN, RD2D_REG_CFG_B_AGE,
    RD2D_REG_CFG_SB, RD2D_REG_STATUS, RD2D_REG_LATENCY, RD2D_REG_RX_FAIL0, RD2D_REG_TX_FAIL0,
    RD2D_REG_CNT_CRC, RD2D_REG_CNT_REPLAY, RD2D_REG_CNT_TIMER, RD2D_REG_CNT_LATE, RD2D_REG_CNT_RETRAIN,
    RD2D_REG_CNT_SB_RETX, RD2D_REG_CNT_DROP, RD2D_REG_LINKUP_CYCLES, RD2D_REG_IRQ_STATUS,
    RD2D_REG_IRQ_ENABLE, RD2D_REG_LANE_BASE, RD2D_REG_RMT_ADDR, RD2D_REG_RMT_WDATA, RD2D_REG_RMT_CTRL,
    RD2D_REG_RMT_STATUS, RD2D_REG_RMT_RDATA,
  };

  if (index < 0 || index >= (int)(sizeof(table) / sizeof(table[0])))
    return -1;
  return (int)table[index];
}

/* bit positions of the fields the testbench reads and writes */
int rd2d_reg_field(int index)
{
  static const int table[] = {
    RD2D_STATUS_STATE_SHIFT, RD2D_STATUS_ACTIVE_SHIFT, RD2D_STATUS_RATE_SHIFT, RD2D_STATUS_RX_WIDTH_SHIFT,
    RD2D_STATUS_TX_WIDTH_SHIFT, RD2D_LANE_CODE_SHIFT, RD2D_LANE_WINDOW_SHIFT, RD2D_LANE_FAIL_SWEEP_SHIFT,
    RD2D_LANE_FAIL_CORR_SHIFT, RD2D_CTRL_RETRAIN_SHIFT, RD2D_CFG_LINK_RATE_SHIFT, RD2D_CFG_LINK_FORCE_X32_SHIFT,
    RD2D_STATUS_SB_UP_SHIFT, RD2D_RMT_CTRL_START_SHIFT, RD2D_RMT_CTRL_WRITE_SHIFT, RD2D_RMT_STATUS_BUSY_SHIFT,
    RD2D_RMT_STATUS_DONE_SHIFT, RD2D_RMT_STATUS_TIMEOUT_SHIFT, RD2D_RMT_STATUS_ERROR_SHIFT,
    RD2D_CFG_EYE_HYST_SHIFT,
  };

  if (index < 0 || index >= (int)(sizeof(table) / sizeof(table[0])))
    return -1;
  return (int)table[index];
}

unsigned int rd2d_id_value(void)
{
  return RD2D_ID_VALUE;
}
