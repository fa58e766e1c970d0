#include "apf_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "apf_model_state.h"

model_t m;

// SHARED HELPERS
uint32_t line_bucket(uint64_t line) {
  return (uint32_t)((line ^ (line >> 16) ^ (line >> 32)) & (LINE_BUCKETS - 1));
}

void model_fail(const char *format, ...) {
  if (m.error[0] != '\0') return;
  va_list args;
  va_start(args, format);
  vsnprintf(m.error, sizeof m.error, format, args);
  va_end(args);
}

void counter_add(uint32_t *counter) { counter_add_at(counter, m.cycle); }

// An event counted after its event cycle, such as an intake drop at the push
void counter_add_at(uint32_t *counter, uint64_t event_cycle) {
  uint64_t apart = event_cycle > m.clear_cycle ? event_cycle - m.clear_cycle : m.clear_cycle - event_cycle;
  if (apart <= COUNTER_LAG_CYCLES) m.counters_uncertain = 1;
  // Compared as a signed distance because reset in cycle 0 leaves last_counted
  // just below zero
  if ((int64_t)(event_cycle - m.last_counted) > 0) m.last_counted = event_cycle;
  if (!m.counters_cleared && *counter != APF_CNT_MAX) (*counter)++;
}

void epoch_add(uint32_t *count) {
  if (*count < EPOCH_COUNT_MAX) (*count)++;
}

// The write comes first in its cycle, so the events of that cycle count after the restart
static void epoch_restart(int engine) {
  m.issued[engine] = 0;
  m.useful[engine] = 0;
  m.late[engine] = 0;
  m.useless[engine] = 0;
}

static uint32_t field(uint32_t value, uint32_t shift, uint32_t mask) {
  return (value >> shift) & mask;
}

int engine_enabled(int engine) {
  return ENGINE_PRESENT((unsigned)engine) && field(m.ctrl, APF_CTRL_ENABLE_SHIFT, APF_CTRL_ENABLE_MASK) &&
         (m.ctrl & APF_CTRL_ENG_ENABLE_BIT(engine));
}

int engine_adaptive(int engine) {
  return ENGINE_PRESENT((unsigned)engine) && (m.ctrl & APF_CTRL_ADAPTIVE_BIT(engine)) != 0;
}

uint32_t setting_cap(void) { return APF_GET(m.issue, APF_ISSUE_CAP); }
uint32_t setting_llc_shift(void) { return APF_GET(m.issue, APF_ISSUE_LLC_SAMPLE); }
uint32_t setting_age_limit(void) { return APF_GET(m.age, APF_AGE_QUEUE_LIMIT); }
uint32_t setting_timeout(void) { return APF_GET(m.age, APF_AGE_INFLIGHT_TIMEOUT); }

// REGISTER RESET
static void settings_reset(void) {
  m.ctrl = MODEL_CTRL_RESET;
  m.issue = APF_ISSUE_RESET;
  m.age = APF_AGE_RESET;
  m.epoch_length = APF_EPOCH_RESET;
  m.fbthr = APF_FBTHR_RESET;
  m.fbctl = APF_FBCTL_RESET;
  m.meshceil = APF_MESHCEIL_RESET;
  m.stride_cfg = APF_STRIDE_RESET;
  m.stream_cfg = APF_STREAM_RESET;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    m.row_static[e] = APF_ROW_STATIC_RESET;
    for (unsigned l = 0; l < APF_NUM_LEVELS; l++) m.row_level[e][l] = APF_ROW_LEVEL_RESET_ENG(e, l);
  }

  m.age_limit_peak = setting_age_limit();
  m.timeout_floor = setting_timeout();
  m.timeout_peak = setting_timeout();
  m.llc_shift_old = setting_llc_shift();
  m.llc_shift_changed = 0;
  for (int i = 0; i <= CAP_SLACK_CYCLES; i++) m.cap_history[i] = setting_cap();
  m.cap_peak = setting_cap();
}

void apf_model_reset(void) {
  uint64_t cycle = m.cycle;
  int exact = m.exact;
  candidate_t *candidates = m.candidates;
  uint64_t candidate_capacity = m.candidate_capacity;
  prediction_t *predictions = m.predictions;
  uint64_t prediction_capacity = m.prediction_capacity;
  inflight_t *inflight = m.inflight;
  int inflight_capacity = m.inflight_capacity;

  memset(&m, 0, sizeof m);
  m.ready = 1;
  m.cycle = cycle;
  m.clear_cycle = cycle - COUNTER_LAG_CYCLES - 1;
  m.last_counted = m.clear_cycle;
  m.exact = exact;
  m.candidates = candidates;
  m.candidate_capacity = candidate_capacity;
  m.predictions = predictions;
  m.prediction_capacity = prediction_capacity;
  m.inflight = inflight;
  m.inflight_capacity = inflight_capacity;

  settings_reset();
  m.first_epoch = 1;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    m.level[e] = ENGINE_PRESENT(e) ? (int)APF_LEVEL_RESET : 0;
    m.level_active[e] = m.level[e];
  }
  m.last_event = cycle;
  tables_reset();
  issue_reset();
}

static void ensure_ready(void) {
  if (!m.ready) apf_model_reset();
}

// REGISTER WRITES
static int row_in_range(uint32_t row) {
  uint32_t distance = APF_GET(row, APF_ROW_DISTANCE);
  uint32_t degree = APF_GET(row, APF_ROW_DEGREE);
  return distance >= APF_ROW_DISTANCE_MIN && distance <= APF_ROW_DISTANCE_MAX &&
         degree >= APF_ROW_DEGREE_MIN && degree <= APF_ROW_DEGREE_MAX;
}

static int in_range(uint32_t value, uint32_t low, uint32_t high) {
  return value >= low && value <= high;
}

static uint32_t present_engine_bits(void) {
  uint32_t bits = APF_CTRL_ENABLE_MASK << APF_CTRL_ENABLE_SHIFT;
  bits |= APF_CTRL_REGION_2M_MASK << APF_CTRL_REGION_2M_SHIFT;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++)
    if (ENGINE_PRESENT(e)) bits |= APF_CTRL_ENG_ENABLE_BIT(e) | APF_CTRL_ADAPTIVE_BIT(e);
  return bits;
}

static int write_ctrl(uint32_t data) {
  uint32_t value = data & APF_CTRL_BITS;
  if (ABSENT_BIT_WRITE_ERROR && (value & ~present_engine_bits())) return 1;
  value &= present_engine_bits();

  int was_enabled[APF_NUM_ENGINES];
  int was_adaptive[APF_NUM_ENGINES];
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    was_enabled[e] = engine_enabled((int)e);
    was_adaptive[e] = engine_adaptive((int)e);
  }
  m.ctrl = value;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    int enabled = engine_enabled((int)e);
    if ((!was_enabled[e] && enabled) || was_adaptive[e] != engine_adaptive((int)e)) epoch_restart((int)e);
    if (was_enabled[e] && !enabled) issue_disable((int)e);
  }
  return 0;
}

static void write_cmd(uint32_t data) {
  m.last_event = m.cycle;
  if (data & APF_CMD_CLEAR_COUNTERS) {
    memset(m.engine_counter, 0, sizeof m.engine_counter);
    m.demand = 0;
    m.filtered = 0;
    m.pollution_hits = 0;
    m.spurious = 0;
    m.epochs = 0;
    m.pattern_drops = 0;
    m.counters_cleared = 1;
    m.counters_uncertain = m.cycle - m.last_counted <= COUNTER_LAG_CYCLES;
    m.clear_cycle = m.cycle;
  }
  if (data & APF_CMD_CLEAR_TIMEOUT) {
    m.timeout_possible = 0;
    m.timeout_certain = 0;
    m.timeout_clear_cycle = m.cycle;
  }
  if (data & APF_CMD_FLUSH) {
    issue_flush();
    tables_flush_request();
  }
}

static int write_issue(uint32_t data) {
  uint32_t value = data & APF_ISSUE_BITS;
  if (!in_range(APF_GET(value, APF_ISSUE_CAP), APF_ISSUE_CAP_MIN, APF_ISSUE_CAP_MAX)) return 1;
  if (APF_GET(value, APF_ISSUE_LLC_SAMPLE) != setting_llc_shift()) {
    m.llc_shift_old = setting_llc_shift();
    m.llc_shift_changed = m.cycle;
  }
  m.issue = value;
  return 0;
}

static int write_age(uint32_t data) {
  uint32_t value = data & APF_AGE_BITS;
  uint32_t limit = APF_GET(value, APF_AGE_QUEUE_LIMIT);
  uint32_t timeout = APF_GET(value, APF_AGE_INFLIGHT_TIMEOUT);
  if (!in_range(limit, APF_AGE_QUEUE_LIMIT_MIN, APF_AGE_QUEUE_LIMIT_MAX)) return 1;
  if (!in_range(timeout, APF_AGE_INFLIGHT_TIMEOUT_MIN, APF_AGE_INFLIGHT_TIMEOUT_MAX)) return 1;
  m.age = value;
  if (limit > m.age_limit_peak) m.age_limit_peak = limit;
  if (timeout < m.timeout_floor) m.timeout_floor = timeout;
  if (timeout > m.timeout_peak) m.timeout_peak = timeout;
  return 0;
}

static int write_fbctl(uint32_t data) {
  uint32_t value = data & APF_FBCTL_BITS;
  if (!in_range(APF_GET(value, APF_FBCTL_MIN_SAMPLES), APF_FBCTL_MIN_SAMPLES_MIN,
                APF_FBCTL_MIN_SAMPLES_MAX))
    return 1;
  if (!in_range(APF_GET(value, APF_FBCTL_POLL_CLEAR), APF_FBCTL_POLL_CLEAR_MIN,
                APF_FBCTL_POLL_CLEAR_MAX))
    return 1;
  m.fbctl = value;
  return 0;
}

static int write_meshceil(uint32_t data) {
  uint32_t value = data & APF_MESHCEIL_BITS;
  for (unsigned load = 0; load < APF_NUM_MESH_LOADS; load++)
    if (field(value, APF_MESHCEIL_LOAD_SHIFT(load), APF_MESHCEIL_LOAD_MASK) > APF_MESHCEIL_LOAD_MAX)
      return 1;
  m.meshceil = value;
  return 0;
}

static int write_register(uint32_t addr, uint32_t data) {
  uint32_t value;
  switch (addr) {
    case APF_REG_CTRL:
      return write_ctrl(data);
    case APF_REG_CMD:
      write_cmd(data & APF_CMD_BITS);
      return 0;
    case APF_REG_ISSUE:
      return write_issue(data);
    case APF_REG_AGE:
      return write_age(data);
    case APF_REG_EPOCH:
      value = data & APF_EPOCH_BITS;
      if (!in_range(value, APF_EPOCH_LENGTH_MIN, APF_EPOCH_LENGTH_MAX)) return 1;
      m.epoch_length = value;
      return 0;
    case APF_REG_FBTHR:
      value = data & APF_FBTHR_BITS;
      if (APF_GET(value, APF_FBTHR_ACC_LOW) > APF_GET(value, APF_FBTHR_ACC_HIGH)) return 1;
      m.fbthr = value;
      return 0;
    case APF_REG_FBCTL:
      return write_fbctl(data);
    case APF_REG_MESHCEIL:
      return write_meshceil(data);
    case APF_REG_STRIDE:
      value = data & APF_STRIDE_BITS;
      if (!in_range(value, APF_STRIDE_CONF_THRESHOLD_MIN, APF_STRIDE_CONF_THRESHOLD_MAX)) return 1;
      m.stride_cfg = value;
      return 0;
    case APF_REG_STREAM:
      if (!ENGINE_PRESENT(APF_ENG_STREAM)) return 1;
      value = data & APF_STREAM_BITS;
      if (!in_range(APF_GET(value, APF_STREAM_WINDOW), APF_STREAM_WINDOW_MIN, APF_STREAM_WINDOW_MAX))
        return 1;
      if (!in_range(APF_GET(value, APF_STREAM_CONFIRMATIONS), APF_STREAM_CONFIRMATIONS_MIN,
                    APF_STREAM_CONFIRMATIONS_MAX))
        return 1;
      m.stream_cfg = value;
      return 0;
    default:
      break;
  }

  // Engine rows, present engines only
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    if (!ENGINE_PRESENT(e)) continue;
    uint32_t row = data & APF_ROW_BITS;
    if (addr == APF_REG_ENG_STATIC(e)) {
      if (!row_in_range(row)) return 1;
      m.row_static[e] = row;
      return 0;
    }
    for (unsigned l = 0; l < APF_NUM_LEVELS; l++) {
      if (addr != APF_REG_ENG_LEVEL(e, l)) continue;
      if (!row_in_range(row)) return 1;
      m.row_level[e][l] = row;
      return 0;
    }
  }
  return 1;
}

int apf_model_apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  ensure_ready();
  addr &= 0xFFFu;
  if (addr & 3u) return 1;
  if ((strb & 0xFu) != 0xFu) return 1;
  return write_register(addr, data);
}

// REGISTER READS
static int counter_value(uint32_t addr, uint32_t *data);
static int counter_read(uint32_t addr, uint32_t *data) {
  // Events reach the counters a few cycles after the port
  int settled = m.cycle - m.last_event > COUNTER_LAG_CYCLES && !m.counters_uncertain;
  int status = counter_value(addr, data);
  return status == 0 && !settled ? 2 : status;
}

// Storage of the counter at addr, or NULL with 1 for no counter and 2 for a
// counter the model does not predict
static uint32_t *counter_storage(uint32_t addr, int *status) {
  *status = 0;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    if (!ENGINE_PRESENT(e)) continue;
    if (addr == APF_CNT_ISSUED(e)) return &m.engine_counter[e][ENG_ISSUED];
    if (addr == APF_CNT_USEFUL(e)) return &m.engine_counter[e][ENG_USEFUL];
    if (addr == APF_CNT_LATE(e)) return &m.engine_counter[e][ENG_LATE];
    if (addr == APF_CNT_USELESS(e)) return &m.engine_counter[e][ENG_USELESS];
    if (addr == APF_CNT_INTAKE_DROP(e)) return &m.engine_counter[e][ENG_INTAKE_DROP];
    if (addr == APF_CNT_BURST_DROP(e) || addr == APF_CNT_BURST_AGE_OUT(e) ||
        addr == APF_CNT_QUEUE_FULL_DROP(e) || addr == APF_CNT_QUEUE_REPLACE(e)) {
      *status = 2;
      return NULL;
    }
  }
  switch (addr) {
    case APF_CNT_DEMAND: return &m.demand;
    case APF_CNT_FILTERED: return &m.filtered;
    case APF_CNT_POLLUTION_HIT: return &m.pollution_hits;
    case APF_CNT_SPURIOUS: return &m.spurious;
    case APF_CNT_EPOCH: return &m.epochs;
    case APF_CNT_PATTERN_WRITE_DROP: return &m.pattern_drops;
    case APF_CNT_TIMEOUT:
    case APF_CNT_QUEUE_AGE_OUT: *status = 2; return NULL;
    default: *status = 1; return NULL;
  }
}

static int counter_value(uint32_t addr, uint32_t *data) {
  int status;
  const uint32_t *counter = counter_storage(addr, &status);
  if (counter) *data = *counter;
  return status;
}

static uint32_t levels_value(void) {
  uint32_t value = 0;
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++)
    if (ENGINE_PRESENT(e)) value |= ((uint32_t)m.level[e] & APF_LEVELS_ENG_MASK) << APF_LEVELS_ENG_SHIFT(e);
  return value;
}

// Epoch registers change together with LEVELS
static int epoch_register(uint32_t addr, uint32_t *data) {
  int mapped = 1;
  if (addr == APF_EP_MISS) *data = m.epoch_misses;
  else if (addr == APF_EP_POLL) *data = m.epoch_pollution;
  else if (addr == APF_EP_MESH) *data = m.epoch_mesh;
  else if (addr >= APF_EP_ENG_BASE(0) && addr < APF_EP_ENG_BASE(APF_NUM_ENGINES) &&
           ENGINE_PRESENT((addr - APF_EP_ENG_BASE(0)) / 0x10u))
    *data = m.epoch_engine[(addr - APF_EP_ENG_BASE(0)) / 0x10u][(addr & 0xFu) / 4u];
  else mapped = 0;
  if (!mapped) return 1;
  if (m.boundary_seen && m.cycle - m.last_boundary <= EPOCH_READ_CYCLES) return 2;
  return 0;
}

static int read_register(uint32_t addr, uint32_t *data) {
  switch (addr) {
    case APF_REG_ID: *data = APF_ID_VALUE; return 0;
    case APF_REG_HWCFG: *data = MODEL_ENGINES; return 0;
    case APF_REG_CTRL: *data = m.ctrl; return 0;
    case APF_REG_CMD: *data = 0; return 0;
    case APF_REG_STATUS: return status_read(data);
    case APF_REG_LEVELS:
      *data = levels_value();
      if (m.boundary_seen && m.cycle - m.last_boundary <= EPOCH_READ_CYCLES) return 2;
      return 0;
    case APF_REG_ISSUE: *data = m.issue; return 0;
    case APF_REG_AGE: *data = m.age; return 0;
    case APF_REG_EPOCH: *data = m.epoch_length; return 0;
    case APF_REG_FBTHR: *data = m.fbthr; return 0;
    case APF_REG_FBCTL: *data = m.fbctl; return 0;
    case APF_REG_MESHCEIL: *data = m.meshceil; return 0;
    case APF_REG_STRIDE: *data = m.stride_cfg; return 0;
    case APF_REG_STREAM:
      if (!ENGINE_PRESENT(APF_ENG_STREAM)) return 1;
      *data = m.stream_cfg;
      return 0;
    default: break;
  }
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    if (!ENGINE_PRESENT(e)) continue;
    if (addr == APF_REG_ENG_STATIC(e)) {
      *data = m.row_static[e];
      return 0;
    }
    for (unsigned l = 0; l < APF_NUM_LEVELS; l++) {
      if (addr == APF_REG_ENG_LEVEL(e, l)) {
        *data = m.row_level[e][l];
        return 0;
      }
    }
  }
  if (addr >= APF_EP_ENG_BASE(0) && addr <= APF_EP_MESH) return epoch_register(addr, data);
  return counter_read(addr, data);
}

int apf_model_apb_read(uint32_t addr, uint32_t *data) {
  ensure_ready();
  uint32_t value = 0;
  addr &= 0xFFFu;
  int result = (addr & 3u) ? 1 : read_register(addr, &value);
  *data = result == 1 ? 0 : value;
  return result;
}

uint32_t apf_model_counter(uint32_t addr) {
  ensure_ready();
  uint32_t value = 0;
  if (counter_value(addr & 0xFFFu, &value) != 0) return 0;
  return value;
}

// Refused while an event may still be on its way to the counter, because the
// design could then count it on top of the forced value
int apf_model_counter_preload(uint32_t addr, uint32_t value) {
  ensure_ready();
  int status;
  uint32_t *counter = counter_storage(addr & 0xFFFu, &status);
  if (!counter) return status;
  if (m.cycle - m.last_counted <= COUNTER_LAG_CYCLES || m.counters_cleared) return 2;
  *counter = value;
  return 0;
}

// FRONT END
static int recent_line_repeat(uint64_t line) {
  for (int i = 0; i < RECENT_LINES; i++)
    if (m.recent_valid[i] && m.recent_line[i] == line) return 1;
  m.recent_line[m.recent_next] = line;
  m.recent_valid[m.recent_next] = 1;
  m.recent_next = (m.recent_next + 1) % RECENT_LINES;
  return 0;
}

static uint32_t pollution_hash(uint64_t line) {
  uint32_t hash = (uint32_t)((line & 0xFFF) ^ ((line >> 12) & 0xFFF) ^ ((line >> 24) & 0xFFF) ^
                             ((line >> 36) & 0x3FF));
  return hash & (POLLUTION_BITS - 1);
}

static int pollution_test(uint64_t line) {
  uint32_t bit = pollution_hash(line);
  uint64_t mask = 1ull << (bit & 63);
  if (!(m.pollution_bits[bit >> 6] & mask)) return 0;
  m.pollution_bits[bit >> 6] &= ~mask;
  return 1;
}

static void pollution_insert(uint64_t line) {
  uint32_t bit = pollution_hash(line);
  m.pollution_bits[bit >> 6] |= 1ull << (bit & 63);
  m.inserts++;
}

static void generation_switch(void) {
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) m.level_active[e] = m.level[e];
}

// Epoch count of one demand access
static void epoch_access(int miss, int pollution_hit) {
  m.epoch_accesses++;
  if (m.epoch_accesses == GENERATION_ACCESS && !m.first_epoch) generation_switch();

  if (m.boundary) {
    if (miss) epoch_add(&m.next_misses);
    if (pollution_hit) epoch_add(&m.next_pollution);
    return;
  }
  if (miss) epoch_add(&m.misses);
  if (pollution_hit) epoch_add(&m.pollution);
  if (m.epoch_accesses >= m.epoch_length) {
    m.boundary = 1;
    m.epoch_accesses = 0;
  }
}

// STRIDE ENGINE
static int plru_victim(int set) {
  int n = 1;
  for (int i = 0; i < STRIDE_WAY_BITS; i++) n = 2 * n + ((m.plru[set] >> n) & 1);
  return n - STRIDE_WAYS;
}

static void plru_touch(int set, int way) {
  for (int n = way + STRIDE_WAYS; n > 1; n /= 2) {
    int parent = n / 2;
    if (n % 2 == 0) m.plru[set] |= (uint8_t)(1u << parent);
    else m.plru[set] &= (uint8_t)~(1u << parent);
  }
}

static int32_t sign_extend24(uint32_t value) {
  value &= ADDR24_MASK;
  return (value & 0x800000u) ? (int32_t)value - (1 << 24) : (int32_t)value;
}

uint32_t engine_row(int engine, int level) {
  if (engine_adaptive(engine)) return m.row_level[engine][level];
  return m.row_static[engine];
}

// Level-0 sampling, returns 1 when the trigger is suppressed
int level0_suppressed(int engine, int level) {
  if (!level0_sampled(engine, level)) return 0;
  return level0_step(engine, APF_GET(m.fbctl, APF_FBCTL_LEVEL0_SHIFT));
}

int level0_sampled(int engine, int level) { return engine_adaptive(engine) && level == 0; }

// Moves the sample counter of a trigger that would issue
int level0_step(int engine, uint32_t shift) {
  int pass = m.sample_counter[engine] == 0;
  m.sample_counter[engine] = (m.sample_counter[engine] + 1) & ((1u << shift) - 1);
  return !pass;
}

int candidate_fill(uint32_t row, int conf) {
  int l2 = APF_GET(row, APF_ROW_L2_FILL) && (uint32_t)conf >= APF_GET(m.issue, APF_ISSUE_L2_FILL_THRESHOLD);
  return l2 ? 0 : 1;
}

static void stride_trigger(stride_entry_t *entry, uint64_t addr, int region_shift) {
  int64_t step = entry->stride;
  if (step > -64 && step < 64) step = step > 0 ? 64 : -64;

  int level = m.level_active[APF_ENG_STRIDE];
  uint32_t row = engine_row(APF_ENG_STRIDE, level);
  int distance = (int)APF_GET(row, APF_ROW_DISTANCE);
  int degree = (int)APF_GET(row, APF_ROW_DEGREE);

  int count = 0;
  if (entry->ahead < distance) count = degree < distance - entry->ahead ? degree : distance - entry->ahead;
  if (count > 0 && level0_suppressed(APF_ENG_STRIDE, level)) count = 0;

  int conf = entry->conf;
  int fill = candidate_fill(row, conf);
  int64_t base = (int64_t)addr;
  for (int k = entry->ahead + 1; k <= entry->ahead + count; k++) {
    int64_t target = base + k * step;
    if ((target >> region_shift) != (base >> region_shift)) break;
    uint64_t line = ((uint64_t)target >> 6) & LINE_MASK;
    candidate_add(line, APF_ENG_STRIDE, conf, fill);
    if (m.exact) prediction_add(line, APF_ENG_STRIDE, conf, fill);
  }
  entry->ahead += count;
}

// Returns 1 when the access is covered: a hit that matches at the confidence
// threshold with a stride shorter than its region
static int stride_access(uint32_t hash, uint64_t addr, int large_page) {
  int set = (int)(hash & (STRIDE_SETS - 1));
  uint32_t tag = hash >> STRIDE_SET_BITS;
  stride_entry_t *ways = m.table[set];
  uint32_t a24 = (uint32_t)addr & ADDR24_MASK;

  // Lookup and allocation
  int way = -1;
  for (int w = 0; w < STRIDE_WAYS; w++)
    if (ways[w].valid && ways[w].tag == tag) way = w;
  if (way < 0) {
    for (int w = STRIDE_WAYS - 1; w >= 0; w--)
      if (!ways[w].valid) way = w;
    if (way < 0) way = plru_victim(set);
    stride_entry_t fresh = {1, tag, a24, 0, 0, 0};
    ways[way] = fresh;
    plru_touch(set, way);
    return 0;
  }
  plru_touch(set, way);

  stride_entry_t *entry = &ways[way];
  if ((a24 >> 6) == (entry->last >> 6)) return 0;

  // Stride match, with the sub-line rule
  int32_t delta = sign_extend24(a24 - entry->last);
  int32_t stride = entry->stride;
  uint32_t line_step = ((a24 >> 6) - (entry->last >> 6)) & 0x3FFFFu;
  int match = delta == stride ||
              (stride != 0 && stride >= -64 && stride <= 64 && line_step == (stride > 0 ? 1u : 0x3FFFFu));
  if (!match) {
    entry->stride = (delta >= -(1 << 21) && delta < (1 << 21)) ? delta : 0;
    entry->conf = 0;
    entry->ahead = 0;
    entry->last = a24;
    return 0;
  }

  int region_shift = (APF_GET(m.ctrl, APF_CTRL_REGION_2M) && large_page) ? 21 : 12;
  if (entry->conf < 3) entry->conf++;
  if (entry->ahead > 0) entry->ahead--;
  if ((a24 >> region_shift) != (entry->last >> region_shift)) entry->ahead = 0;
  entry->last = a24;
  if ((uint32_t)entry->conf < m.stride_cfg) return 0;
  stride_trigger(entry, addr, region_shift);
  int64_t magnitude = entry->stride < 0 ? -(int64_t)entry->stride : entry->stride;
  return magnitude < (1ll << region_shift);
}

void apf_model_train(int lane, uint64_t pc, uint64_t addr, int kind, int large_page) {
  (void)lane;
  ensure_ready();
  uint64_t line = (addr >> 6) & LINE_MASK;
  int miss = kind == 1;
  m.last_event = m.cycle;
  counter_add(&m.demand);

  int repeat = recent_line_repeat(line);
  int pollution_hit = 0;
  if (miss && (MISS_TESTS_BEFORE_FILTER || !repeat)) pollution_hit = pollution_test(line);
  if (pollution_hit) counter_add(&m.pollution_hits);
  epoch_access(miss, pollution_hit);

  if (repeat) {
    counter_add(&m.filtered);
    return;
  }
  uint32_t hash = pc_hash(pc);
  int covered = 0;
  if (engine_enabled(APF_ENG_STRIDE)) covered = stride_access(hash, addr & ((1ull << 52) - 1), large_page);

  // Intake FIFOs, with the enables of this cycle
  int miss_kind = (kind == 1 || kind == 2) && !covered;
  if (miss_kind && engine_enabled(APF_ENG_STREAM)) intake_stage(APF_ENG_STREAM, line, hash, large_page, 0);
  if (engine_enabled(APF_ENG_SPATIAL)) intake_stage(APF_ENG_SPATIAL, line, hash, large_page, covered);
  if (miss_kind && engine_enabled(APF_ENG_CORR)) intake_stage(APF_ENG_CORR, line, hash, large_page, 0);
}

// FEEDBACK CONTROLLER
// Z first, then the new level, then F, R and H from their values before this end
static void level_judge(int engine) {
  uint64_t issued = m.issued[engine];
  uint64_t useful = m.useful[engine];
  uint64_t late = m.late[engine];
  uint64_t misses = m.misses;
  uint64_t pollution = m.pollution;
  uint64_t high = APF_GET(m.fbthr, APF_FBTHR_ACC_HIGH);
  uint64_t low = APF_GET(m.fbthr, APF_FBTHR_ACC_LOW);
  uint64_t lateness = APF_GET(m.fbthr, APF_FBTHR_LATENESS);
  uint64_t polluting_threshold = APF_GET(m.fbthr, APF_FBTHR_POLLUTION);
  uint64_t samples = APF_GET(m.fbctl, APF_FBCTL_MIN_SAMPLES);
  int level = m.level[engine];

  if (level != 0) m.level0_run[engine] = 0;
  else if (m.level0_run[engine] < LEVEL0_RUN_MAX) m.level0_run[engine]++;

  int sampled = issued >= samples;
  int accurate = sampled && useful * 256 >= high * issued;
  int inaccurate = sampled && useful * 256 < low * issued;
  int is_late = late > 0 && late * 256 >= lateness * useful;
  int polluting = pollution > 0 && pollution * 256 >= polluting_threshold * misses;
  int ceiling = (int)field(m.meshceil, APF_MESHCEIL_LOAD_SHIFT((unsigned)m.mesh_max), APF_MESHCEIL_LOAD_MASK);
  int waited = m.level0_run[engine] >= (1u << (m.backoff[engine] + 1));

  int next = level;
  if (level > ceiling) next = level - 1;
  else if (inaccurate || (sampled && polluting && !accurate)) next = level > 0 ? level - 1 : 0;
  else if (accurate && (is_late || level == 0) && level < ceiling && !m.held[engine] && (level > 0 || waited))
    next = level + 1;
  else if (!sampled && level > 1) next = level - 1;
  else if (level == 0 && issued == 0 && waited && level < ceiling) next = 1;

  if (m.climb_pending[engine] && sampled) {
    if (!(inaccurate || (polluting && !accurate))) m.backoff[engine] = 0;
    else if (m.backoff[engine] < BACKOFF_MAX) m.backoff[engine]++;
  }
  if (level == 0 && next == 1) m.climb_pending[engine] = 1;
  else if (sampled) m.climb_pending[engine] = 0;
  if (next < level) m.held[engine] = 1;
  else if (sampled) m.held[engine] = 0;
  m.level[engine] = next;
}

// An engine below the minimum samples keeps its counts into the next epoch
static void epoch_end(void) {
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++)
    if (ENGINE_PRESENT(e) && engine_adaptive((int)e)) level_judge((int)e);
  counter_add(&m.epochs);

  uint32_t samples = APF_GET(m.fbctl, APF_FBCTL_MIN_SAMPLES);
  for (unsigned e = 0; e < APF_NUM_ENGINES; e++) {
    if (!ENGINE_PRESENT(e)) continue;
    m.epoch_engine[e][EP_ISSUED] = m.issued[e];
    m.epoch_engine[e][EP_USEFUL] = m.useful[e];
    m.epoch_engine[e][EP_LATE] = m.late[e];
    m.epoch_engine[e][EP_USELESS] = m.useless[e];
    if (m.issued[e] < samples) continue;
    m.issued[e] = 0;
    m.useful[e] = 0;
    m.late[e] = 0;
    m.useless[e] = 0;
  }
  m.epoch_misses = m.misses;
  m.epoch_pollution = m.pollution;
  m.epoch_mesh = (uint32_t)m.mesh_max;

  m.misses = m.next_misses;
  m.pollution = m.next_pollution;
  m.next_misses = 0;
  m.next_pollution = 0;
  m.mesh_max = 0;
  m.first_epoch = 0;
  m.boundary_seen = 1;
  m.last_boundary = m.cycle;
}

void apf_model_feedback(int kind, uint64_t line, int source, int victim_valid, uint64_t victim_line) {
  ensure_ready();
  m.last_event = m.cycle;
  line &= LINE_MASK;
  int engine = source & 3;
  uint32_t *counters = m.engine_counter[engine];
  int present = ENGINE_PRESENT((unsigned)engine);

  switch (kind & 3) {
    case 0:
      fill_done(line);
      if (victim_valid) pollution_insert(victim_line & LINE_MASK);
      break;
    case 1:
      if (present) {
        counter_add(&counters[ENG_USEFUL]);
        counter_add(&counters[ENG_LATE]);
      }
      epoch_add(&m.useful[engine]);
      epoch_add(&m.late[engine]);
      break;
    case 2:
      if (present) counter_add(&counters[ENG_USEFUL]);
      epoch_add(&m.useful[engine]);
      break;
    default:
      if (present) counter_add(&counters[ENG_USELESS]);
      epoch_add(&m.useless[engine]);
      break;
  }
}

void apf_model_mesh(int level) {
  ensure_ready();
  if ((level & 3) > m.mesh_max) m.mesh_max = level & 3;
}

void apf_model_end_cycle(void) {
  ensure_ready();
  if (m.boundary) epoch_end();
  if (m.boundary || m.inserts >= APF_GET(m.fbctl, APF_FBCTL_POLL_CLEAR)) {
    memset(m.pollution_bits, 0, sizeof m.pollution_bits);
    m.inserts = 0;
  }
  m.boundary = 0;

  intake_push();
  issue_end_cycle();
  m.counters_cleared = 0;
  m.cycle++;

  // The engines take their settings before the writes of the new cycle
  tables_cycle();
  stream_pop();
  spatial_cycle();
  corr_pop();
}

// QUERIES
void apf_model_set_exact(int on) {
  ensure_ready();
  m.exact = on != 0;
  issue_reset_predictions();
}

const char *apf_model_last_error(void) { return m.error; }

int apf_model_level(int engine) {
  ensure_ready();
  if (engine < 0 || engine >= (int)APF_NUM_ENGINES) return 0;
  return m.level[engine];
}
