#include <stdint.h>

#include "cpf_regs.h"

enum { ACCESS_RW = 0, ACCESS_RO = 1, ACCESS_WO = 2 };

/* the simulator build compiles this file as C++ */
#ifdef __cplusplus
extern "C" int cpf_tb_header_reg(int offset, int *reset_value, int *writable, int *access);
#endif

/* reset value, writable bits and access of the header's register at an offset */
int cpf_tb_header_reg(int offset, int *reset_value, int *writable, int *access) {
  uint32_t address = (uint32_t)offset;
  uint32_t reset = 0;
  uint32_t mask = 0;
  int kind = ACCESS_RW;
  int found = 1;

  if (address == CPF_REG_ID) {
    reset = CPF_ID_RESET;
    kind = ACCESS_RO;
  } else if (address == CPF_REG_CTRL) {
    reset = CPF_CTRL_RESET;
    mask = CPF_CTRL_ENABLE_MASK | CPF_CTRL_ENGINE_ENABLE_MASK | CPF_CTRL_PAGE_CROSS_ALLOW_MASK;
  } else if (address == CPF_REG_THETA) {
    reset = CPF_THETA_RESET;
    mask = CPF_THETA_MISS_L1_MASK | CPF_THETA_MISS_L2_MASK | CPF_THETA_COV_MASK;
  } else if (address == CPF_REG_EPOCH) {
    reset = CPF_EPOCH_RESET;
    mask = CPF_EPOCH_LENGTH_MASK | CPF_EPOCH_USE_COUNT_MASK;
  } else if (address == CPF_REG_EXTRACT) {
    reset = CPF_EXTRACT_RESET;
    mask = CPF_EXTRACT_OFFSET_DIV_MASK;
  } else if (address == CPF_REG_CONF) {
    reset = CPF_CONF_RESET;
    mask = CPF_CONF_INIT_MASK | CPF_CONF_PROBATION_PERIOD_MASK;
  } else if (address == CPF_REG_TRACKER) {
    reset = CPF_TRACKER_RESET;
    mask = CPF_TRACKER_AGE_MASK;
  } else if (address == CPF_REG_ARBITER) {
    reset = CPF_ARBITER_RESET;
    mask = CPF_ARBITER_PRIORITY_CORR_MASK | CPF_ARBITER_PRIORITY_STRIDE_MASK |
           CPF_ARBITER_PRIORITY_STREAM_MASK | CPF_ARBITER_PRIORITY_SPATIAL_MASK |
           CPF_ARBITER_ACCURACY_HIGH_MASK | CPF_ARBITER_ACCURACY_LOW_MASK;
  } else if (address == CPF_REG_BASELINE) {
    reset = CPF_BASELINE_RESET;
    mask = CPF_BASELINE_STRIDE_DEGREE_MASK | CPF_BASELINE_STRIDE_DISTANCE_MASK |
           CPF_BASELINE_STREAM_DEGREE_MASK | CPF_BASELINE_STREAM_DISTANCE_MASK;
  } else if (address == CPF_REG_COUNTER_CLEAR) {
    reset = CPF_COUNTER_CLEAR_RESET;
    mask = CPF_COUNTER_CLEAR_MASK;
    kind = ACCESS_WO;
  } else if (address >= CPF_REG_EVENT(0) && address <= CPF_REG_EVENT(CPF_NUM_EVENTS - 1) &&
             (address & 3u) == 0) {
    reset = CPF_EVENT_RESET;
    kind = ACCESS_RO;
  } else {
    found = 0;
    for (uint32_t w = 0; w < CPF_NUM_WINDOWS; w++) {
      if (address == CPF_REG_WIN_BASE_LO(w)) {
        reset = w == 0 ? CPF_WIN0_BASE_LO_RESET : CPF_WINN_BASE_LO_RESET;
        mask = CPF_WIN_BASE_LO_MASK;
        found = 1;
      } else if (address == CPF_REG_WIN_BASE_HI(w)) {
        reset = w == 0 ? CPF_WIN0_BASE_HI_RESET : CPF_WINN_BASE_HI_RESET;
        mask = CPF_WIN_BASE_HI_MASK;
        found = 1;
      } else if (address == CPF_REG_WIN_LIMIT_LO(w)) {
        reset = w == 0 ? CPF_WIN0_LIMIT_LO_RESET : CPF_WINN_LIMIT_LO_RESET;
        mask = CPF_WIN_LIMIT_LO_MASK;
        found = 1;
      } else if (address == CPF_REG_WIN_LIMIT_HI(w)) {
        reset = w == 0 ? CPF_WIN0_LIMIT_HI_RESET : CPF_WINN_LIMIT_HI_RESET;
        mask = CPF_WIN_LIMIT_HI_MASK | CPF_WIN_ENABLE_MASK;
        found = 1;
      }
    }
  }

  *reset_value = (int)reset;
  *writable = (int)mask;
  *access = kind;
  return found;
}
