/* The register map as the C header gives it, for the register-map test */

#include <string.h>

#include "../../sw/coc_regs.h"

/* Verilator compiles this file as C++, and the DPI names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

enum { IN_GLOBAL = 0, IN_PAGE = 1 };

struct reg_desc {
  const char *name;
  int page;
  unsigned offset;
  unsigned access;
  unsigned wmask;
};

static const struct reg_desc regs[] = {
  {"ID", IN_GLOBAL, COC_GLB_ID, COC_GLB_ID_ACCESS, COC_GLB_ID_WMASK},
  {"PARAMS", IN_GLOBAL, COC_GLB_PARAMS, COC_GLB_PARAMS_ACCESS, COC_GLB_PARAMS_WMASK},
  {"CTRL", IN_GLOBAL, COC_GLB_CTRL, COC_GLB_CTRL_ACCESS, COC_GLB_CTRL_WMASK},
  {"STATUS", IN_GLOBAL, COC_GLB_STATUS, COC_GLB_STATUS_ACCESS, COC_GLB_STATUS_WMASK},
  {"QUANTUM", IN_GLOBAL, COC_GLB_QUANTUM, COC_GLB_QUANTUM_ACCESS, COC_GLB_QUANTUM_WMASK},
  {"BUDGET_WINDOW", IN_GLOBAL, COC_GLB_BUDGET_WINDOW, COC_GLB_BUDGET_WINDOW_ACCESS,
   COC_GLB_BUDGET_WINDOW_WMASK},
  {"SLICE_MIN", IN_GLOBAL, COC_GLB_SLICE_MIN, COC_GLB_SLICE_MIN_ACCESS,
   COC_GLB_SLICE_MIN_WMASK},
  {"RELEASE_ALLOW", IN_GLOBAL, COC_GLB_RELEASE_ALLOW, COC_GLB_RELEASE_ALLOW_ACCESS,
   COC_GLB_RELEASE_ALLOW_WMASK},
  {"IRQ_SUMMARY", IN_GLOBAL, COC_GLB_IRQ_SUMMARY, COC_GLB_IRQ_SUMMARY_ACCESS,
   COC_GLB_IRQ_SUMMARY_WMASK},
  {"PORT_STALL", IN_GLOBAL, COC_GLB_PORT_STALL, COC_GLB_PORT_STALL_ACCESS,
   COC_GLB_PORT_STALL_WMASK},
  {"CTRL", IN_PAGE, COC_PAGE_CTRL, COC_PAGE_CTRL_ACCESS, COC_PAGE_CTRL_WMASK},
  {"JOB_INITIAL", IN_PAGE, COC_PAGE_JOB_INITIAL, COC_PAGE_JOB_INITIAL_ACCESS,
   COC_PAGE_JOB_INITIAL_WMASK},
  {"JOB_FIRMWARE", IN_PAGE, COC_PAGE_JOB_FIRMWARE, COC_PAGE_JOB_FIRMWARE_ACCESS,
   COC_PAGE_JOB_FIRMWARE_WMASK},
  {"JOB_PERIODIC", IN_PAGE, COC_PAGE_JOB_PERIODIC, COC_PAGE_JOB_PERIODIC_ACCESS,
   COC_PAGE_JOB_PERIODIC_WMASK},
  {"WEIGHT", IN_PAGE, COC_PAGE_WEIGHT, COC_PAGE_WEIGHT_ACCESS, COC_PAGE_WEIGHT_WMASK},
  {"BUDGET", IN_PAGE, COC_PAGE_BUDGET, COC_PAGE_BUDGET_ACCESS, COC_PAGE_BUDGET_WMASK},
  {"SLICE_MAX", IN_PAGE, COC_PAGE_SLICE_MAX, COC_PAGE_SLICE_MAX_ACCESS,
   COC_PAGE_SLICE_MAX_WMASK},
  {"MSTR_TIMEOUT", IN_PAGE, COC_PAGE_MSTR_TIMEOUT, COC_PAGE_MSTR_TIMEOUT_ACCESS,
   COC_PAGE_MSTR_TIMEOUT_WMASK},
  {"UPD_TIMEOUT", IN_PAGE, COC_PAGE_UPD_TIMEOUT, COC_PAGE_UPD_TIMEOUT_ACCESS,
   COC_PAGE_UPD_TIMEOUT_WMASK},
  {"RECOVER_TIME", IN_PAGE, COC_PAGE_RECOVER_TIME, COC_PAGE_RECOVER_TIME_ACCESS,
   COC_PAGE_RECOVER_TIME_WMASK},
  {"DATA_TIMEOUT", IN_PAGE, COC_PAGE_DATA_TIMEOUT, COC_PAGE_DATA_TIMEOUT_ACCESS,
   COC_PAGE_DATA_TIMEOUT_WMASK},
  {"PERIODIC_TIMER", IN_PAGE, COC_PAGE_PERIODIC_TIMER, COC_PAGE_PERIODIC_TIMER_ACCESS,
   COC_PAGE_PERIODIC_TIMER_WMASK},
  {"MSTR_CFG", IN_PAGE, COC_PAGE_MSTR_CFG, COC_PAGE_MSTR_CFG_ACCESS, COC_PAGE_MSTR_CFG_WMASK},
  {"TRACK_GAIN", IN_PAGE, COC_PAGE_TRACK_GAIN, COC_PAGE_TRACK_GAIN_ACCESS,
   COC_PAGE_TRACK_GAIN_WMASK},
  {"TRACK_CTRL", IN_PAGE, COC_PAGE_TRACK_CTRL, COC_PAGE_TRACK_CTRL_ACCESS,
   COC_PAGE_TRACK_CTRL_WMASK},
  {"WR_DRIFT_GAIN", IN_PAGE, COC_PAGE_WR_DRIFT_GAIN, COC_PAGE_WR_DRIFT_GAIN_ACCESS,
   COC_PAGE_WR_DRIFT_GAIN_WMASK},
  {"STATUS", IN_PAGE, COC_PAGE_STATUS, COC_PAGE_STATUS_ACCESS, COC_PAGE_STATUS_WMASK},
  {"ERROR", IN_PAGE, COC_PAGE_ERROR, COC_PAGE_ERROR_ACCESS, COC_PAGE_ERROR_WMASK},
  {"ERROR_INFO", IN_PAGE, COC_PAGE_ERROR_INFO, COC_PAGE_ERROR_INFO_ACCESS,
   COC_PAGE_ERROR_INFO_WMASK},
  {"IRQ_ENABLE", IN_PAGE, COC_PAGE_IRQ_ENABLE, COC_PAGE_IRQ_ENABLE_ACCESS,
   COC_PAGE_IRQ_ENABLE_WMASK},
  {"IRQ_STATUS", IN_PAGE, COC_PAGE_IRQ_STATUS, COC_PAGE_IRQ_STATUS_ACCESS,
   COC_PAGE_IRQ_STATUS_WMASK},
  {"HOST_VREF", IN_PAGE, COC_PAGE_HOST_VREF, COC_PAGE_HOST_VREF_ACCESS,
   COC_PAGE_HOST_VREF_WMASK},
  {"FENCE_COUNT", IN_PAGE, COC_PAGE_FENCE_COUNT, COC_PAGE_FENCE_COUNT_ACCESS,
   COC_PAGE_FENCE_COUNT_WMASK},
  {"REFUSAL_COUNT", IN_PAGE, COC_PAGE_REFUSAL_COUNT, COC_PAGE_REFUSAL_COUNT_ACCESS,
   COC_PAGE_REFUSAL_COUNT_WMASK},
  {"UPDATE_COUNT", IN_PAGE, COC_PAGE_UPDATE_COUNT, COC_PAGE_UPDATE_COUNT_ACCESS,
   COC_PAGE_UPDATE_COUNT_WMASK},
  {"JOB_COUNT", IN_PAGE, COC_PAGE_JOB_COUNT, COC_PAGE_JOB_COUNT_ACCESS,
   COC_PAGE_JOB_COUNT_WMASK},
  {"MISSED_COUNT", IN_PAGE, COC_PAGE_MISSED_COUNT, COC_PAGE_MISSED_COUNT_ACCESS,
   COC_PAGE_MISSED_COUNT_WMASK},
  {"DROPPED_COUNT", IN_PAGE, COC_PAGE_DROPPED_COUNT, COC_PAGE_DROPPED_COUNT_ACCESS,
   COC_PAGE_DROPPED_COUNT_WMASK},
};

/* PARAMS and HOST_VREF depend on the build, see coc_hdr_reset */
static const unsigned resets[] = {
  COC_GLB_ID_RESET, 0u, COC_GLB_CTRL_RESET, COC_GLB_STATUS_RESET, COC_GLB_QUANTUM_RESET,
  COC_GLB_BUDGET_WINDOW_RESET, COC_GLB_SLICE_MIN_RESET, COC_GLB_RELEASE_ALLOW_RESET,
  COC_GLB_IRQ_SUMMARY_RESET, COC_GLB_PORT_STALL_RESET,
  COC_PAGE_CTRL_RESET, COC_PAGE_JOB_INITIAL_RESET, COC_PAGE_JOB_FIRMWARE_RESET,
  COC_PAGE_JOB_PERIODIC_RESET, COC_PAGE_WEIGHT_RESET, COC_PAGE_BUDGET_RESET,
  COC_PAGE_SLICE_MAX_RESET, COC_PAGE_MSTR_TIMEOUT_RESET, COC_PAGE_UPD_TIMEOUT_RESET,
  COC_PAGE_RECOVER_TIME_RESET, COC_PAGE_DATA_TIMEOUT_RESET, COC_PAGE_PERIODIC_TIMER_RESET,
  COC_PAGE_MSTR_CFG_RESET, COC_PAGE_TRACK_GAIN_RESET, COC_PAGE_TRACK_CTRL_RESET,
  COC_PAGE_WR_DRIFT_GAIN_RESET, COC_PAGE_STATUS_RESET, COC_PAGE_ERROR_RESET,
  COC_PAGE_ERROR_INFO_RESET, COC_PAGE_IRQ_ENABLE_RESET, COC_PAGE_IRQ_STATUS_RESET,
  0u,
  COC_PAGE_FENCE_COUNT_RESET, COC_PAGE_REFUSAL_COUNT_RESET, COC_PAGE_UPDATE_COUNT_RESET,
  COC_PAGE_JOB_COUNT_RESET, COC_PAGE_MISSED_COUNT_RESET, COC_PAGE_DROPPED_COUNT_RESET,
};

#define NUM_REGS ((int)(sizeof(regs) / sizeof(regs[0])))

typedef char resets_match_regs[(sizeof(resets) / sizeof(resets[0]) == sizeof(regs) /
                                sizeof(regs[0])) ? 1 : -1];

static int valid(int index) { return index >= 0 && index < NUM_REGS; }

static unsigned clamp_field(unsigned word, unsigned mask, unsigned shift, unsigned limit) {
  unsigned value = (word & mask) >> shift;
  if (value > limit) value = limit;
  return (word & ~mask) | (value << shift);
}

int coc_hdr_count(void) { return NUM_REGS; }

const char *coc_hdr_name(int index) { return valid(index) ? regs[index].name : "none"; }

int coc_hdr_is_page(int index) { return valid(index) && regs[index].page == IN_PAGE; }

unsigned coc_hdr_addr(int index, int subch) {
  if (!valid(index)) return 0xFFFFFFFFu;
  if (regs[index].page == IN_PAGE) return COC_PAGE_BASE(subch) + regs[index].offset;
  return COC_GLB_BASE + regs[index].offset;
}

unsigned coc_hdr_access(int index) { return valid(index) ? regs[index].access : 0xFFu; }

unsigned coc_hdr_wmask(int index) { return valid(index) ? regs[index].wmask : 0u; }

unsigned coc_hdr_reset(int index, int subchs, int nibbles, int ranks, int width) {
  if (!valid(index)) return 0xDEADBEEFu;
  if (regs[index].page == IN_GLOBAL && regs[index].offset == COC_GLB_PARAMS) {
    return COC_FIELD(COC_PARAMS_SUBCH, (unsigned)subchs) |
           COC_FIELD(COC_PARAMS_NIBBLES, (unsigned)nibbles) |
           COC_FIELD(COC_PARAMS_RANKS, (unsigned)ranks) |
           COC_FIELD(COC_PARAMS_CODE_WIDTH, (unsigned)width);
  }
  if (regs[index].page == IN_PAGE && regs[index].offset == COC_PAGE_HOST_VREF) {
    return COC_PAGE_HOST_VREF_RESET((unsigned)width);
  }
  return resets[index];
}

/* Addresses of the tables and windows */
unsigned coc_hdr_page_addr(int subch, unsigned offset) { return COC_PAGE_BASE(subch) + offset; }

unsigned coc_hdr_step_addr(int kind, int entry) { return COC_STEP_ENTRY_LO(kind, entry); }

unsigned coc_hdr_mr_addr(int index) { return COC_MR_ENTRY(index); }

unsigned coc_hdr_shadow_addr(int subch, int rank, int nibble, int slot) {
  return COC_SHADOW_ADDR(subch, rank, nibble, slot);
}

/* Other constants of the header by name, so the test types none of them */
#define NAMED(name) {#name, name}

static const struct {
  const char *name;
  unsigned value;
} constants[] = {
  NAMED(COC_ERROR_SUBMIT_DROPPED_MASK),
  NAMED(COC_IRQ_ERROR_MASK),
  NAMED(COC_STATUS_BUSY_MASK),
  NAMED(COC_STATUS_BUSY_SHIFT),
  NAMED(COC_STATUS_INITIAL_LEVEL_MASK),
  NAMED(COC_STATUS_INITIAL_LEVEL_SHIFT),
  NAMED(COC_STATUS_FIRMWARE_LEVEL_MASK),
  NAMED(COC_STATUS_FIRMWARE_LEVEL_SHIFT),
  NAMED(COC_STATUS_PERIODIC_LEVEL_MASK),
  NAMED(COC_STATUS_PERIODIC_LEVEL_SHIFT),
  NAMED(COC_QUEUE_DEPTH),
  NAMED(COC_MR_ENTRIES),
  NAMED(COC_MR_ADDR_MASK),
  NAMED(COC_MR_DATA_MASK),
  NAMED(COC_STEP_KINDS),
  NAMED(COC_STEP_ENTRIES_PER_KIND),
  NAMED(COC_SHADOW_SLOTS),
  NAMED(COC_GLB_SIZE),
  NAMED(COC_PAGE_SIZE),
  NAMED(COC_STEP_END),
  NAMED(COC_MR_END),
  NAMED(COC_SHADOW_BASE),
  NAMED(COC_ACCESS_RO),
  NAMED(COC_ACCESS_RW),
  NAMED(COC_ACCESS_WO),
  NAMED(COC_ACCESS_W1C),
};

/* The value of a named constant, or all ones with *found clear */
unsigned coc_hdr_value(const char *name, int *found) {
  unsigned i;
  for (i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
    if (strcmp(constants[i].name, name) == 0) {
      *found = 1;
      return constants[i].value;
    }
  }
  *found = 0;
  return 0xFFFFFFFFu;
}

/* What a read returns after a write of a word to a read-write register */
unsigned coc_hdr_readback(int index, unsigned written, int ranks) {
  unsigned word;
  if (!valid(index)) return 0xDEADBEEFu;
  word = written & regs[index].wmask;
  if (regs[index].page != IN_PAGE) return word;
  switch (regs[index].offset) {
    case COC_PAGE_JOB_PERIODIC:
      return word & ~COC_FIELD(COC_JOB_RANKS, ~((1u << ranks) - 1u));
    case COC_PAGE_SLICE_MAX:
      return clamp_field(word, COC_SLICE_MAX_MASK, COC_SLICE_MAX_SHIFT, COC_SLICE_MAX_LIMIT);
    case COC_PAGE_MSTR_TIMEOUT:
      word = clamp_field(word, COC_MSTR_ACK_TIMEOUT_MASK, COC_MSTR_ACK_TIMEOUT_SHIFT,
                         COC_TIMEOUT_LIMIT);
      return clamp_field(word, COC_MSTR_RELEASE_TIMEOUT_MASK, COC_MSTR_RELEASE_TIMEOUT_SHIFT,
                         COC_TIMEOUT_LIMIT);
    case COC_PAGE_UPD_TIMEOUT:
      return clamp_field(word, COC_UPD_ACK_TIMEOUT_MASK, COC_UPD_ACK_TIMEOUT_SHIFT,
                         COC_TIMEOUT_LIMIT);
    default:
      return word;
  }
}

/* Whether an address is mapped in a build, from the map above */
int coc_hdr_mapped(unsigned addr, int subchs, int nibbles, int ranks) {
  int i;
  if (addr >= COC_SHADOW_BASE) {
    unsigned rel = addr - COC_SHADOW_BASE;
    unsigned subch = rel / COC_SHADOW_SUBCH_STRIDE;
    unsigned rank = (rel % COC_SHADOW_SUBCH_STRIDE) / COC_SHADOW_RANK_STRIDE;
    unsigned nibble = (rel % COC_SHADOW_RANK_STRIDE) / COC_SHADOW_NIBBLE_STRIDE;
    unsigned slot = (rel % COC_SHADOW_NIBBLE_STRIDE) / 4u;
    return subch < (unsigned)subchs && rank < (unsigned)ranks && nibble < (unsigned)nibbles &&
           slot < COC_SHADOW_SLOTS;
  }
  if (addr >= COC_MR_BASE && addr < COC_MR_END) return 1;
  if (addr >= COC_STEP_BASE && addr < COC_STEP_END) return 1;
  for (i = 0; i < NUM_REGS; i++) {
    if (regs[i].page == IN_GLOBAL && addr == COC_GLB_BASE + regs[i].offset) return 1;
    if (regs[i].page == IN_PAGE && addr >= COC_PAGE_BASE(0) &&
        addr < COC_PAGE_BASE(subchs) &&
        (addr - COC_PAGE_BASE(0)) % COC_PAGE_SIZE == regs[i].offset)
      return 1;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
