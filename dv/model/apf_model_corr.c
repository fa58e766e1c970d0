#include <string.h>

#include "apf_model_state.h"

#define SLOTS_NEAR 2  // read entry(M), write entry(P)
#define SLOTS_FAR 3   // read entry(M), read entry(P), write entry(P)
#define SLOTS_SKIPPED 1

#define CORR_HASH_BITS 12
#define CORR_POLY_LOW 0x053u  // x^6 + x^4 + x + 1

// Remainder of the line modulo x^12 + x^6 + x^4 + x + 1 over GF(2). The
// running power x^b mod P is stepped by a shift, and bit 12 folds back.
uint32_t corr_hash(uint64_t line) {
  uint32_t power = 1;
  uint32_t hash = 0;
  for (int b = 0; b < 46; b++) {
    if ((line >> b) & 1u) hash ^= power;
    power <<= 1;
    if (power >> CORR_HASH_BITS) power = (power & ((1u << CORR_HASH_BITS) - 1)) ^ CORR_POLY_LOW;
  }
  return hash;
}

uint32_t corr_index(uint64_t line) { return corr_hash(line) & (CORR_ENTRIES - 1); }

uint32_t corr_tag(uint64_t line) { return (uint32_t)((line >> 12) & 0xFFF); }

void corr_clear(void) {
  memset(m.successor, 0, sizeof m.successor);
  m.corr_history_count = 0;
  m.corr_due_count = 0;
}

// PREDICT
// The table is read when the access leaves, and its candidates wait for their
// due cycle with the settings of the leave
static void corr_predict(uint64_t line, int level, int distance) {
  const successor_t *entry = &m.successor[corr_index(line)];
  if (!entry->valid || entry->tag != corr_tag(line)) return;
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
    successor_t *entry = &m.successor[corr_index(previous)];
    if (entry->valid && entry->tag == corr_tag(previous)) {
      if (entry->succ0 != line) {
        entry->succ1 = entry->succ0;
        entry->succ1_valid = 1;
        entry->succ0 = line;
      }
    } else {
      entry->valid = 1;
      entry->tag = corr_tag(previous);
      entry->succ0 = line;
      entry->succ1 = 0;
      entry->succ1_valid = 0;
    }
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
