#include <stdint.h>

#include "apf_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

// REGISTER HEADER VALUES
// Listed in the order of regs_mirror_check() in apf_tb_pkg.sv, ended by all ones. A macro that
// the header lacks gives a value no register has, so the check names it instead of the build
// failing for every test.
#define HEADER_MISSING 0xBAD0BAD0u
#define ENTRY(value) {(uint32_t)(value), #value}

#ifdef APF_CNT_PATTERN_WRITE_DROP
#define PATTERN_WRITE_DROP ENTRY(APF_CNT_PATTERN_WRITE_DROP)
#else
#define PATTERN_WRITE_DROP {HEADER_MISSING, "APF_CNT_PATTERN_WRITE_DROP missing"}
#endif

#if defined(APF_EP_MISS) && defined(APF_EP_POLL) && defined(APF_EP_MESH)
#define EPOCH_GLOBAL ENTRY(APF_EP_MISS), ENTRY(APF_EP_POLL), ENTRY(APF_EP_MESH)
#else
#define EPOCH_GLOBAL                                                                    \
  {HEADER_MISSING, "APF_EP_MISS missing"}, {HEADER_MISSING, "APF_EP_POLL missing"},   \
      {HEADER_MISSING, "APF_EP_MESH missing"}
#endif

#if defined(APF_EP_COUNT_MASK) && defined(APF_EP_MESH_LOAD_MASK)
#define EPOCH_MASKS                                                      \
  ENTRY(APF_EP_COUNT_MASK << APF_EP_COUNT_SHIFT),                        \
      ENTRY(APF_EP_MESH_LOAD_MASK << APF_EP_MESH_LOAD_SHIFT)
#else
#define EPOCH_MASKS                                                                        \
  {HEADER_MISSING, "APF_EP_COUNT_MASK missing"},                                        \
      {HEADER_MISSING, "APF_EP_MESH_LOAD_MASK missing"}
#endif

#if defined(APF_EP_ISSUED) && defined(APF_EP_USEFUL) && defined(APF_EP_LATE) && \
    defined(APF_EP_USELESS)
#define EPOCH_ENGINE(e) \
  ENTRY(APF_EP_ISSUED(e)), ENTRY(APF_EP_USEFUL(e)), ENTRY(APF_EP_LATE(e)), ENTRY(APF_EP_USELESS(e))
#else
#define EPOCH_ENGINE(e)                                                                    \
  {HEADER_MISSING, "APF_EP_ISSUED missing"}, {HEADER_MISSING, "APF_EP_USEFUL missing"},   \
      {HEADER_MISSING, "APF_EP_LATE missing"}, {HEADER_MISSING, "APF_EP_USELESS missing"}
#endif

#define ENGINE_BLOCK(e)                                                                  \
  ENTRY(APF_CNT_INTAKE_DROP(e)), ENTRY(APF_REG_ENG_STATIC(e)), ENTRY(APF_REG_ENG_LEVEL(e, 4)), \
      EPOCH_ENGINE(e)

#ifdef APF_ROW_LEVEL_RESET_ENG
#define LEVEL1_ROWS                                                                         \
  ENTRY(APF_ROW_LEVEL_RESET_ENG(0, 1)), ENTRY(APF_ROW_LEVEL_RESET_ENG(1, 1)),             \
      ENTRY(APF_ROW_LEVEL_RESET_ENG(2, 1)), ENTRY(APF_ROW_LEVEL_RESET_ENG(3, 1))
#else
#define LEVEL1_ROWS                                                                         \
  {HEADER_MISSING, "APF_ROW_LEVEL_RESET_ENG missing"},                                     \
      {HEADER_MISSING, "APF_ROW_LEVEL_RESET_ENG missing"},                                 \
      {HEADER_MISSING, "APF_ROW_LEVEL_RESET_ENG missing"},                                 \
      {HEADER_MISSING, "APF_ROW_LEVEL_RESET_ENG missing"}
#endif

typedef struct {
  uint32_t value;
  const char *name;
} header_entry_t;

static const header_entry_t header_values[] = {
    ENTRY(APF_REG_ID), ENTRY(APF_REG_HWCFG), ENTRY(APF_REG_CTRL), ENTRY(APF_REG_CMD),
    ENTRY(APF_REG_STATUS), ENTRY(APF_REG_LEVELS), ENTRY(APF_REG_ISSUE), ENTRY(APF_REG_AGE),
    ENTRY(APF_REG_EPOCH), ENTRY(APF_REG_FBTHR), ENTRY(APF_REG_FBCTL), ENTRY(APF_REG_MESHCEIL),
    ENTRY(APF_REG_STRIDE), ENTRY(APF_ID_VALUE), ENTRY(APF_ENGINES_BUILT), ENTRY(APF_CTRL_RESET),
    ENTRY(APF_ISSUE_RESET), ENTRY(APF_AGE_RESET), ENTRY(APF_EPOCH_RESET), ENTRY(APF_FBTHR_RESET),
    ENTRY(APF_FBCTL_RESET), ENTRY(APF_MESHCEIL_RESET), ENTRY(APF_STRIDE_RESET),
    ENTRY(APF_ROW_STATIC_RESET), ENTRY(APF_CNT_ISSUED(0)), ENTRY(APF_CNT_QUEUE_REPLACE(0)),
    ENTRY(APF_CNT_DEMAND), ENTRY(APF_CNT_SPURIOUS), ENTRY(APF_CNT_TIMEOUT),
    ENTRY(APF_CNT_QUEUE_AGE_OUT), ENTRY(APF_CNT_EPOCH), ENTRY(APF_REG_ENG_STATIC(1)),
    ENTRY(APF_REG_ENG_LEVEL(0, 4)), ENTRY(APF_ROW_LEVEL_RESET(0)), ENTRY(APF_ROW_LEVEL_RESET(3)),
    ENTRY(APF_ROW(64, 8, 1)),
    ENTRY(APF_PUT(APF_ISSUE_CAP, 48) | APF_PUT(APF_ISSUE_L2_FILL_THRESHOLD, 1) |
          APF_PUT(APF_ISSUE_LLC_SAMPLE, 4)),
    ENTRY(APF_PUT(APF_AGE_QUEUE_LIMIT, 32) | APF_PUT(APF_AGE_INFLIGHT_TIMEOUT, 256)),
    ENTRY(APF_CMD_FLUSH), ENTRY(APF_CMD_CLEAR_COUNTERS), ENTRY(APF_CMD_CLEAR_TIMEOUT),
    ENTRY(APF_STATUS_INFLIGHT_MASK << APF_STATUS_INFLIGHT_SHIFT),
    ENTRY(APF_STATUS_TIMEOUT_MASK << APF_STATUS_TIMEOUT_SHIFT), ENTRY(APF_CNT_BURST_AGE_OUT(0)),
    ENTRY(APF_CNT_QUEUE_FULL_DROP(0)), ENTRY(APF_CNT_BURST_DROP(0)), ENTRY(APF_REG_STREAM),
    ENTRY(APF_STREAM_RESET),
    ENTRY(APF_PUT(APF_STREAM_WINDOW, 64) | APF_PUT(APF_STREAM_CONFIRMATIONS, 3)),
    ENTRY(APF_LEVELS_RESET), ENTRY(APF_NUM_GLOBAL_COUNTERS), PATTERN_WRITE_DROP,
    ENTRY(APF_STATUS_SWEEP_BUSY_MASK << APF_STATUS_SWEEP_BUSY_SHIFT), EPOCH_GLOBAL, EPOCH_MASKS,
    ENGINE_BLOCK(0), ENGINE_BLOCK(1), ENGINE_BLOCK(2), ENGINE_BLOCK(3), LEVEL1_ROWS,
    {0xFFFFFFFFu, "end of list"}};

static int header_entries(void) { return (int)(sizeof header_values / sizeof header_values[0]); }

uint32_t apf_tb_header_value(int index) {
  if (index < 0 || index >= header_entries()) return 0;
  return header_values[index].value;
}

const char *apf_tb_header_name(int index) {
  if (index < 0 || index >= header_entries()) return "past the end of the list";
  return header_values[index].name;
}

#ifdef __cplusplus
}
#endif
