#include <stdint.h>

#include "apf_model_state.h"

#ifdef __cplusplus
extern "C" {
#endif

// MODEL TABLE SIZES
// Each entry names the configuration field of apf_pkg that the model's size stands for, and
// model_size_check() in apf_tb_pkg.sv compares it with DefaultCfg at time zero. The burst FIFOs
// and the pending queue are left out because the model does not predict the counters they drive.
#define SIZE_MISSING 0xBAD0BAD0u
#define SIZE(field, value) {(uint32_t)(value), field, #value}

typedef struct {
  uint32_t value;
  const char *field;
  const char *macro;
} model_size_t;

static const model_size_t model_sizes[] = {
    SIZE("FilterEntries", RECENT_LINES),
    SIZE("IntakeDepth", INTAKE_DEPTH),
    SIZE("StrideSets", STRIDE_SETS),
    SIZE("StrideWays", STRIDE_WAYS),
    SIZE("RecentEntries", RECENT_ISSUES),
    SIZE("InflightEntries", INFLIGHT_ENTRIES),
    SIZE("PollutionBits", POLLUTION_BITS),
    SIZE("StreamTrackers", STREAM_TRACKERS),
    SIZE("SpatialRegions", SPATIAL_ENTRIES),
    SIZE("PatternEntries", PATTERN_ENTRIES),
    SIZE("PatternBuffer", PATTERN_BUFFER),
    SIZE("CorrEntries", CORR_ENTRIES),
    SIZE("CorrHistory", CORR_HISTORY),
    {0, "", "end of list"}};

static int model_size_entries(void) { return (int)(sizeof model_sizes / sizeof model_sizes[0]); }

uint32_t apf_tb_model_size(int index) {
  if (index < 0 || index >= model_size_entries()) return SIZE_MISSING;
  return model_sizes[index].value;
}

const char *apf_tb_model_size_field(int index) {
  if (index < 0 || index >= model_size_entries()) return "";
  return model_sizes[index].field;
}

const char *apf_tb_model_size_macro(int index) {
  if (index < 0 || index >= model_size_entries()) return "past the end of the list";
  return model_sizes[index].macro;
}

#ifdef __cplusplus
}
#endif
