#ifndef APF_MODEL_STATE_H
#define APF_MODEL_STATE_H

#include <stdint.h>

#include "apf_regs.h"

// ENGINES
#define MODEL_ENGINES APF_ENGINES_BUILT
#define ENGINE_PRESENT(e) APF_ENGINE_PRESENT(e)
#define ENGINE_COUNT                                                           \
  (ENGINE_PRESENT(0u) + ENGINE_PRESENT(1u) + ENGINE_PRESENT(2u) + ENGINE_PRESENT(3u))
#define MODEL_CTRL_RESET APF_CTRL_RESET

// TABLE SIZES
// Each follows one field of the design's configuration and can be set on the
// compiler line. APF_SMALL takes the reduced set from its own header.
#ifdef APF_SMALL
#include "apf_model_small.h"
#endif
#ifndef RECENT_LINES
#define RECENT_LINES 32  // FilterEntries
#endif
#ifndef INTAKE_DEPTH
#define INTAKE_DEPTH 8  // IntakeDepth
#endif
#ifndef STRIDE_SETS
#define STRIDE_SETS 32  // StrideSets
#endif
#ifndef STRIDE_WAYS
#define STRIDE_WAYS 8  // StrideWays
#endif
#ifndef RECENT_ISSUES
#define RECENT_ISSUES 64  // RecentEntries
#endif
#ifndef INFLIGHT_ENTRIES
#define INFLIGHT_ENTRIES 48  // InflightEntries
#endif
#ifndef POLLUTION_BITS
#define POLLUTION_BITS 4096  // PollutionBits
#endif
#ifndef STREAM_TRACKERS
#define STREAM_TRACKERS 32  // StreamTrackers
#endif
#ifndef SPATIAL_ENTRIES
#define SPATIAL_ENTRIES 64  // SpatialRegions
#endif
#ifndef PATTERN_ENTRIES
#define PATTERN_ENTRIES 2048  // PatternEntries
#endif
#ifndef PATTERN_BUFFER
#define PATTERN_BUFFER 4  // PatternBuffer
#endif
#ifndef CORR_ENTRIES
#define CORR_ENTRIES 4096  // CorrEntries, in two ways
#endif
#ifndef CORR_HISTORY
#define CORR_HISTORY 64  // CorrHistory
#endif

// Index widths of the tables above, which must be powers of two
#define LOG2_OF(n)                                                             \
  ((n) >= 4096 ? 12 : (n) >= 2048 ? 11 : (n) >= 1024 ? 10 : (n) >= 512 ? 9 :   \
   (n) >= 256 ? 8 : (n) >= 128 ? 7 : (n) >= 64 ? 6 : (n) >= 32 ? 5 :           \
   (n) >= 16 ? 4 : (n) >= 8 ? 3 : (n) >= 4 ? 2 : (n) >= 2 ? 1 : 0)
#define STRIDE_SET_BITS LOG2_OF(STRIDE_SETS)
#define STRIDE_WAY_BITS LOG2_OF(STRIDE_WAYS)
#define POLLUTION_WORDS (POLLUTION_BITS / 64)
#define SPATIAL_SWEEP_CYCLES PATTERN_ENTRIES  // one entry a cycle
#define CORR_WAYS 2
#define CORR_ROWS (CORR_ENTRIES / CORR_WAYS)  // entries of each way
#define CORR_SWEEP_CYCLES CORR_ROWS           // one row of each way a cycle

_Static_assert((1 << STRIDE_SET_BITS) == STRIDE_SETS && STRIDE_SETS <= 32, "stride sets");
_Static_assert((1 << STRIDE_WAY_BITS) == STRIDE_WAYS && STRIDE_WAYS >= 2 && STRIDE_WAYS <= 8, "stride ways");
_Static_assert(POLLUTION_BITS >= 64 && (POLLUTION_BITS & (POLLUTION_BITS - 1)) == 0 && POLLUTION_BITS <= 4096,
               "pollution bits");
_Static_assert((PATTERN_ENTRIES & (PATTERN_ENTRIES - 1)) == 0 && PATTERN_ENTRIES >= 32 && PATTERN_ENTRIES <= 2048,
               "pattern entries");
_Static_assert((CORR_ENTRIES & (CORR_ENTRIES - 1)) == 0 && CORR_ENTRIES >= 4 && CORR_ENTRIES <= 4096,
               "correlation entries");
_Static_assert(INTAKE_DEPTH <= 8 && RECENT_ISSUES <= 64 && INFLIGHT_ENTRIES <= 48, "above the port widths");

// FIXED SIZES
#define LINE_MASK ((1ull << 46) - 1)
#define ADDR24_MASK 0xFFFFFFu
#define EPOCH_COUNT_MAX 0xFFFFFFu
#define TICK_CYCLES 16
#define GENERATION_ACCESS 16
#define LEVEL0_RUN_MAX 64  // Z saturates here
#define BACKOFF_MAX 5      // F
#define MAX_BURST 8
#define LINE_BUCKETS 65536
#define FREED_RING 16
#define INTAKE_SLOTS 16
#define INTAKE_PUSH_CYCLES 3  // pushed at the end of p + 3
#define CONF_MAX 3
#define REGION_LINES 32
#define SPATIAL_CONF 2
#define CORR_CONF 1
#define SPATIAL_APPLY_CYCLES 2  // applied in c + 2
#define SPATIAL_SAMPLE_CYCLES 5 // level-0 counter moves in c + 5
#define SPATIAL_DUE_CYCLES 6    // candidates due at the end of c + 6
#define SPATIAL_DUE_SLOTS 8
#define SPATIAL_LEFT_SLOTS 4    // accesses of c - 1 and c - 2 not yet applied
#define CORR_DUE_NEAR_CYCLES 3  // candidates due at the end of c + 3 at distance 1
#define CORR_DUE_FAR_CYCLES 4   // and of c + 4 at larger distances
#define CORR_DUE_SLOTS 8
#define COUNTER_LAG_CYCLES 4   // an event reaches its counter within this many cycles
#define EPOCH_READ_CYCLES 8    // LEVELS and epoch reads this soon after a boundary may be old
#define DISABLE_PIPE_CYCLES 8  // candidates of accesses this soon before a disable may be lost

// MODEL CHOICES
// Readings of open points and timing bounds, one switch each
#define MISS_TESTS_BEFORE_FILTER 1   // filtered misses also test the pollution filter
#define ABSENT_BIT_WRITE_ERROR 0     // 1 makes a set enable bit of an absent engine an error
#define CHECK_WINDOW_CYCLES 48       // latest candidate check after its access
#define CANDIDATE_MARGIN_CYCLES 128  // added to two queue age limits
#define FREE_SLACK_CYCLES 4          // fill done this close before a check is ambiguous
#define FLUSH_PIPE_CYCLES 8          // accesses this close before a flush may survive it
#define CAP_SLACK_CYCLES 3           // cap values this many cycles back still count
#define LOAD_SLACK_CYCLES 4          // output register load before the handshake, exact mode
#define TIMEOUT_SLACK_CYCLES 8       // timeout detection and free latency
#define QUIET_CYCLES 32              // STATUS is checked after this many idle cycles
#define QUEUE_SHARE_CYCLES 32        // later check for each further engine present
#define CHECK_CYCLES (CHECK_WINDOW_CYCLES + QUEUE_SHARE_CYCLES * (ENGINE_COUNT - 1u))

// Stream engine readings
#define STREAM_REGION_AT_POP 1          // region mode taken with the other settings at the pop
#define STREAM_POP_CHECKS_ENABLE 1      // an access popped while the engine is disabled is discarded
#define STREAM_ALLOC_CLEARS_ACTIVE 1    // a reallocated tracker starts inactive
#define STREAM_ACTIVE_STICKY 1          // 0 clears active when conf falls below a raised C

// Spatial engine readings
// A pattern write drop is counted in the apply cycle with its leave as the
// event cycle, so a counter read in the two cycles after the leave returns
// the count without it. A trigger whose access left before a disable still
// moves the level-0 counter in c + 5.
// The prior pattern is stored with the allocation's read, which the model
// makes in the apply cycle. No generation can end before its read returns,
// because a new entry is the most recently used of 64 and two accesses a
// cycle cannot age it to the LRU.

// Correlation engine readings
#define CORR_SLOTS_FROM_DISTANCE 1  // 0 gives an access without a training write one slot
#define CORR_LOST_MOVES_SAMPLE 1    // candidates lost to a disable still move the level-0 counter

// Restart reading
// A CTRL write that changes the mode of a disabled engine also restarts its
// counts. The restart clears the running counts only, and the epoch registers
// keep the last judgement's counts until the next epoch end.

// LLC sampling reading
// A load advances the counter of the engine in its source field, also for a
// line that two engines proposed. A flush leaves every engine's counter at 0
// or 1, because a load at the flush edge may count.

// Table sweep reading
#define SWEEP_STATUS_SLACK_CYCLES 2  // STATUS bit 8 is not checked this close to a sweep edge

// Disable reading
// A disable empties the burst FIFO without counting, so a candidate of an
// access older than 8 cycles can be lost as well when it still waits there.
// Candidates that an access which left before the disable makes after it, in
// its due cycle, may issue or not.
#define DISABLE_FREES_ALL_CANDIDATES 1  // 0 frees only those of the last 8 cycles' accesses

// ENGINE COUNTER SLOTS
enum { ENG_ISSUED, ENG_USEFUL, ENG_LATE, ENG_USELESS, ENG_INTAKE_DROP, ENG_SLOTS };

// EPOCH REGISTER SLOTS
enum { EP_ISSUED, EP_USEFUL, EP_LATE, EP_USELESS, EP_SLOTS };

// PREDICTION STATES
enum { PRED_FIRM, PRED_OPTIONAL, PRED_CONDITIONAL, PRED_FLUSHED, PRED_DEAD };

typedef struct {
  int valid;
  uint32_t tag;
  uint32_t last;
  int32_t stride;
  int conf;
  int ahead;
} stride_entry_t;

typedef struct {
  int valid;
  int shift;        // region size, 12 or 21
  uint64_t region;  // line >> (shift - 6)
  uint64_t last;
  uint64_t head;
  int direction;
  int conf;
  int active;
  uint64_t used;
} tracker_t;

typedef struct {
  uint64_t line;
  uint64_t presented;  // port cycle
  uint32_t hash;       // PC hash
  uint8_t large_page;
  uint8_t region_2m;  // region mode when the access was presented
  uint8_t level;
  uint8_t covered;  // footprint update only
} intake_t;

// Accesses wait in the front end until the push at the end of p + 3
typedef struct {
  intake_t staged[INTAKE_SLOTS];
  int staged_head;
  int staged_count;
  intake_t slot[INTAKE_SLOTS];
  int head;
  int count;
  uint64_t next_leave;
} intake_fifo_t;

typedef struct {
  int valid;
  uint64_t region;  // line >> 5
  uint32_t hash;
  int trigger;
  uint32_t footprint;
  int has_prior;  // the allocation's read was valid with a matching tag
  uint32_t prior;
  uint64_t used;
} generation_t;

typedef struct {
  int valid;
  int confirmed;
  uint32_t tag;
  uint32_t pattern;
} pattern_t;

typedef struct {
  uint32_t index;
  pattern_t entry;
} pattern_write_t;

// Spatial access between its leave and apply cycles, with the settings of its leave
typedef struct {
  intake_t access;
  uint64_t leave;
  uint32_t row;
  int fill;
  int sampled;  // adaptive at level 0
  uint32_t shift;
} spatial_left_t;

// Spatial trigger waiting for its sample and due cycles
typedef struct {
  uint64_t leave;
  uint64_t line[REGION_LINES];
  int count;
  int fill;
  int sampled;
  uint32_t shift;
  int suppressed;
} spatial_due_t;

// Correlation prediction waiting for its due cycle
typedef struct {
  uint64_t due;
  uint64_t line[2];
  int count;
  int fill;
  int sampled;
  uint32_t shift;
} corr_due_t;

typedef struct {
  int valid;
  uint32_t tag;  // tag of its own way
  uint64_t succ0;
  uint64_t succ1;
  int succ1_valid;
  uint32_t stamp;  // training count of its last write
} successor_t;

typedef struct {
  uint64_t line;
  uint64_t cycle;
  uint64_t chain;  // seq + 1 of the next older candidate in the bucket
  uint8_t source;
  uint8_t conf;
  uint8_t fill;
  uint8_t consumed;
  uint8_t explained;
} candidate_t;

typedef struct {
  uint64_t line;
  uint64_t cycle;
  uint8_t state;
  uint8_t engine;  // sequence the prediction belongs to
  uint8_t alternatives;
  uint8_t source[4];
  uint8_t conf[4];
  uint8_t fill[4];
} prediction_t;

typedef struct {
  uint64_t line;
  uint64_t taken;
  uint64_t load_low;
} inflight_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
} countset_t;

typedef struct {
  int ready;
  uint64_t cycle;
  int exact;
  char error[256];
  uint64_t last_event;

  // SETTINGS
  uint32_t ctrl;
  uint32_t issue;
  uint32_t age;
  uint32_t epoch_length;
  uint32_t fbthr;
  uint32_t fbctl;
  uint32_t meshceil;
  uint32_t stride_cfg;
  uint32_t stream_cfg;
  uint32_t row_static[APF_NUM_ENGINES];
  uint32_t row_level[APF_NUM_ENGINES][APF_NUM_LEVELS];
  uint32_t age_limit_peak;
  uint32_t timeout_floor;
  uint32_t timeout_peak;
  uint32_t llc_shift_old;
  uint64_t llc_shift_changed;
  uint32_t cap_history[CAP_SLACK_CYCLES + 1];
  uint32_t cap_peak;

  // COUNTERS
  uint32_t engine_counter[APF_NUM_ENGINES][ENG_SLOTS];
  uint32_t demand;
  uint32_t filtered;
  uint32_t pollution_hits;
  uint32_t spurious;
  uint32_t epochs;
  uint32_t pattern_drops;
  int counters_cleared;
  int counters_uncertain;  // events met a clear inside the counter lag
  uint64_t clear_cycle;
  uint64_t last_counted;

  // FRONT END
  uint64_t recent_line[RECENT_LINES];
  int recent_valid[RECENT_LINES];
  int recent_next;

  // STRIDE ENGINE
  stride_entry_t table[STRIDE_SETS][STRIDE_WAYS];
  uint8_t plru[STRIDE_SETS];
  uint32_t sample_counter[APF_NUM_ENGINES];

  // INTAKE FIFOS, INDEXED BY ENGINE
  intake_fifo_t intake[APF_NUM_ENGINES];

  // STREAM ENGINE
  tracker_t tracker[STREAM_TRACKERS];
  uint64_t tracker_clock;

  // SPATIAL ENGINE
  generation_t generation[SPATIAL_ENTRIES];
  uint64_t generation_clock;
  pattern_t pattern[PATTERN_ENTRIES];
  pattern_write_t pattern_buffer[PATTERN_BUFFER + 1];
  int pattern_buffered;
  int pattern_read_pending;  // an allocation of the last cycle reads the port now
  spatial_left_t spatial_left[SPATIAL_LEFT_SLOTS];
  int spatial_left_count;
  spatial_due_t spatial_due[SPATIAL_DUE_SLOTS];
  int spatial_due_head;
  int spatial_due_count;

  // CORRELATION ENGINE
  successor_t successor[CORR_WAYS][CORR_ROWS];
  uint32_t corr_count;  // T, training writes modulo 256
  uint64_t corr_history[CORR_HISTORY];
  int corr_history_count;
  corr_due_t corr_due[CORR_DUE_SLOTS];
  int corr_due_head;
  int corr_due_count;

  // TABLE SWEEP
  uint64_t sweep_start;
  uint64_t sweep_end[APF_NUM_ENGINES];
  int table_flush_pending;
  uint64_t table_flush_cycle;

  // EPOCHS AND LEVELS
  uint32_t epoch_accesses;
  int first_epoch;
  int boundary;
  int boundary_seen;
  uint64_t last_boundary;
  uint32_t issued[APF_NUM_ENGINES];
  uint32_t useful[APF_NUM_ENGINES];
  uint32_t late[APF_NUM_ENGINES];
  uint32_t useless[APF_NUM_ENGINES];
  uint32_t misses;
  uint32_t pollution;
  uint32_t next_misses;
  uint32_t next_pollution;
  int mesh_max;
  int level[APF_NUM_ENGINES];
  int level_active[APF_NUM_ENGINES];
  uint32_t level0_run[APF_NUM_ENGINES];  // Z
  uint32_t backoff[APF_NUM_ENGINES];     // F
  int held[APF_NUM_ENGINES];             // H, after a fall
  int climb_pending[APF_NUM_ENGINES];    // R, a climb from level 0 not yet judged
  uint32_t epoch_engine[APF_NUM_ENGINES][EP_SLOTS];  // last completed epoch
  uint32_t epoch_misses;
  uint32_t epoch_pollution;
  uint32_t epoch_mesh;

  // POLLUTION FILTER
  uint64_t pollution_bits[POLLUTION_WORDS];
  uint32_t inserts;

  // CANDIDATES
  candidate_t *candidates;
  uint64_t candidate_capacity;
  uint64_t candidate_head;
  uint64_t candidate_resolve;
  uint64_t candidate_open;
  uint64_t candidate_tail;
  uint64_t candidate_bucket[LINE_BUCKETS];
  uint64_t unexplained;

  // PREDICTED SEQUENCE
  prediction_t *predictions;
  uint64_t prediction_capacity;
  uint64_t prediction_head;
  uint64_t prediction_tail;
  uint16_t prediction_bucket[LINE_BUCKETS];
  uint64_t prediction_live;
  uint64_t prediction_firm;
  uint64_t prediction_conditional;

  // RECENT ISSUES
  uint64_t history[RECENT_ISSUES];
  int history_count;
  int history_next;
  uint8_t history_bucket[LINE_BUCKETS];

  // IN FLIGHT
  inflight_t *inflight;
  int inflight_count;
  int inflight_capacity;
  uint16_t inflight_bucket[LINE_BUCKETS];
  uint64_t freed_line[FREED_RING];
  uint64_t freed_cycle[FREED_RING];
  int freed_valid[FREED_RING];
  int freed_next;

  // ISSUE ORDER
  uint64_t last_issue;
  countset_t llc_counts[APF_NUM_ENGINES];  // possible values of each engine's LLC-load counter
  uint64_t flush_cycle;
  int flushed;
  int flush_survivor;

  // DISABLES
  int disabled_once[APF_NUM_ENGINES];
  uint64_t disable_cycle[APF_NUM_ENGINES];

  // TIMEOUT STATUS
  int timeout_possible;
  int timeout_certain;
  uint64_t timeout_clear_cycle;
} model_t;

extern model_t m;

// SHARED HELPERS
uint32_t line_bucket(uint64_t line);
void model_fail(const char *format, ...) __attribute__((format(printf, 1, 2)));
void counter_add(uint32_t *counter);
void counter_add_at(uint32_t *counter, uint64_t event_cycle);
void epoch_add(uint32_t *count);
int engine_enabled(int engine);
int engine_adaptive(int engine);
uint32_t engine_row(int engine, int level);
int level0_suppressed(int engine, int level);
int level0_sampled(int engine, int level);
int level0_step(int engine, uint32_t shift);
int candidate_fill(uint32_t row, int conf);
uint32_t setting_cap(void);
uint32_t setting_llc_shift(void);
uint32_t setting_age_limit(void);
uint32_t setting_timeout(void);

// ISSUE SIDE
void issue_reset(void);
void issue_reset_predictions(void);
void issue_flush(void);
void issue_disable(int engine);
void issue_end_cycle(void);
void candidate_add(uint64_t line, int source, int conf, int fill);
void prediction_add(uint64_t line, int source, int conf, int fill);
void fill_done(uint64_t line);
int status_read(uint32_t *data);

// INTAKE FIFOS AND TABLE SWEEP
uint32_t pc_hash(uint64_t pc);
void intake_stage(int engine, uint64_t line, uint32_t hash, int large_page, int covered);
void intake_push(void);
int intake_ready(int engine);
intake_t intake_pop(int engine);
const intake_t *intake_peek(int engine);
void intake_drop(int engine);
int sweep_running(int engine);
void tables_reset(void);
void tables_flush_request(void);
void tables_cycle(void);

// ENGINES
void stream_pop(void);
void spatial_cycle(void);
void spatial_clear(void);
void corr_pop(void);
void corr_clear(void);

// SUCCESSOR TABLE
// Full-size index (11 bits) and tag (21 bits) of each way, the row that a
// build of CORR_ROWS entries a way takes (the low index bits), the way that
// holds a line (way 0 first, -1 for none) and its entry
uint32_t corr_index0(uint64_t line);
uint32_t corr_index1(uint64_t line);
uint32_t corr_tag0(uint64_t line);
uint32_t corr_tag1(uint64_t line);
uint32_t corr_row0(uint64_t line);
uint32_t corr_row1(uint64_t line);
uint32_t corr_index_of(int way, uint64_t line);
uint32_t corr_tag_of(int way, uint64_t line);
uint32_t corr_row_of(int way, uint64_t line);
int corr_find(uint64_t line);
const successor_t *corr_entry(uint64_t line);

// The way-1 index, row and tag under their earlier names
uint32_t corr_index(uint64_t line);
uint32_t corr_set(uint64_t line);
uint32_t corr_tag(uint64_t line);

// One access applied to the table alone: predict, then train at distance
// D from the history. Returns the candidates (succ1 only at degree 2 and
// above) and whether a training write was made.
int corr_apply(uint64_t line, int distance, int degree, uint64_t candidates[2], int *count);

#endif
