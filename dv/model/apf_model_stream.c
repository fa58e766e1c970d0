#include "apf_model_state.h"

static int64_t smallest(int64_t a, int64_t b) { return a < b ? a : b; }

static int64_t magnitude(int64_t value) { return value < 0 ? -value : value; }

// TRIGGER
static void stream_trigger(tracker_t *tracker, int level) {
  uint32_t row = engine_row(APF_ENG_STREAM, level);
  int64_t distance = APF_GET(row, APF_ROW_DISTANCE);
  int64_t degree = APF_GET(row, APF_ROW_DEGREE);
  int direction = tracker->direction;

  uint64_t first = tracker->region << (tracker->shift - 6);
  uint64_t final = first + (1ull << (tracker->shift - 6)) - 1;
  int64_t room = direction > 0 ? (int64_t)(final - tracker->head) : (int64_t)(tracker->head - first);
  int64_t ahead = (int64_t)(tracker->head - tracker->last) * direction;
  int64_t count = smallest(smallest(degree, distance - ahead), room);
  if (count <= 0) return;
  if (level0_suppressed(APF_ENG_STREAM, level)) return;

  int conf = tracker->conf;
  int fill = candidate_fill(row, conf);
  for (int64_t k = 1; k <= count; k++) {
    uint64_t line = (tracker->head + (uint64_t)(k * direction)) & LINE_MASK;
    candidate_add(line, APF_ENG_STREAM, conf, fill);
    if (m.exact) prediction_add(line, APF_ENG_STREAM, conf, fill);
  }
  tracker->head += (uint64_t)(count * direction);
  m.last_event = m.cycle;
}

// TRACKER UPDATE
static void stream_update(tracker_t *tracker, uint64_t line, int level) {
  int64_t step = (int64_t)(line - tracker->last);
  int changed = step != 0 && step * tracker->direction >= 0;

  if (changed && tracker->direction == 0) {
    tracker->direction = step > 0 ? 1 : -1;
    tracker->last = line;
    tracker->head = line;
    tracker->conf = 1;
  } else if (changed) {
    if (tracker->conf < CONF_MAX) tracker->conf++;
    tracker->last = line;
    if ((int64_t)(line - tracker->head) * tracker->direction > 0) tracker->head = line;
  }

  uint32_t confirmations = APF_GET(m.stream_cfg, APF_STREAM_CONFIRMATIONS);
  if ((uint32_t)tracker->conf >= confirmations) tracker->active = 1;
  else if (!STREAM_ACTIVE_STICKY) tracker->active = 0;
  if (tracker->active && changed) stream_trigger(tracker, level);
}

// MATCH AND ALLOCATION
static int tracker_matches(const tracker_t *tracker, uint64_t line, int shift, uint64_t region) {
  if (!tracker->valid || tracker->shift != shift || tracker->region != region) return 0;
  int64_t step = (int64_t)(line - tracker->last);
  if (magnitude(step) <= (int64_t)APF_GET(m.stream_cfg, APF_STREAM_WINDOW)) return 1;
  int64_t to_head = (int64_t)(tracker->head - line) * tracker->direction;
  return tracker->active && step * tracker->direction > 0 && to_head >= 0;
}

static int tracker_victim(void) {
  int victim = 0;
  for (int i = 0; i < STREAM_TRACKERS; i++) {
    if (!m.tracker[i].valid) return i;
    if (m.tracker[i].used < m.tracker[victim].used) victim = i;
  }
  return victim;
}

static void stream_access(uint64_t line, int shift, int level) {
  uint64_t region = line >> (shift - 6);
  for (int i = 0; i < STREAM_TRACKERS; i++) {
    if (!tracker_matches(&m.tracker[i], line, shift, region)) continue;
    m.tracker[i].used = ++m.tracker_clock;
    stream_update(&m.tracker[i], line, level);
    return;
  }

  tracker_t *tracker = &m.tracker[tracker_victim()];
  int active = STREAM_ALLOC_CLEARS_ACTIVE ? 0 : tracker->valid && tracker->active;
  tracker->valid = 1;
  tracker->shift = shift;
  tracker->region = region;
  tracker->last = line;
  tracker->head = line;
  tracker->direction = 0;
  tracker->conf = 0;
  tracker->active = active;
  tracker->used = ++m.tracker_clock;
}

// POP
// Called once a cycle, before the cycle's register writes, so the access
// sees every write of earlier cycles.
void stream_pop(void) {
  if (!intake_ready(APF_ENG_STREAM)) return;
  intake_t entry = intake_pop(APF_ENG_STREAM);
  m.intake[APF_ENG_STREAM].next_leave = m.cycle + 1;
  if (STREAM_POP_CHECKS_ENABLE && !engine_enabled(APF_ENG_STREAM)) return;

  int region_2m = STREAM_REGION_AT_POP ? (int)APF_GET(m.ctrl, APF_CTRL_REGION_2M) : entry.region_2m;
  int shift = region_2m && entry.large_page ? 21 : 12;
  stream_access(entry.line, shift, entry.level);
}
