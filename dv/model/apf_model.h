// Transaction-level reference model of Aylmer-PF, called from the testbench over DPI-C.
#ifndef APF_MODEL_H
#define APF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// LIFECYCLE
void apf_model_reset(void);

// PORT EVENTS OF ONE CYCLE
// Call in this order for each clock cycle, then apf_model_end_cycle(): the APB
// access phase that completes, the valid training lanes (lane 0 first), the
// issue handshake, the feedback event, the mesh load.
int apf_model_apb_write(uint32_t addr, uint32_t data, uint32_t strb);
// Returns 0 with the data, 1 for PSLVERR, or 2 when the data cannot be predicted in this cycle.
int apf_model_apb_read(uint32_t addr, uint32_t *data);
void apf_model_train(int lane, uint64_t pc, uint64_t addr, int kind, int large_page);
int apf_model_issue(uint64_t line, int fill, int source, int conf);
void apf_model_feedback(int kind, uint64_t line, int source, int victim_valid,
                        uint64_t victim_line);
void apf_model_mesh(int level);
void apf_model_end_cycle(void);

// CHECKING
void apf_model_set_exact(int on);
const char *apf_model_last_error(void);
int apf_model_outstanding_candidates(void);

// QUERIES
int apf_model_level(int engine);
uint32_t apf_model_counter(uint32_t addr);
// Sets the counter at addr to value, for a testbench that forces the design's
// counter alike. Returns 0 when set, 1 for no counter at addr, or 2 when the
// model does not predict that counter or an event is still within the counter lag.
int apf_model_counter_preload(uint32_t addr, uint32_t value);

#ifdef __cplusplus
}
#endif

#endif
