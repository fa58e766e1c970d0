#include <string.h>

#include "apf_model_state.h"

uint32_t pc_hash(uint64_t pc) {
  return (uint32_t)(((pc >> 2) ^ (pc >> 18) ^ (pc >> 34) ^ (pc >> 50)) & 0xFFFF);
}

// STAGING
// The push decision needs the FIFO as the pops of cycle p + 3 left it, so an
// access waits here from its port cycle until the end of p + 3.
void intake_stage(int engine, uint64_t line, uint32_t hash, int large_page, int covered) {
  intake_fifo_t *fifo = &m.intake[engine];
  intake_t *entry = &fifo->staged[(fifo->staged_head + fifo->staged_count++) % INTAKE_SLOTS];
  entry->line = line;
  entry->presented = m.cycle;
  entry->hash = hash;
  entry->large_page = (uint8_t)(large_page != 0);
  entry->region_2m = (uint8_t)APF_GET(m.ctrl, APF_CTRL_REGION_2M);
  entry->level = (uint8_t)m.level_active[engine];
  entry->covered = (uint8_t)(covered != 0);
}

// PUSH AT THE END OF P + 3
void intake_push(void) {
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    intake_fifo_t *fifo = &m.intake[e];
    while (fifo->staged_count > 0) {
      intake_t *entry = &fifo->staged[fifo->staged_head];
      if (entry->presented + INTAKE_PUSH_CYCLES != m.cycle) break;
      if (fifo->count >= INTAKE_DEPTH) {
        // The port cycle is the event cycle of this drop
        counter_add_at(&m.engine_counter[e][ENG_INTAKE_DROP], entry->presented);
      } else {
        fifo->slot[(fifo->head + fifo->count++) % INTAKE_SLOTS] = *entry;
      }
      fifo->staged_head = (fifo->staged_head + 1) % INTAKE_SLOTS;
      fifo->staged_count--;
    }
  }
}

// POP
int intake_ready(int engine) {
  const intake_fifo_t *fifo = &m.intake[engine];
  return fifo->count > 0 && m.cycle >= fifo->next_leave;
}

const intake_t *intake_peek(int engine) {
  const intake_fifo_t *fifo = &m.intake[engine];
  return &fifo->slot[fifo->head];
}

intake_t intake_pop(int engine) {
  intake_fifo_t *fifo = &m.intake[engine];
  intake_t entry = fifo->slot[fifo->head];
  fifo->head = (fifo->head + 1) % INTAKE_SLOTS;
  fifo->count--;
  return entry;
}

void intake_drop(int engine) {
  counter_add(&m.engine_counter[engine][ENG_INTAKE_DROP]);
  m.last_event = m.cycle;
}

// TABLE SWEEP
int sweep_running(int engine) { return m.cycle < m.sweep_end[engine]; }

// Nothing reads a table while its sweep runs, so clearing it at once is the
// same as clearing one entry a cycle.
static void sweep_start(void) {
  m.sweep_start = m.cycle;
  m.sweep_end[APF_ENG_SPATIAL] = m.cycle + SPATIAL_SWEEP_CYCLES;
  m.sweep_end[APF_ENG_CORR] = m.cycle + CORR_SWEEP_CYCLES;
  spatial_clear();
  corr_clear();
}

void tables_reset(void) { sweep_start(); }

void tables_flush_request(void) {
  m.table_flush_pending = 1;
  m.table_flush_cycle = m.cycle + 1;
}

// Called at the start of every cycle, before the engines take accesses
void tables_cycle(void) {
  if (!m.table_flush_pending || m.cycle != m.table_flush_cycle) return;
  m.table_flush_pending = 0;
  sweep_start();
}
