#include <string.h>

#include "apf_model_state.h"

#define SLOTS_NEAR 2  // read M, write P
#define SLOTS_FAR 3   // read M, read P, write P
#define SLOTS_SKIPPED 1

#define CORR_MULTIPLIER 0x3BFBA091u
#define CORR_INDEX_BITS 11
#define CORR_INDEX_MASK 0x7FFu
#define CORR_TAG_MASK 0x1FFFFFu
#define CORR_STAMP_MASK 0xFFu

// INDEX AND TAG
uint32_t corr_index0(uint64_t line) {
  uint32_t low = (uint32_t)line;
  return (low ^ low >> 5 ^ low >> 11 ^ low >> 22) & CORR_INDEX_MASK;
}

uint32_t corr_tag0(uint64_t line) { return (uint32_t)line >> CORR_INDEX_BITS & CORR_TAG_MASK; }

// Odd, so the product of the line's low 32 bits takes every value once
static uint32_t corr_product(uint64_t line) { return (uint32_t)line * CORR_MULTIPLIER; }

uint32_t corr_index1(uint64_t line) { return corr_product(line) >> (32 - CORR_INDEX_BITS); }

uint32_t corr_tag1(uint64_t line) { return corr_product(line) & CORR_TAG_MASK; }

uint32_t corr_row0(uint64_t line) { return corr_index0(line) % CORR_ROWS; }

uint32_t corr_row1(uint64_t line) { return corr_index1(line) % CORR_ROWS; }

uint32_t corr_index_of(int way, uint64_t line) { return way ? corr_index1(line) : corr_index0(line); }

uint32_t corr_tag_of(int way, uint64_t line) { return way ? corr_tag1(line) : corr_tag0(line); }

uint32_t corr_row_of(int way, uint64_t line) { return way ? corr_row1(line) : corr_row0(line); }

uint32_t corr_index(uint64_t line) { return corr_index1(line); }

uint32_t corr_set(uint64_t line) { return corr_row1(line); }

uint32_t corr_tag(uint64_t line) { return corr_tag1(line); }

// LOOKUP
static successor_t *corr_slot(int way, uint64_t line) { return &m.successor[way][corr_row_of(way, line)]; }

int corr_find(uint64_t line) {
  for (int way = 0; way < CORR_WAYS; way++) {
    const successor_t *entry = corr_slot(way, line);
    if (entry->valid && entry->tag == corr_tag_of(way, line)) return way;
  }
  return -1;
}

const successor_t *corr_entry(uint64_t line) {
  int way = corr_find(line);
  return way < 0 ? NULL : corr_slot(way, line);
}

// An invalid slot, way 0 first, else the slot trained longer ago, way 1 on a tie
static int corr_victim(uint64_t line) {
  const successor_t *first = corr_slot(0, line), *second = corr_slot(1, line);
  if (!first->valid) return 0;
  if (!second->valid) return 1;
  uint32_t age0 = (m.corr_count - first->stamp) & CORR_STAMP_MASK;
  uint32_t age1 = (m.corr_count - second->stamp) & CORR_STAMP_MASK;
  return age0 > age1 ? 0 : 1;
}

void corr_clear(void) {
  memset(m.successor, 0, sizeof m.successor);
  m.corr_count = 0;
  m.corr_history_count = 0;
  m.corr_due_count = 0;
}

// TABLE ACCESS
// A prediction changes no stamp. Only the slot that is written changes.
static void corr_train(uint64_t line, int distance) {
  uint64_t previous = m.corr_history[distance - 1];
  int way = corr_find(previous);
  successor_t *entry;
  if (way >= 0) {
    entry = corr_slot(way, previous);
    if (entry->succ0 != line) {
      entry->succ1 = entry->succ0;
      entry->succ1_valid = 1;
      entry->succ0 = line;
    }
  } else {
    way = corr_victim(previous);
    entry = corr_slot(way, previous);
    *entry = (successor_t){.valid = 1, .tag = corr_tag_of(way, previous), .succ0 = line};
  }
  entry->stamp = m.corr_count;
  m.corr_count = (m.corr_count + 1) & CORR_STAMP_MASK;
}

int corr_apply(uint64_t line, int distance, int degree, uint64_t candidates[2], int *count) {
  const successor_t *entry = corr_entry(line);
  *count = 0;
  if (entry != NULL) {
    candidates[(*count)++] = entry->succ0;
    if (degree >= 2 && entry->succ1_valid && entry->succ1 != entry->succ0) candidates[(*count)++] = entry->succ1;
  }

  int trains = m.corr_history_count >= distance;
  if (trains) corr_train(line, distance);

  memmove(&m.corr_history[1], &m.corr_history[0], (CORR_HISTORY - 1) * sizeof m.corr_history[0]);
  m.corr_history[0] = line;
  if (m.corr_history_count < CORR_HISTORY) m.corr_history_count++;
  return trains;
}

// PREDICT
// The table is read when the access leaves, and its candidates wait for their
// due cycle with the settings of the leave
static void corr_schedule(const uint64_t candidates[2], int count, int level, int distance) {
  if (count == 0) return;
  if (m.corr_due_count == CORR_DUE_SLOTS) {
    model_fail("correlation: more than %d predictions waiting", CORR_DUE_SLOTS);
    return;
  }

  uint32_t row = engine_row(APF_ENG_CORR, level);
  corr_due_t *due = &m.corr_due[(m.corr_due_head + m.corr_due_count++) % CORR_DUE_SLOTS];
  due->due = m.cycle + (distance == 1 ? CORR_DUE_NEAR_CYCLES : CORR_DUE_FAR_CYCLES);
  for (int i = 0; i < count; i++) due->line[i] = candidates[i];
  due->count = count;
  due->fill = candidate_fill(row, CORR_CONF);
  due->sampled = level0_sampled(APF_ENG_CORR, level);
  due->shift = APF_GET(m.fbctl, APF_FBCTL_LEVEL0_SHIFT);
}

// Candidates due at the end of this cycle enter the burst FIFO. A flush in
// this cycle or earlier has already emptied the list.
static void corr_release(void) {
  while (m.corr_due_count > 0) {
    const corr_due_t *due = &m.corr_due[m.corr_due_head];
    if (due->due > m.cycle) break;
    if (due->due < m.cycle) model_fail("correlation: candidates released late");
    m.corr_due_head = (m.corr_due_head + 1) % CORR_DUE_SLOTS;
    m.corr_due_count--;

    int enabled = engine_enabled(APF_ENG_CORR);
    int suppressed = 0;
    if (due->sampled && (enabled || CORR_LOST_MOVES_SAMPLE)) suppressed = level0_step(APF_ENG_CORR, due->shift);
    if (!enabled || suppressed) continue;
    for (int i = 0; i < due->count; i++) {
      candidate_add(due->line[i], APF_ENG_CORR, CORR_CONF, due->fill);
      if (m.exact) prediction_add(due->line[i], APF_ENG_CORR, CORR_CONF, due->fill);
    }
    m.last_event = m.cycle;
  }
}

// POP
// The access ahead decides how many SRAM slots pass before the next may leave
void corr_pop(void) {
  corr_release();
  if (!intake_ready(APF_ENG_CORR)) return;
  intake_t entry = intake_pop(APF_ENG_CORR);
  int sweep = sweep_running(APF_ENG_CORR);
  int enabled = engine_enabled(APF_ENG_CORR);
  int slots = SLOTS_SKIPPED;
  if (sweep) intake_drop(APF_ENG_CORR);
  if (enabled && !sweep) {
    uint32_t row = engine_row(APF_ENG_CORR, entry.level);
    int distance = (int)APF_GET(row, APF_ROW_DISTANCE);
    uint64_t candidates[2];
    int count;
    int trains = corr_apply(entry.line, distance, (int)APF_GET(row, APF_ROW_DEGREE), candidates, &count);
    corr_schedule(candidates, count, entry.level, distance);
    if (trains || CORR_SLOTS_FROM_DISTANCE) slots = distance == 1 ? SLOTS_NEAR : SLOTS_FAR;
  }
  m.intake[APF_ENG_CORR].next_leave = m.cycle + (uint64_t)slots;
}
