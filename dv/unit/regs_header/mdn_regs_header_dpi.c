#include <stdio.h>

#include "../../../include/mdn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  char name[32];
  unsigned offset;
  unsigned reset;
} header_reg_t;

#define MAX_REGS 200

static header_reg_t regs[MAX_REGS];
static int reg_count = -1;

static void add(const char *name, unsigned offset, unsigned reset) {
  if (reg_count < MAX_REGS) {
    snprintf(regs[reg_count].name, sizeof regs[reg_count].name, "%s", name);
    regs[reg_count].offset = offset;
    regs[reg_count].reset = reset;
  }
  reg_count++;
}

#define ADD(name) add(#name, MDN_REG_##name, MDN_REG_##name##_RESET)

static void build(void) {
  char name[32];
  unsigned s, r, w, p, f, i;

  reg_count = 0;
  ADD(ID);
  ADD(VERSION);
  ADD(BUILD);
  ADD(INIT_CTRL);
  ADD(INIT_STATUS);
  ADD(STATUS);
  ADD(PWR_STATUS);
  ADD(MARK);
  ADD(INT_RAW);
  ADD(INT_ENABLE);
  ADD(INT_STATUS);
  ADD(TIM_ROW);
  ADD(TIM_ACT);
  ADD(TIM_CCD);
  ADD(TIM_RECOV);
  ADD(TIM_BUS);
  ADD(TIM_PWR);
  ADD(TIM_LAT);
  ADD(TIM_RFC);
  ADD(TIM_RFM);
  ADD(TIM_LONG);
  ADD(TIM_REFI);
  ADD(MAP_BG);
  ADD(MAP_BA);
  ADD(MAP_COL0);
  ADD(MAP_COL1);
  ADD(MAP_ROW0);
  ADD(MAP_ROW1);
  ADD(MAP_ROW2);
  ADD(MAP_ROW3);
  ADD(MAP_ROW4);
  ADD(MAP_CTRL);
  ADD(MAP_CAP);
  ADD(ECC_MODE);
  ADD(REF_CTRL);
  ADD(INIT_CFG);
  ADD(INIT_HOLD);
  ADD(INIT_WAIT);
  ADD(SCHED_PAGE);
  ADD(SCHED_WM);
  ADD(SCHED_AGE);
  ADD(SCHED_QOS);
  ADD(RH_CTRL);
  ADD(RH_RAA);
  ADD(SCRUB_CTRL);
  ADD(SCRUB_INT);
  ADD(DEV_THR);
  ADD(PWR_CTRL);
  ADD(PWR_SR_IDLE);
  for (s = 0; s < 2; s++) {
    for (r = 0; r < 2; r++) {
      for (w = 0; w < 3; w++) {
        snprintf(name, sizeof name, "DEV_CNT_%u_%u_%u", s, r, w);
        add(name, MDN_REG_DEV_CNT(s, r, w), MDN_REG_DEV_CNT_RESET);
      }
    }
  }
  add("ERRLOG_HEAD0", MDN_REG_ERRLOG_HEAD0, MDN_REG_ERRLOG_RESET);
  add("ERRLOG_HEAD1", MDN_REG_ERRLOG_HEAD1, MDN_REG_ERRLOG_RESET);
  add("ERRLOG_HEAD2", MDN_REG_ERRLOG_HEAD2, MDN_REG_ERRLOG_RESET);
  add("ERRLOG_POP", MDN_REG_ERRLOG_POP, MDN_REG_ERRLOG_RESET);
  add("ERRLOG_STATUS", MDN_REG_ERRLOG_STATUS, MDN_REG_ERRLOG_RESET);
  add("ERRLOG_OVF", MDN_REG_ERRLOG_OVF, MDN_REG_ERRLOG_RESET);
  for (s = 0; s < 2; s++) {
    for (f = 0; f < MDN_EVT_SUBCH_NUM; f++) {
      snprintf(name, sizeof name, "EVT_S%u_%u", s, f);
      add(name, MDN_REG_EVT_SUBCH(s, f), MDN_REG_EVT_RESET);
    }
  }
  for (p = 0; p < 2; p++) {
    for (f = 0; f < MDN_EVT_PORT_NUM; f++) {
      snprintf(name, sizeof name, "EVT_P%u_%u", p, f);
      add(name, MDN_REG_EVT_PORT(p, f), MDN_REG_EVT_RESET);
    }
  }
  for (i = 0; i < MDN_MRW_LIST_DEPTH; i++) {
    snprintf(name, sizeof name, "MRW_LIST_%u", i);
    add(name, MDN_REG_MRW_LIST(i), MDN_REG_MRW_LIST_RESET);
  }
}

int mdn_header_count(void) {
  if (reg_count < 0) build();
  return reg_count;
}

const char *mdn_header_name(int i) {
  if (reg_count < 0) build();
  return (i >= 0 && i < reg_count && i < MAX_REGS) ? regs[i].name : "";
}

unsigned mdn_header_offset(int i) {
  if (reg_count < 0) build();
  return (i >= 0 && i < reg_count && i < MAX_REGS) ? regs[i].offset : 0xFFFFFFFFu;
}

unsigned mdn_header_reset(int i) {
  if (reg_count < 0) build();
  return (i >= 0 && i < reg_count && i < MAX_REGS) ? regs[i].reset : 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
