#include <string.h>

#include "apf_l2_model_state.h"

// FLUSH
// Every line has left the L2 and memory holds the value the order rules give
static void flush_done(void) {
  for (int n = 0; n < lm.line_count; n++) {
    line_state_t *state = &lm.lines[n];
    if (versions_settled(state, &state->image, lm.flush_start))
      l2_fail("flush ended with memory holding stale data of line 0x%llx", (unsigned long long)state->line);
    line_left(state);
  }
  if (lm.read_count > 0) l2_fail("flush ended with %d memory reads outstanding", lm.read_count);
  if (lm.write_count > 0) l2_fail("flush ended with %d memory writes outstanding", lm.write_count);
  engine_flush_done();
  lm.flush_busy = 0;
}

// REGISTERS
int apf_l2_model_apb_write(uint32_t addr, uint32_t data, int slverr) {
  lm.failed_now = 0;
  (void)addr;
  (void)data;
  (void)slverr;
  return lm.failed_now;
}

int apf_l2_model_apb_read(uint32_t addr, uint32_t data, int slverr) {
  lm.failed_now = 0;
  (void)addr;
  (void)data;
  (void)slverr;
  return lm.failed_now;
}

// Flush command and the end of busy, until the register map is known
void l2_flush_start(void) {
  lm.flush_busy = 1;
  lm.flush_start = lm.cycle;
}

void l2_flush_end(void) {
  if (lm.flush_busy) flush_done();
}

// FINAL CHECK
int apf_l2_model_final_check(void) {
  lm.failed_now = 0;
  ports_final_check();
  engine_final_check();
  return lm.failed_now;
}
