#include <string.h>

#include "apf_l2_model_state.h"

// A line's value is checked against the write-backs that the port order
// allows. Each write-back takes effect at one point between its request and
// its response, so a read may return any write whose window overlaps its own,
// or the latest one known to be in place before it. A write is known to be in
// place from its response or from the first read or memory write that shows
// its data, and it hides every write known to be in place before its request
// or before that read.

// VERSIONS
void versions_reset(line_state_t *state, const line_data_t *value) {
  state->versions = grow(state->versions, &state->version_capacity, 0, sizeof *state->versions);
  state->version_count = 1;
  version_t *base = &state->versions[0];
  base->data = *value;
  base->port = -1;
  base->taken = 0;
  base->visible = 0;
  base->superseded = NEVER;
  base->pending = 0;
}

void version_write(line_state_t *state, int port, const line_data_t *data) {
  state->versions = grow(state->versions, &state->version_capacity, state->version_count, sizeof *state->versions);
  version_t *write = &state->versions[state->version_count++];
  write->data = *data;
  write->port = port;
  write->taken = lm.cycle;
  write->visible = NEVER;
  write->superseded = NEVER;
  write->pending = 1;
}

static uint64_t earlier(uint64_t a, uint64_t b) { return a < b ? a : b; }

static void make_visible(line_state_t *state, int index, uint64_t after) {
  version_t *shown = &state->versions[index];
  shown->visible = earlier(shown->visible, lm.cycle);
  for (int v = 0; v < state->version_count; v++) {
    version_t *other = &state->versions[v];
    if (v != index && other->visible < after) other->superseded = earlier(other->superseded, lm.cycle);
  }
}

int version_acknowledge(line_state_t *state, int port, uint64_t taken) {
  for (int v = 0; v < state->version_count; v++) {
    version_t *write = &state->versions[v];
    if (write->pending && write->port == port && write->taken == taken) {
      write->pending = 0;
      make_visible(state, v, write->taken);
      return 0;
    }
  }
  return 1;
}

// Returns 0 when the data is one that a read taken in cycle order_after and
// answered now may return
int version_observe(line_state_t *state, const line_data_t *data, uint64_t order_after) {
  int found = -1;
  for (int v = 0; v < state->version_count; v++) {
    version_t *write = &state->versions[v];
    if (write->port >= 0 && write->taken >= lm.cycle) continue;
    if (write->superseded < order_after) continue;
    if (!data_equal(&write->data, data)) continue;
    // Equal data of two writes: the one already in place makes fewer claims
    if (found < 0 || write->visible != NEVER) found = v;
  }
  if (found < 0) return 1;

  uint64_t after = state->versions[found].taken > order_after ? state->versions[found].taken : order_after;
  make_visible(state, found, after);
  return 0;
}

// Drops writes that no outstanding read can return any more
void versions_prune(line_state_t *state, uint64_t oldest_read) {
  int kept = 0;
  for (int v = 0; v < state->version_count; v++) {
    version_t *write = &state->versions[v];
    int hidden = !write->pending && write->superseded < oldest_read;
    if (!hidden) state->versions[kept++] = *write;
  }
  state->version_count = kept;
}

// At the end of a flush every write-back taken before it is in place, so
// memory must hold one of the last of them
int versions_settled(line_state_t *state, const line_data_t *data, uint64_t flush_start) {
  for (int w = 0; w < state->version_count; w++) {
    const version_t *write = &state->versions[w];
    if (!write->pending || write->taken >= flush_start) continue;
    for (int v = 0; v < state->version_count; v++) {
      version_t *other = &state->versions[v];
      if (v != w && other->visible < write->taken) other->superseded = earlier(other->superseded, lm.cycle);
    }
  }

  int found = -1;
  for (int v = 0; v < state->version_count && found < 0; v++) {
    const version_t *write = &state->versions[v];
    if (write->superseded == NEVER && write->taken < flush_start && data_equal(&write->data, data)) found = v;
  }
  if (found < 0) return 1;
  make_visible(state, found, lm.cycle + 1);
  return 0;
}

// A write-back not yet acknowledged whose data no read or memory write has shown
int version_unplaced(const line_state_t *state) {
  for (int v = 0; v < state->version_count; v++) {
    const version_t *write = &state->versions[v];
    if (write->port >= 0 && write->pending && write->visible == NEVER) return 1;
  }
  return 0;
}
