#include <string.h>

#include "rd2d_regs.h"

/* header values looked up by name without the RD2D_ prefix, -1 when unknown */
int rd2d_reg_const(const char *name)
{
  static const struct {
    const char *name;
    int value;
  } table[] = {
    {"STATUS_FAILED_SHIFT", RD2D_STATUS_FAILED_SHIFT},
    {"STATUS_STATE_MASK", RD2D_STATUS_STATE_MASK},
    {"CTRL_CNT_CLEAR_SHIFT", RD2D_CTRL_CNT_CLEAR_SHIFT},
    {"CFG_LINK_RESET", RD2D_CFG_LINK_RESET},
    {"CFG_REPLAY_RESET", RD2D_CFG_REPLAY_RESET},
    {"CFG_TRAIN_RESET", RD2D_CFG_TRAIN_RESET},
    {"CFG_SB_RESET", RD2D_CFG_SB_RESET},
    {"CFG_OFFSET_RESET", RD2D_CFG_OFFSET_RESET},
    {"CFG_REPLAY_TIMER_SHIFT", RD2D_CFG_REPLAY_TIMER_SHIFT},
    {"CFG_REPLAY_TIMER_RETRAIN_SHIFT", RD2D_CFG_REPLAY_TIMER_RETRAIN_SHIFT},
    {"CFG_TRAIN_STEP_TIMEOUT_SHIFT", RD2D_CFG_TRAIN_STEP_TIMEOUT_SHIFT},
    {"CFG_TRAIN_ATTEMPTS_SHIFT", RD2D_CFG_TRAIN_ATTEMPTS_SHIFT},
    {"CFG_SB_TIMEOUT_SHIFT", RD2D_CFG_SB_TIMEOUT_SHIFT},
    {"IRQ_LINK_UP", RD2D_IRQ_LINK_UP},
    {"IRQ_LINK_DOWN", RD2D_IRQ_LINK_DOWN},
    {"IRQ_FAILED", RD2D_IRQ_FAILED},
    {"IRQ_CRC_ERR", RD2D_IRQ_CRC_ERR},
    {"IRQ_REMOTE_DONE", RD2D_IRQ_REMOTE_DONE},
    {"IRQ_ALL", RD2D_IRQ_ALL},
  };
  size_t i;

  for (i = 0; i < sizeof(table) / sizeof(table[0]); i++)
    if (strcmp(table[i].name, name) == 0)
      return table[i].value;
  return -1;
}
