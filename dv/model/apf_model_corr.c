#include <string.h>

#include "apf_model_state.h"

#define SLOTS_NEAR 2  // read set(M), write set(P)
#define SLOTS_FAR 3   // read set(M), read set(P), write set(P)
#define SLOTS_SKIPPED 1

#define CORR_MULTIPLIER 0x3BFBA091u
#define CORR_INDEX_LOW 21
#define CORR_TAG_MASK 0x1FFFFFu

// Odd, so the product of the line's low 32 bits takes every value once
static uint32_t corr_product(uint64_t line) { return (uint32_t)line * CORR_MULTIPLIER; }

uint32_t corr_index(uint64_t line) { return corr_product(line) >> CORR_INDEX_LOW; }

// A reduced table keeps the low bits of the index
uint32_t corr_set(uint64_t line) { return corr_index(line) % CORR_SETS; }

uint32_t corr_tag(uint64_t line) { return corr_product(line) & CORR_TAG_MASK; }

// The valid way with the line's tag, way 0 first
static int corr_find(const successor_set_t *set, uint64_t line) {
  for (int w = 0; w < CORR_WAYS; w++)
    if (set->way[w].valid && set->way[w].tag == corr_tag(line)) return w;
  return -1;
}

// An invalid way, way 0 first, else the way that was not written last
static int corr_victim(const successor_set_t *set) {
  for (int w = 0; w < CORR_WAYS; w++)
    if (!set->way[w].valid) return w;
  return 1 - set->mru;
}

void corr_clear(void) {
  memset(m.successor, 0, sizeof m.successor);
  m.corr_history_count = 0;
  m.corr_due_count = 0;
}

// PREDICT
// The table is read when the access leaves, and its candidates wait for their
// due cycle with the settings of the leave
static void corr_predict(uint64_t line, int level, int distance) {
  const successor_set_t *set = &m.successor[corr_set(line)];
  int way = corr_find(set, line);
  if (way < 0) return;
  const successor_t *entry = &set->way[way];
  if (m.corr_due_count == CORR_DUE_SLOTS) {
    model_fail("correlation: more than %d predictions waiting", CORR_DUE_SLOTS);
    return;
  }

  uint32_t row = engine_row(APF_ENG_CORR, level);
  corr_due_t *due = &m.corr_due[(m.corr_due_head + m.corr_due_count++) % CORR_DUE_SLOTS];
  due->due = m.cycle + (distance == 1 ? CORR_DUE_NEAR_CYCLES : CORR_DUE_FAR_CYCLES);
  due->line[0] = entry->succ0;
  due->count = 1;
  if (APF_GET(row, APF_ROW_DEGREE) >= 2 && entry->succ1_valid && entry->succ1 != entry->succ0)
    due->line[due->count++] = entry->succ1;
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

// TRAIN
static void corr_train(uint64_t line, int distance) {
  if (m.corr_history_count >= distance) {
    uint64_t previous = m.corr_history[distance - 1];
    successor_set_t *set = &m.successor[corr_set(previous)];
    int way = corr_find(set, previous);
    if (way >= 0) {
      successor_t *entry = &set->way[way];
      if (entry->succ0 != line) {
        entry->succ1 = entry->succ0;
        entry->succ1_valid = 1;
        entry->succ0 = line;
      }
    } else {
      way = corr_victim(set);
      set->way[way] = (successor_t){.valid = 1, .tag = corr_tag(previous), .succ0 = line};
    }
    set->mru = way;
  }

  memmove(&m.corr_history[1], &m.corr_history[0], (CORR_HISTORY - 1) * sizeof m.corr_history[0]);
  m.corr_history[0] = line;
  if (m.corr_history_count < CORR_HISTORY) m.corr_history_count++;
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
    int distance = (int)APF_GET(engine_row(APF_ENG_CORR, entry.level), APF_ROW_DISTANCE);
    int trains = m.corr_history_count >= distance;
    corr_predict(entry.line, entry.level, distance);
    corr_train(entry.line, distance);
    if (trains || CORR_SLOTS_FROM_DISTANCE) slots = distance == 1 ? SLOTS_NEAR : SLOTS_FAR;
  }
  m.intake[APF_ENG_CORR].next_leave = m.cycle + (uint64_t)slots;
}
