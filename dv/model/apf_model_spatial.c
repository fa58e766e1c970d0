#include <string.h>

#include "apf_model_state.h"

#define REGION_SHIFT 5
#define OFFSET_MASK (REGION_LINES - 1)

typedef struct {
  int allocated;
  int slot;
  uint64_t region;
  int trigger;
  uint32_t read_index;
  uint32_t read_tag;
  spatial_left_t settings;
  int has_write;
  pattern_write_t write;
} allocation_t;

static uint32_t pattern_index(uint32_t hash, int offset) {
  return (((hash & 0x3Fu) << REGION_SHIFT) | (uint32_t)offset) & (PATTERN_ENTRIES - 1);
}

static uint32_t pattern_tag(uint32_t hash) { return (hash >> 6) & 0x1Fu; }

void spatial_clear(void) {
  memset(m.generation, 0, sizeof m.generation);
  memset(m.pattern, 0, sizeof m.pattern);
  m.pattern_buffered = 0;
  m.pattern_read_pending = 0;
  m.spatial_left_count = 0;
  m.spatial_due_count = 0;
}

// ACTIVE GENERATION TABLE
static int generation_find(uint64_t region) {
  for (int i = 0; i < SPATIAL_ENTRIES; i++)
    if (m.generation[i].valid && m.generation[i].region == region) return i;
  return -1;
}

static int generation_victim(void) {
  int victim = 0;
  for (int i = 0; i < SPATIAL_ENTRIES; i++) {
    if (!m.generation[i].valid) return i;
    if (m.generation[i].used < m.generation[victim].used) victim = i;
  }
  return victim;
}

static void spatial_access(const spatial_left_t *left, allocation_t *allocation) {
  const intake_t *entry = &left->access;
  uint64_t region = entry->line >> REGION_SHIFT;
  int offset = (int)(entry->line & OFFSET_MASK);
  int found = generation_find(region);
  if (found >= 0) {
    m.generation[found].footprint |= 1u << offset;
    m.generation[found].used = ++m.generation_clock;
    return;
  }
  if (entry->covered) return;
  if (allocation->allocated) {
    model_fail("spatial: two allocations in one apply cycle");
    return;
  }

  int slot = generation_victim();
  generation_t *generation = &m.generation[slot];
  if (generation->valid) {
    uint32_t shared = generation->footprint & generation->prior & ~(1u << generation->trigger);
    allocation->has_write = 1;
    allocation->write.index = pattern_index(generation->hash, generation->trigger);
    allocation->write.entry.valid = 1;
    allocation->write.entry.confirmed = generation->has_prior && shared != 0;
    allocation->write.entry.tag = pattern_tag(generation->hash);
    allocation->write.entry.pattern = generation->footprint;
  }
  generation->valid = 1;
  generation->region = region;
  generation->hash = entry->hash;
  generation->trigger = offset;
  generation->footprint = 1u << offset;
  generation->has_prior = 0;
  generation->prior = 0;
  generation->used = ++m.generation_clock;

  allocation->allocated = 1;
  allocation->slot = slot;
  allocation->region = region;
  allocation->trigger = offset;
  allocation->settings = *left;
  allocation->read_index = pattern_index(entry->hash, offset);
  allocation->read_tag = pattern_tag(entry->hash);
}

// TRIGGER
// Nearest offsets first, the higher one first on equal distance. The burst
// waits for the sample cycle c + 5 and the due cycle c + 6.
static void spatial_trigger(const allocation_t *allocation, uint32_t pattern) {
  const spatial_left_t *settings = &allocation->settings;
  int distance = (int)APF_GET(settings->row, APF_ROW_DISTANCE);
  int limit = 4 * (int)APF_GET(settings->row, APF_ROW_DEGREE);
  int offsets[REGION_LINES];
  int count = 0;
  for (int step = 1; step < REGION_LINES && step <= distance; step++) {
    int pair[2] = {allocation->trigger + step, allocation->trigger - step};
    for (int i = 0; i < 2; i++)
      if (pair[i] >= 0 && pair[i] < REGION_LINES && (pattern >> pair[i]) & 1u && count < limit)
        offsets[count++] = pair[i];
  }
  if (count == 0) return;
  if (m.spatial_due_count == SPATIAL_DUE_SLOTS) {
    model_fail("spatial: more than %d triggers waiting", SPATIAL_DUE_SLOTS);
    return;
  }

  spatial_due_t *due = &m.spatial_due[(m.spatial_due_head + m.spatial_due_count++) % SPATIAL_DUE_SLOTS];
  due->leave = settings->leave;
  due->count = count;
  for (int i = 0; i < count; i++)
    due->line[i] = ((allocation->region << REGION_SHIFT) | (uint64_t)offsets[i]) & LINE_MASK;
  due->fill = settings->fill;
  due->sampled = settings->sampled;
  due->shift = settings->shift;
  due->suppressed = 0;
}

// A flush in c + 3 to c + 5 has emptied the list before the counter moves, and
// one in c + 6 after it moved
static void spatial_release(void) {
  for (int i = 0; i < m.spatial_due_count; i++) {
    spatial_due_t *due = &m.spatial_due[(m.spatial_due_head + i) % SPATIAL_DUE_SLOTS];
    if (due->leave + SPATIAL_SAMPLE_CYCLES == m.cycle && due->sampled)
      due->suppressed = level0_step(APF_ENG_SPATIAL, due->shift);
  }

  while (m.spatial_due_count > 0) {
    const spatial_due_t *due = &m.spatial_due[m.spatial_due_head];
    if (due->leave + SPATIAL_DUE_CYCLES > m.cycle) break;
    if (due->leave + SPATIAL_DUE_CYCLES < m.cycle) model_fail("spatial: candidates released late");
    m.spatial_due_head = (m.spatial_due_head + 1) % SPATIAL_DUE_SLOTS;
    m.spatial_due_count--;
    if (due->suppressed) continue;
    for (int i = 0; i < due->count; i++) {
      candidate_add(due->line[i], APF_ENG_SPATIAL, SPATIAL_CONF, due->fill);
      if (m.exact) prediction_add(due->line[i], APF_ENG_SPATIAL, SPATIAL_CONF, due->fill);
    }
    m.last_event = m.cycle;
  }
}

// PATTERN HISTORY PORT AND WRITE BUFFER
// A write drained in this cycle leaves at its end together with the push, so
// it makes room for the push.
static void pattern_port(const allocation_t *allocation) {
  if (!m.pattern_read_pending && m.pattern_buffered > 0) {
    m.pattern[m.pattern_buffer[0].index] = m.pattern_buffer[0].entry;
    memmove(&m.pattern_buffer[0], &m.pattern_buffer[1], (size_t)(m.pattern_buffered - 1) * sizeof m.pattern_buffer[0]);
    m.pattern_buffered--;
  }

  if (allocation->has_write) {
    m.pattern_buffer[m.pattern_buffered++] = allocation->write;
    if (m.pattern_buffered > PATTERN_BUFFER) {
      memmove(&m.pattern_buffer[0], &m.pattern_buffer[1], PATTERN_BUFFER * sizeof m.pattern_buffer[0]);
      m.pattern_buffered--;
      counter_add_at(&m.pattern_drops, allocation->settings.leave);
      if (allocation->settings.leave > m.last_event) m.last_event = allocation->settings.leave;
    }
  }

  // The read of this cycle's allocation uses the port in the next cycle and
  // sees the buffer as this cycle leaves it
  m.pattern_read_pending = allocation->allocated;
  if (!allocation->allocated) return;
  pattern_t read = m.pattern[allocation->read_index];
  for (int i = 0; i < m.pattern_buffered; i++)
    if (m.pattern_buffer[i].index == allocation->read_index) read = m.pattern_buffer[i].entry;
  if (!read.valid || read.tag != allocation->read_tag) return;
  m.generation[allocation->slot].has_prior = 1;
  m.generation[allocation->slot].prior = read.pattern;
  if (read.confirmed) spatial_trigger(allocation, read.pattern);
}

// APPLY
// The accesses that left in a - 2, in FIFO order. A flush empties this list.
static void spatial_apply(allocation_t *allocation) {
  int applied = 0;
  while (applied < m.spatial_left_count && m.spatial_left[applied].leave + SPATIAL_APPLY_CYCLES <= m.cycle) {
    if (m.spatial_left[applied].leave + SPATIAL_APPLY_CYCLES != m.cycle) model_fail("spatial: access applied late");
    spatial_access(&m.spatial_left[applied], allocation);
    applied++;
  }
  m.spatial_left_count -= applied;
  memmove(&m.spatial_left[0], &m.spatial_left[applied], (size_t)m.spatial_left_count * sizeof m.spatial_left[0]);
}

static void spatial_leave(const intake_t *entry) {
  if (m.spatial_left_count == SPATIAL_LEFT_SLOTS) {
    model_fail("spatial: more than four accesses between leave and apply");
    return;
  }
  spatial_left_t *left = &m.spatial_left[m.spatial_left_count++];
  left->access = *entry;
  left->leave = m.cycle;
  left->row = engine_row(APF_ENG_SPATIAL, entry->level);
  left->fill = candidate_fill(left->row, SPATIAL_CONF);
  left->sampled = level0_sampled(APF_ENG_SPATIAL, entry->level);
  left->shift = APF_GET(m.fbctl, APF_FBCTL_LEVEL0_SHIFT);
}

// POP
// Up to two accesses a cycle, the second only when it lies in the first's
// region, or always while the engine is disabled or sweeping. Discarded and
// dropped accesses never reach the apply cycle.
void spatial_cycle(void) {
  allocation_t allocation;
  memset(&allocation, 0, sizeof allocation);
  spatial_release();
  spatial_apply(&allocation);
  pattern_port(&allocation);

  uint64_t first_region = 0;
  for (int k = 0; k < 2 && intake_ready(APF_ENG_SPATIAL); k++) {
    int sweep = sweep_running(APF_ENG_SPATIAL);
    int applies = engine_enabled(APF_ENG_SPATIAL) && !sweep;
    uint64_t region = intake_peek(APF_ENG_SPATIAL)->line >> REGION_SHIFT;
    if (k == 1 && applies && region != first_region) break;
    first_region = region;

    intake_t entry = intake_pop(APF_ENG_SPATIAL);
    if (sweep) intake_drop(APF_ENG_SPATIAL);
    if (applies) spatial_leave(&entry);
  }
  m.intake[APF_ENG_SPATIAL].next_leave = m.cycle + 1;
}
