#include "apf_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "apf_model_state.h"

#define CANDIDATE_START 65536u
#define PREDICTION_START 1024u
#define INFLIGHT_START 64

static void *checked_alloc(size_t size) {
  void *memory = malloc(size);
  if (memory == NULL) {
    fprintf(stderr, "apf_model: out of memory\n");
    abort();
  }
  return memory;
}

static unsigned long long hex(uint64_t line) { return (unsigned long long)line; }

// RECENT-ISSUE HISTORY
static int history_depth(uint64_t line) {
  if (!m.history_bucket[line_bucket(line)]) return 0;
  for (int depth = 1; depth <= m.history_count; depth++) {
    int i = (m.history_next - depth + RECENT_ISSUES) % RECENT_ISSUES;
    if (m.history[i] == line) return depth;
  }
  return 0;
}

static void history_push(uint64_t line) {
  if (m.history_count == RECENT_ISSUES) m.history_bucket[line_bucket(m.history[m.history_next])]--;
  else m.history_count++;
  m.history[m.history_next] = line;
  m.history_bucket[line_bucket(line)]++;
  m.history_next = (m.history_next + 1) % RECENT_ISSUES;
}

static void history_clear(void) {
  memset(m.history_bucket, 0, sizeof m.history_bucket);
  m.history_count = 0;
  m.history_next = 0;
}

// TIMEOUT STATUS
static uint64_t timeout_early(uint64_t load_low) {
  return load_low + TICK_CYCLES * (uint64_t)(m.timeout_floor - 1) + 1;
}

// An entry can time out between its early and late bound. A live entry past
// its late bound has certainly timed out.
static void timeout_check(const inflight_t *entry, int live) {
  uint64_t early = timeout_early(entry->load_low);
  uint64_t late = entry->taken - 1 + TICK_CYCLES * (uint64_t)m.timeout_peak + TIMEOUT_SLACK_CYCLES;
  if (m.cycle >= early && late >= m.timeout_clear_cycle) m.timeout_possible = 1;
  if (live && late < m.cycle && early >= m.timeout_clear_cycle) m.timeout_certain = 1;
}

// IN-FLIGHT VIEW
static int inflight_find(uint64_t line, uint64_t taken_before) {
  if (!m.inflight_bucket[line_bucket(line)]) return -1;
  for (int i = 0; i < m.inflight_count; i++)
    if (m.inflight[i].line == line && m.inflight[i].taken < taken_before) return i;
  return -1;
}

static void inflight_add(uint64_t line, uint64_t load_low) {
  if (m.inflight_count == m.inflight_capacity) {
    int capacity = m.inflight_capacity * 2;
    inflight_t *grown = (inflight_t *)checked_alloc((size_t)capacity * sizeof *grown);
    memcpy(grown, m.inflight, (size_t)m.inflight_count * sizeof *grown);
    free(m.inflight);
    m.inflight = grown;
    m.inflight_capacity = capacity;
  }
  inflight_t entry = {line, m.cycle, load_low};
  m.inflight[m.inflight_count++] = entry;
  m.inflight_bucket[line_bucket(line)]++;
}

static void inflight_remove(int i) {
  timeout_check(&m.inflight[i], 0);
  m.inflight_bucket[line_bucket(m.inflight[i].line)]--;
  m.inflight[i] = m.inflight[--m.inflight_count];
}

static int recently_freed(uint64_t line) {
  for (int i = 0; i < FREED_RING; i++)
    if (m.freed_valid[i] && m.freed_line[i] == line && m.freed_cycle[i] + FREE_SLACK_CYCLES >= m.cycle)
      return 1;
  return 0;
}

// CANDIDATE STORE
static candidate_t *candidate_at(uint64_t seq) {
  return &m.candidates[seq & (m.candidate_capacity - 1)];
}

static void candidate_grow(void) {
  uint64_t capacity = m.candidate_capacity * 2;
  candidate_t *ring = (candidate_t *)checked_alloc(capacity * sizeof *ring);
  for (uint64_t seq = m.candidate_head; seq < m.candidate_tail; seq++)
    ring[seq & (capacity - 1)] = *candidate_at(seq);
  free(m.candidates);
  m.candidates = ring;
  m.candidate_capacity = capacity;
}

void candidate_add(uint64_t line, int source, int conf, int fill) {
  if (m.candidate_tail - m.candidate_head == m.candidate_capacity) candidate_grow();
  uint64_t seq = m.candidate_tail++;
  uint32_t bucket = line_bucket(line);
  candidate_t *candidate = candidate_at(seq);
  candidate->line = line;
  candidate->cycle = m.cycle;
  candidate->chain = m.candidate_bucket[bucket];
  candidate->source = (uint8_t)source;
  candidate->conf = (uint8_t)conf;
  candidate->fill = (uint8_t)fill;
  candidate->consumed = 0;
  candidate->explained = 0;
  m.candidate_bucket[bucket] = seq + 1;
  m.unexplained++;
}

static void candidate_settle(candidate_t *candidate) {
  if (!candidate->consumed && !candidate->explained) m.unexplained--;
}

static void candidate_consume(uint64_t line) {
  candidate_t *candidate;
  for (uint64_t s = m.candidate_bucket[line_bucket(line)]; s > m.candidate_head; s = candidate->chain) {
    candidate = candidate_at(s - 1);
    if (candidate->line != line) continue;
    candidate_settle(candidate);
    candidate->consumed = 1;
  }
}

// A candidate is explained once its check is over and the model knows why it
// made no request of its own: its line was in the recent-issue filter or in
// flight, or an older open candidate of the line took it over.
static void candidate_resolve(uint64_t seq) {
  candidate_t *candidate = candidate_at(seq);
  if (candidate->consumed || candidate->explained) return;

  int depth = history_depth(candidate->line);
  int explained = (depth != 0 && depth < RECENT_ISSUES) || inflight_find(candidate->line, m.cycle + 1) >= 0;
  candidate_t *older;
  for (uint64_t s = candidate->chain; !explained && s > m.candidate_head; s = older->chain) {
    older = candidate_at(s - 1);
    if (older->line == candidate->line && !older->consumed) explained = 1;
  }
  if (!explained) return;
  m.unexplained--;
  candidate->explained = 1;
}

// The request's first candidate was checked after every older candidate, so
// those checks are over once the request is loaded.
static void candidate_resolve_before(uint64_t cycle) {
  if (m.candidate_resolve < m.candidate_head) m.candidate_resolve = m.candidate_head;
  while (m.candidate_resolve < m.candidate_tail && candidate_at(m.candidate_resolve)->cycle < cycle)
    candidate_resolve(m.candidate_resolve++);
}

// Candidates older than two queue age limits before the last handshake can no
// longer reach the output register. The last handshake is the reference
// because a stalled output register keeps its request for any time.
static void candidate_expire(void) {
  uint64_t window = 2ull * TICK_CYCLES * m.age_limit_peak + CHECK_CYCLES + CANDIDATE_MARGIN_CYCLES;
  while (m.candidate_head < m.candidate_tail && candidate_at(m.candidate_head)->cycle + window < m.last_issue) {
    candidate_settle(candidate_at(m.candidate_head));
    candidate_at(m.candidate_head)->consumed = 1;
    m.candidate_head++;
  }
  if (m.candidate_resolve < m.candidate_head) m.candidate_resolve = m.candidate_head;
  while (m.candidate_resolve < m.candidate_tail &&
         candidate_at(m.candidate_resolve)->cycle + CHECK_CYCLES <= m.cycle)
    candidate_resolve(m.candidate_resolve++);

  if (m.candidate_open < m.candidate_head) m.candidate_open = m.candidate_head;
  while (m.candidate_open < m.candidate_tail &&
         (candidate_at(m.candidate_open)->consumed || candidate_at(m.candidate_open)->explained))
    m.candidate_open++;
}

// LLC SAMPLING
static countset_t countset_sampled(uint32_t shift) {
  countset_t set = {0, 0};
  if (shift == 0) return set;
  for (uint32_t value = 0; value < 128; value += 1u << shift) {
    if (value < 64) set.lo |= 1ull << value;
    else set.hi |= 1ull << (value - 64);
  }
  return set;
}

static countset_t countset_select(countset_t counts, uint32_t shift, int sampled) {
  countset_t mask = countset_sampled(shift);
  countset_t result;
  result.lo = counts.lo & (sampled ? mask.lo : ~mask.lo);
  result.hi = counts.hi & (sampled ? mask.hi : ~mask.hi);
  return result;
}

static countset_t countset_step(countset_t counts) {
  countset_t result = {(counts.lo << 1) | (counts.hi >> 63), (counts.hi << 1) | (counts.lo >> 63)};
  return result;
}

// Counter values that agree with an LLC-only load sent with this fill. A shift
// written since the previous handshake may or may not apply to the load.
static countset_t llc_consistent(int source, int fill) {
  countset_t counts = countset_select(m.llc_counts[source], setting_llc_shift(), fill == 0);
  if (m.llc_shift_changed + 1 >= m.last_issue) {
    countset_t old = countset_select(m.llc_counts[source], m.llc_shift_old, fill == 0);
    counts.lo |= old.lo;
    counts.hi |= old.hi;
  }
  return counts;
}

// ISSUE CHECKS
typedef struct {
  int any;
  int matched;
  int l2;
  int llc;
  int survivor_l2;
  int survivor_llc;
  uint64_t earliest;
} match_t;

static match_t candidate_match(uint64_t line, int source, int conf) {
  match_t match = {0, 0, 0, 0, 0, 0, m.cycle};
  candidate_t *candidate;
  for (uint64_t s = m.candidate_bucket[line_bucket(line)]; s > m.candidate_head; s = candidate->chain) {
    candidate = candidate_at(s - 1);
    if (candidate->line != line || candidate->consumed || candidate->cycle >= m.cycle) continue;
    match.any = 1;
    if (candidate->cycle < match.earliest) match.earliest = candidate->cycle;
    if (candidate->source != source || candidate->conf != conf) continue;
    match.matched = 1;

    // Older candidates than the flush pipeline reach only the kept output register
    int survivor = m.flush_survivor && candidate->cycle <= m.flush_cycle;
    int normal = !m.flushed || candidate->cycle + FLUSH_PIPE_CYCLES >= m.flush_cycle;
    if (survivor && candidate->fill == 0) match.survivor_l2 = 1;
    if (survivor && candidate->fill == 1) match.survivor_llc = 1;
    if (normal && candidate->fill == 0) match.l2 = 1;
    if (normal && candidate->fill == 1) match.llc = 1;
  }
  return match;
}

// Returns 1 when the request is the output register kept across a flush
static int candidate_issue(uint64_t line, int fill, int source, int conf, uint64_t *load_low) {
  match_t match = candidate_match(line, source, conf);
  *load_low = match.earliest + 1 > m.last_issue ? match.earliest + 1 : m.last_issue;
  if (match.any) candidate_resolve_before(match.earliest);
  if (!match.any) {
    model_fail("line 0x%llx is not an outstanding candidate", hex(line));
    return 0;
  }
  if (!match.matched) {
    model_fail("line 0x%llx has no candidate with source %d and conf %d", hex(line), source, conf);
    return 0;
  }

  int survivor = (match.survivor_l2 && fill == 0) || match.survivor_llc;
  if (survivor) {
    candidate_consume(line);
    return 1;
  }
  if (!match.l2 && !match.llc) {
    model_fail("line 0x%llx was proposed before the flush", hex(line));
    return 0;
  }

  int as_l2 = match.l2 && fill == 0;
  countset_t sampled = {0, 0};
  if (match.llc) sampled = llc_consistent(source, fill);
  if (!as_l2 && sampled.lo == 0 && sampled.hi == 0) {
    model_fail("line 0x%llx fill %d disagrees with the L2-fill rule and LLC sampling", hex(line), fill);
    return 0;
  }

  // Only the source engine's own counter moves
  countset_t next = countset_step(sampled);
  if (as_l2) {
    next.lo |= m.llc_counts[source].lo;
    next.hi |= m.llc_counts[source].hi;
  }
  m.llc_counts[source] = next;
  candidate_consume(line);
  return 0;
}

// PREDICTED SEQUENCE
static prediction_t *prediction_at(uint64_t index) {
  return &m.predictions[index & (m.prediction_capacity - 1)];
}

static void prediction_grow(void) {
  uint64_t capacity = m.prediction_capacity * 2;
  prediction_t *ring = (prediction_t *)checked_alloc(capacity * sizeof *ring);
  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++) ring[i & (capacity - 1)] = *prediction_at(i);
  free(m.predictions);
  m.predictions = ring;
  m.prediction_capacity = capacity;
}

static void prediction_count(const prediction_t *prediction, int step) {
  if (prediction->state == PRED_DEAD) return;
  m.prediction_live += (uint64_t)step;
  m.prediction_bucket[line_bucket(prediction->line)] += (uint16_t)step;
  if (prediction->state == PRED_FIRM) m.prediction_firm += (uint64_t)step;
  if (prediction->state == PRED_CONDITIONAL) m.prediction_conditional += (uint64_t)step;
}

static void prediction_set(prediction_t *prediction, int state) {
  prediction_count(prediction, -1);
  prediction->state = (uint8_t)state;
  prediction_count(prediction, 1);
}

static void prediction_pop(void) {
  while (m.prediction_head < m.prediction_tail && prediction_at(m.prediction_head)->state == PRED_DEAD)
    m.prediction_head++;
}

void issue_reset_predictions(void) {
  m.prediction_head = 0;
  m.prediction_tail = 0;
  m.prediction_live = 0;
  m.prediction_firm = 0;
  m.prediction_conditional = 0;
  memset(m.prediction_bucket, 0, sizeof m.prediction_bucket);
}

static prediction_t *prediction_find(uint64_t line, int engine) {
  if (!m.prediction_bucket[line_bucket(line)]) return NULL;
  prediction_t *found = NULL;
  for (uint64_t i = m.prediction_tail; i > m.prediction_head; i--) {
    prediction_t *prediction = prediction_at(i - 1);
    if (prediction->state == PRED_DEAD || prediction->line != line || prediction->engine != engine) continue;
    if (prediction->state == PRED_FIRM) return prediction;
    if (found == NULL) found = prediction;
  }
  return found;
}

static void prediction_merge(prediction_t *prediction, int source, int conf, int fill) {
  int last = prediction->alternatives - 1;
  if (conf <= prediction->conf[last] || prediction->alternatives == 4) return;
  prediction->source[last + 1] = (uint8_t)source;
  prediction->conf[last + 1] = (uint8_t)conf;
  prediction->fill[last + 1] = (uint8_t)fill;
  prediction->alternatives++;
}

// Candidates made after a disable by an access that left before it, in its
// due cycle
static int disable_tail(int engine) {
  uint64_t tail = engine == APF_ENG_SPATIAL ? SPATIAL_DUE_CYCLES : engine == APF_ENG_CORR ? CORR_DUE_FAR_CYCLES : 0;
  return m.disabled_once[engine] && m.cycle <= m.disable_cycle[engine] + tail;
}

// The recent-issue window is certain only when every request still ahead of
// the candidate is counted, so a line near the window's end is optional. Each
// engine keeps its own sequence, and a line that another engine also predicts
// gets an entry in both.
void prediction_add(uint64_t line, int source, int conf, int fill) {
  int depth = history_depth(line);
  if (depth != 0 && (uint64_t)depth + m.prediction_live <= RECENT_ISSUES) return;
  int state = depth != 0 ? PRED_OPTIONAL : PRED_FIRM;

  prediction_t *pending = prediction_find(line, source);
  if (pending != NULL) {
    prediction_merge(pending, source, conf, fill);
    if (pending->state == PRED_FIRM) return;
    state = PRED_OPTIONAL;
  }
  if (inflight_find(line, m.cycle + 1) >= 0) state = PRED_CONDITIONAL;
  else if (state == PRED_FIRM && (recently_freed(line) || disable_tail(source))) state = PRED_OPTIONAL;

  if (m.prediction_tail - m.prediction_head == m.prediction_capacity) prediction_grow();
  prediction_t *prediction = prediction_at(m.prediction_tail++);
  memset(prediction, 0, sizeof *prediction);
  prediction->line = line;
  prediction->cycle = m.cycle;
  prediction->state = (uint8_t)state;
  prediction->engine = (uint8_t)source;
  prediction->alternatives = 1;
  prediction->source[0] = (uint8_t)source;
  prediction->conf[0] = (uint8_t)conf;
  prediction->fill[0] = (uint8_t)fill;
  prediction_count(prediction, 1);
}

static int prediction_accepts(const prediction_t *prediction, int fill, int source, int conf) {
  for (int i = 0; i < prediction->alternatives; i++)
    if (prediction->source[i] == source && prediction->conf[i] == conf && (prediction->fill[i] || fill == 0))
      return 1;
  return 0;
}

static void prediction_kill_state(int state) {
  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++)
    if (prediction_at(i)->state == state) prediction_set(prediction_at(i), PRED_DEAD);
}

static void prediction_kill_line(uint64_t line) {
  for (uint64_t j = m.prediction_head; m.prediction_bucket[line_bucket(line)] && j < m.prediction_tail; j++)
    if (prediction_at(j)->line == line) prediction_set(prediction_at(j), PRED_DEAD);
}

// The request must be the next firm line of at least one engine's sequence.
// Its source, confidence and fill may be those of any engine that predicts it,
// because a merge between engines keeps either.
static void prediction_issue(uint64_t line, int fill, int source, int conf) {
  uint64_t found[APF_NUM_ENGINES];
  prediction_t *blocker[APF_NUM_ENGINES] = {NULL};
  prediction_t *first_blocker = NULL;
  prediction_t *first_found = NULL;
  int any = 0;
  int open = 0;
  int remaining = m.prediction_bucket[line_bucket(line)];
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) found[e] = m.prediction_tail;

  // Scan until every live prediction in the line's bucket was seen
  for (uint64_t i = m.prediction_head; i < m.prediction_tail && remaining > 0; i++) {
    prediction_t *prediction = prediction_at(i);
    if (prediction->state == PRED_DEAD) continue;
    if (line_bucket(prediction->line) == line_bucket(line)) remaining--;
    int e = prediction->engine;
    if (found[e] != m.prediction_tail) continue;
    if (prediction->line == line) {
      found[e] = i;
      any = 1;
      if (blocker[e] == NULL) open = 1;
      if (first_found == NULL) first_found = prediction;
      continue;
    }
    if (prediction->state != PRED_FIRM || blocker[e] != NULL) continue;
    blocker[e] = prediction;
    if (first_blocker == NULL) first_blocker = prediction;
  }

  if (!any) {
    for (uint64_t i = m.prediction_head; first_blocker == NULL && i < m.prediction_tail; i++)
      if (prediction_at(i)->state == PRED_FIRM) first_blocker = prediction_at(i);
    if (first_blocker != NULL) model_fail("line 0x%llx issued, predicted 0x%llx", hex(line), hex(first_blocker->line));
    else model_fail("line 0x%llx issued, no request predicted", hex(line));
    return;
  }
  if (!open) {
    model_fail("line 0x%llx issued ahead of predicted 0x%llx", hex(line), hex(blocker[first_found->engine]->line));
    for (unsigned e = 0; e < APF_NUM_ENGINES; e++)
      if (found[e] != m.prediction_tail) prediction_set(prediction_at(found[e]), PRED_DEAD);
    prediction_pop();
    return;
  }

  int accepted = 0;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++)
    if (found[e] != m.prediction_tail && prediction_accepts(prediction_at(found[e]), fill, source, conf)) accepted = 1;
  if (!accepted)
    model_fail("line 0x%llx issued with source %d conf %d fill %d, predicted source %d conf %d fill %d",
               hex(line), source, conf, fill, first_found->source[0], first_found->conf[0], first_found->fill[0]);

  // Lines skipped ahead of it in an open sequence were dropped
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    if (found[e] == m.prediction_tail || blocker[e] != NULL) continue;
    for (uint64_t j = m.prediction_head; j < found[e]; j++)
      if (prediction_at(j)->engine == e) prediction_set(prediction_at(j), PRED_DEAD);
  }

  // Later candidates of the line are merged or dropped
  prediction_kill_line(line);
  prediction_pop();
}

// A conditional line whose fill done did not come during its check window was
// dropped. Optional lines not issued well after their check were dropped too,
// because the issue port never stalls in exact mode.
static void prediction_expire(void) {
  if (m.prediction_live == m.prediction_firm) return;
  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++) {
    prediction_t *prediction = prediction_at(i);
    int state = prediction->state;
    if (state == PRED_FIRM || state == PRED_DEAD) continue;
    uint64_t window = state == PRED_CONDITIONAL ? CHECK_CYCLES : 2 * CHECK_CYCLES;
    if (prediction->cycle + window < m.cycle) prediction_set(prediction, PRED_DEAD);
  }
  prediction_pop();
}

static void prediction_fill_done(uint64_t line) {
  if (!m.prediction_bucket[line_bucket(line)]) return;
  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++) {
    prediction_t *prediction = prediction_at(i);
    if (prediction->state == PRED_CONDITIONAL && prediction->line == line)
      prediction_set(prediction, PRED_OPTIONAL);
  }
}

// CAP
static uint32_t cap_recent(void) {
  uint32_t cap = 0;
  for (int i = 0; i <= CAP_SLACK_CYCLES; i++)
    if (m.cap_history[i] > cap) cap = m.cap_history[i];
  return cap;
}

// PORT EVENTS
int apf_model_issue(uint64_t line, int fill, int source, int conf) {
  if (!m.ready) apf_model_reset();
  line &= LINE_MASK;
  fill &= 1;
  source &= 3;
  conf &= 3;
  m.error[0] = '\0';
  m.last_event = m.cycle;

  // Checks in every mode
  if (inflight_find(line, m.cycle + 1) >= 0) model_fail("line 0x%llx is in flight", hex(line));
  if (history_depth(line) != 0) model_fail("line 0x%llx is among the last %d issued lines", hex(line), RECENT_ISSUES);
  uint32_t limit = m.cap_peak < INFLIGHT_ENTRIES ? m.cap_peak : INFLIGHT_ENTRIES;
  if ((uint32_t)m.inflight_count >= limit)
    model_fail("line 0x%llx issued with %d in flight, limit %u", hex(line), m.inflight_count, limit);
  uint64_t load_low;
  int survivor = candidate_issue(line, fill, source, conf, &load_low);
  if (m.exact) prediction_issue(line, fill, source, conf);

  // Bookkeeping
  if (ENGINE_PRESENT((unsigned)source)) counter_add(&m.engine_counter[source][ENG_ISSUED]);
  if (fill == 0) epoch_add(&m.issued[source]);
  if (m.exact) load_low = m.cycle > LOAD_SLACK_CYCLES ? m.cycle - LOAD_SLACK_CYCLES : 0;
  inflight_add(line, load_low);
  if (!survivor) history_push(line);
  if (m.flush_survivor) {
    m.flush_survivor = 0;
    if (m.exact) prediction_kill_state(PRED_FLUSHED);
    prediction_pop();
  }
  m.last_issue = m.cycle;
  m.cap_peak = cap_recent();
  return m.error[0] != '\0';
}

void fill_done(uint64_t line) {
  int i = inflight_find(line, m.cycle);
  if (i < 0) {
    counter_add(&m.spurious);
    return;
  }
  inflight_remove(i);
  m.freed_line[m.freed_next] = line;
  m.freed_cycle[m.freed_next] = m.cycle;
  m.freed_valid[m.freed_next] = 1;
  m.freed_next = (m.freed_next + 1) % FREED_RING;
  if (m.exact) prediction_fill_done(line);
}

// COMMANDS
void issue_flush(void) {
  history_clear();
  while (m.inflight_count > 0) inflight_remove(m.inflight_count - 1);
  m.flush_cycle = m.cycle;
  m.flushed = 1;
  m.flush_survivor = 1;

  // The flush clears the LLC-load counters, but a load at the same edge may count
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    m.llc_counts[e].lo = 3;
    m.llc_counts[e].hi = 0;
  }

  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++) {
    prediction_t *prediction = prediction_at(i);
    if (prediction->state == PRED_DEAD) continue;
    if (prediction->cycle + FLUSH_PIPE_CYCLES < m.cycle) prediction_set(prediction, PRED_FLUSHED);
    else prediction_set(prediction, PRED_OPTIONAL);
  }
}

void issue_disable(int engine) {
  m.disabled_once[engine] = 1;
  m.disable_cycle[engine] = m.cycle;
  for (uint64_t i = m.prediction_head; i < m.prediction_tail; i++) {
    prediction_t *prediction = prediction_at(i);
    if (prediction->state != PRED_FIRM || prediction->engine != engine) continue;
    if (DISABLE_FREES_ALL_CANDIDATES || prediction->cycle + DISABLE_PIPE_CYCLES >= m.cycle)
      prediction_set(prediction, PRED_OPTIONAL);
  }
}

// CYCLE END
static void timeout_update(void) {
  for (int i = 0; i < m.inflight_count; i++) timeout_check(&m.inflight[i], 1);

  // A stalled output register can hold a request long enough to time out
  if (!m.exact && m.candidate_open < m.candidate_tail) {
    uint64_t load_low = candidate_at(m.candidate_open)->cycle + 1;
    if (load_low < m.last_issue) load_low = m.last_issue;
    if (m.cycle >= timeout_early(load_low)) m.timeout_possible = 1;
  }

  int idle = m.inflight_count == 0 && (m.exact ? m.prediction_live == 0 : m.unexplained == 0);
  if (idle) {
    m.timeout_floor = setting_timeout();
    m.timeout_peak = setting_timeout();
  }
}

void issue_end_cycle(void) {
  for (int i = CAP_SLACK_CYCLES; i > 0; i--) m.cap_history[i] = m.cap_history[i - 1];
  m.cap_history[0] = setting_cap();
  if (setting_cap() > m.cap_peak) m.cap_peak = setting_cap();

  candidate_expire();
  prediction_expire();
  timeout_update();
}

int status_read(uint32_t *data) {
  *data = ((uint32_t)m.inflight_count & APF_STATUS_INFLIGHT_MASK) << APF_STATUS_INFLIGHT_SHIFT;
  if (m.timeout_certain) *data |= 1u << APF_STATUS_TIMEOUT_SHIFT;

  // Table sweep, unchecked next to its start and end
  uint64_t sweep_end = m.sweep_end[APF_ENG_SPATIAL];
  if (m.sweep_end[APF_ENG_CORR] > sweep_end) sweep_end = m.sweep_end[APF_ENG_CORR];
  if (m.cycle < sweep_end) *data |= 1u << APF_STATUS_SWEEP_BUSY_SHIFT;
  int sweep_edge = m.table_flush_pending || m.cycle <= m.sweep_start + SWEEP_STATUS_SLACK_CYCLES ||
                   (m.cycle + SWEEP_STATUS_SLACK_CYCLES >= sweep_end && m.cycle <= sweep_end + SWEEP_STATUS_SLACK_CYCLES);

  int quiet = m.cycle - m.last_event >= QUIET_CYCLES;
  int settled = m.exact ? m.prediction_firm == 0 : m.unexplained == 0;
  if (!quiet || !settled || sweep_edge) return 2;
  if (m.timeout_possible && !m.timeout_certain) return 2;
  return 0;
}

// LIFECYCLE
void issue_reset(void) {
  if (m.candidates == NULL) {
    m.candidate_capacity = CANDIDATE_START;
    m.candidates = (candidate_t *)checked_alloc(m.candidate_capacity * sizeof *m.candidates);
  }
  if (m.predictions == NULL) {
    m.prediction_capacity = PREDICTION_START;
    m.predictions = (prediction_t *)checked_alloc(m.prediction_capacity * sizeof *m.predictions);
  }
  if (m.inflight == NULL) {
    m.inflight_capacity = INFLIGHT_START;
    m.inflight = (inflight_t *)checked_alloc((size_t)m.inflight_capacity * sizeof *m.inflight);
  }
  issue_reset_predictions();
  m.last_issue = m.cycle;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    m.llc_counts[e].lo = 1;
    m.llc_counts[e].hi = 0;
  }
  m.timeout_clear_cycle = m.cycle;
}

int apf_model_outstanding_candidates(void) {
  if (!m.ready) apf_model_reset();
  return m.exact ? (int)m.prediction_firm : 0;
}
