// REGISTERS
localparam int unsigned EngSweepBit = 8;  // STATUS, table sweep running
localparam int unsigned EngPatternDropCounter = 'h31C;
localparam int CorrWays = 2;
localparam int CorrRows = DefaultCfg.CorrEntries / CorrWays;  // entries of each way
localparam int SpatialSweepCycles = DefaultCfg.PatternEntries;  // one entry a cycle
localparam int CorrSweepCycles = CorrRows;  // one row of each way a cycle
localparam int TableSweepCycles = SpatialSweepCycles > CorrSweepCycles ? SpatialSweepCycles :
    CorrSweepCycles;
localparam int CorrHistoryDepth = DefaultCfg.CorrHistory;
localparam int RecentIssueDepth = DefaultCfg.RecentEntries;
localparam int RecentLineDepth = DefaultCfg.FilterEntries;

// PORT MONITOR
// Sampled at the falling edge, so a record carries the rising edge that ends its cycle.
typedef struct {
  logic [LineW-1:0] line;
  engine_e          source;
  logic [ConfW-1:0] conf;
  fill_e            fill;
  longint           cycle;
} eng_issue_t;

typedef struct {
  logic [LineW-1:0] line;
  logic [PcW-1:0]   pc;
  access_e          kind;
  int               lane;
  longint           cycle;
  int               corr_distance;  // settings the test had written when the access was seen
  int               corr_degree;
  bit               corr_on;
} eng_access_t;

bit          eng_record = 1;  // keep the access and issue records
eng_issue_t  eng_issues                                           [         $];
eng_access_t eng_accesses                                         [         $];
longint      eng_issued_by                                        [NumEngines];
longint      eng_lane_count;
int          eng_corr_distance = 16;
int          eng_corr_degree = 4;
bit          eng_corr_on = 1;

always @(negedge clk) begin
  if (rst_ni && l2 != null && checks_armed && eng_record) begin
    if (issue_valid && issue_ready) begin
      eng_issues.push_back('{line: issue.line, source: issue.source, conf: issue.conf,
                           fill: issue.fill, cycle: cycle + 1});
      eng_issued_by[issue.source]++;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (train[lane].valid) begin
        eng_lane_count++;
        eng_accesses.push_back('{line: train[lane].addr[PaW-1:LineOffW], pc: train[lane].pc,
                               kind: train[lane].kind, lane: lane, cycle: cycle + 1,
                               corr_distance: eng_corr_distance, corr_degree: eng_corr_degree,
                               corr_on: eng_corr_on});
      end
    end
  end
end

// SETUP
// Every other engine is switched off, so that each request comes from the engine under test.
task automatic engine_alone(input int engine, input bit adaptive = 1);
  int unsigned value = (CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(engine);
  if (adaptive) value |= ctrl_adaptive(engine);
  else value &= ~ctrl_adaptive(engine);
  reg_write(RegCtrl, value);
endtask

// Polls STATUS until the table sweep has ended, and returns the edge of the first clear read.
task automatic eng_wait_sweep(input string where, output longint clear_cycle,
                              input longint timeout = 6000);
  logic [31:0] value;
  longint start = cycle;
  do begin
    read_status(value);
    if (cycle - start > timeout)
      test_fail($sformatf("%s: STATUS bit 8 still set after %0d cycles", where, timeout));
  end while (value[EngSweepBit]);
  clear_cycle = cycle;
endtask

task automatic eng_sweep_done();
  longint unused;
  eng_wait_sweep("start", unused);
endtask

// Lines issued by one engine from issue record first on
function automatic void eng_lines_from(input int first, input engine_e source,
                                       output logic [LineW-1:0] lines[$]);
  lines.delete();
  for (int i = first; i < eng_issues.size(); i++)
  if (eng_issues[i].source == source) lines.push_back(eng_issues[i].line);
endfunction

function automatic string eng_lines_text(input logic [LineW-1:0] lines[$]);
  string text = "";
  foreach (lines[i]) text = {text, $sformatf(" %h", lines[i])};
  return lines.size() == 0 ? " none" : text;
endfunction

// Fails on the first difference between two line sequences
function automatic void eng_compare_lines(input string where, input logic [LineW-1:0] seen[$],
                                          input logic [LineW-1:0] expected[$]);
  if (seen.size() != expected.size() || seen != expected) begin
    $display("%s expected:%s", where, eng_lines_text(expected));
    $display("%s issued:  %s", where, eng_lines_text(seen));
    test_fail($sformatf(
              "%s: %0d lines issued, %0d expected, or a different order",
              where,
              seen.size(),
              expected.size()
              ));
  end
endfunction

// SPATIAL REFERENCE
// Offsets of a pattern that a trigger at offset t proposes, nearest first, higher offset first
// on equal distance, within the distance and at most 4 x degree of them.
function automatic void spatial_expected(input logic [RegionLines-1:0] pattern, input int t,
                                         input int distance, input int degree,
                                         output int offsets[$]);
  offsets.delete();
  for (int d = 1; d < RegionLines && d <= distance; d++) begin
    if (t + d < RegionLines && pattern[t+d] && offsets.size() < 4 * degree)
      offsets.push_back(t + d);
    if (t - d >= 0 && pattern[t-d] && offsets.size() < 4 * degree) offsets.push_back(t - d);
  end
endfunction

// The pattern a trigger replays after two generations of it with footprints first and second.
// The second is stored confirmed when the two share a line besides the trigger.
function automatic logic [RegionLines-1:0] spatial_confirmed(
    input logic [RegionLines-1:0] first, input logic [RegionLines-1:0] second, input int t);
  logic [RegionLines-1:0] trigger_bit = RegionLines'(1) << t;
  return (first & second & ~trigger_bit) != '0 ? second : '0;
endfunction

function automatic logic [LineW-1:0] spatial_line(input logic [LineW-1:0] region_first,
                                                  input int region, input int offset);
  return region_first + LineW'(region) * RegionLines + LineW'(offset);
endfunction

// One generation: the trigger at offset t, then the other offsets of the footprint in a
// shuffled order, gap empty cycles after each access.
task automatic spatial_learn(input logic [PcW-1:0] pc, input logic [LineW-1:0] region_line,
                             input int t, input logic [RegionLines-1:0] footprint,
                             input int gap = 2);
  int offsets[$];
  for (int o = 0; o < RegionLines; o++) if (footprint[o] && o != t) offsets.push_back(o);
  for (int i = offsets.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    int swap = offsets[i];
    offsets[i] = offsets[j];
    offsets[j] = swap;
  end
  direct_access(pc, {region_line + LineW'(t), 6'h0}, 1);
  direct_gap(gap);
  foreach (offsets[i]) begin
    direct_access(pc, {region_line + LineW'(offsets[i]), 6'h0}, 1);
    direct_gap(gap);
  end
endtask

// Count allocations of fresh regions at offset 0, which end the oldest generations.
task automatic spatial_fill(input logic [PcW-1:0] pc, input logic [LineW-1:0] first_region,
                            input int count, input int gap = 2);
  for (int i = 0; i < count; i++) begin
    direct_access(pc, {first_region + LineW'(i) * RegionLines, 6'h0}, 1);
    if (gap > 0) direct_gap(gap - 1);
  end
endtask

// One trigger on a fresh region, then the spatial requests after it against the reference.
task automatic spatial_replay(
    input string where, input logic [PcW-1:0] pc, input logic [LineW-1:0] region_line, input int t,
    input logic [RegionLines-1:0] pattern, input int distance, input int degree);
  int offsets[$];
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen[$];
  int first = eng_issues.size();

  spatial_expected(pattern, t, distance, degree, offsets);
  foreach (offsets[i]) expected.push_back(region_line + LineW'(offsets[i]));
  direct_access(pc, {region_line + LineW'(t), 6'h0}, 1);
  wait_idle();
  eng_lines_from(first, EngSpatial, seen);
  eng_compare_lines(where, seen, expected);
  for (int i = first; i < eng_issues.size(); i++)
    if (eng_issues[i].source == EngSpatial && eng_issues[i].conf != SpatialConf)
      test_fail($sformatf("%s: spatial request with confidence %0d", where, eng_issues[i].conf));
  $display("%s: %0d lines in order", where, seen.size());
endtask

// CORRELATION REFERENCE
// The skewed successor table and history of the specification, fed with the accesses the
// engine takes. Entries are kept by way and index.
localparam logic [31:0] CorrMultiplier = 32'h3BFB_A091;
localparam logic [31:0] CorrInverse = 32'h621C_2071;  // CorrMultiplier * CorrInverse = 1

typedef struct {
  bit               valid;
  logic [20:0]      tag;
  logic [LineW-1:0] succ0;
  bit               succ1_valid;
  logic [LineW-1:0] succ1;
  logic [7:0]       stamp;
} corr_entry_t;

corr_entry_t             corr_table   [int];  // by corr_key
logic        [      7:0] corr_count;  // training writes modulo 256
logic        [LineW-1:0] corr_history [$];  // newest first
logic        [LineW-1:0] corr_recent  [$];  // recent-issue filter, oldest first

function automatic logic [31:0] corr_product(input logic [LineW-1:0] line);
  return line[31:0] * CorrMultiplier;
endfunction

function automatic int corr_index0(input logic [LineW-1:0] line);
  logic [10:0] index = line[10:0] ^ line[15:5] ^ line[21:11] ^ {1'b0, line[31:22]};
  return int'(index);
endfunction

function automatic logic [20:0] corr_tag0(input logic [LineW-1:0] line);
  return line[31:11];
endfunction

function automatic int corr_index1(input logic [LineW-1:0] line);
  logic [31:0] product = corr_product(line);
  return int'(product[31:21]);
endfunction

function automatic logic [20:0] corr_tag1(input logic [LineW-1:0] line);
  logic [31:0] product = corr_product(line);
  return product[20:0];
endfunction

// A reduced table keeps the low bits of each index and the full tags
function automatic int corr_row_of(input int way, input logic [LineW-1:0] line);
  return (way == 0 ? corr_index0(line) : corr_index1(line)) % CorrRows;
endfunction

function automatic logic [20:0] corr_tag_of(input int way, input logic [LineW-1:0] line);
  return way == 0 ? corr_tag0(line) : corr_tag1(line);
endfunction

// The entry a line can take in one way
function automatic int corr_key(input int way, input logic [LineW-1:0] line);
  return way * CorrRows + corr_row_of(way, line);
endfunction

// The entry of a line in one way, invalid when the way has never been written there
function automatic corr_entry_t corr_held(input int way, input logic [LineW-1:0] line);
  int key = corr_key(way, line);
  return corr_table.exists(key) ? corr_table[key] : '{default: '0};
endfunction

// The way that holds the line, way 0 first, or -1
function automatic int corr_find(input logic [LineW-1:0] line);
  for (int way = 0; way < CorrWays; way++) begin
    corr_entry_t entry = corr_held(way, line);
    if (entry.valid && entry.tag == corr_tag_of(way, line)) return way;
  end
  return -1;
endfunction

// An invalid entry, way 0 first, else the one trained longer ago, way 1 on a tie
function automatic int corr_victim(input logic [LineW-1:0] line);
  corr_entry_t first = corr_held(0, line);
  corr_entry_t second = corr_held(1, line);
  logic [7:0] age0 = corr_count - first.stamp;
  logic [7:0] age1 = corr_count - second.stamp;
  if (!first.valid) return 0;
  if (!second.valid) return 1;
  return age0 > age1 ? 0 : 1;
endfunction

// Another line with the same way-1 entry, whose product differs in the tag bits of flip
function automatic logic [LineW-1:0] corr_conflict(input logic [LineW-1:0] line,
                                                   input logic [20:0] flip);
  logic [31:0] product = corr_product(line) ^ 32'(flip);
  logic [31:0] low = product * CorrInverse;
  return {line[LineW-1:32], low};
endfunction

// The lines that share both entries of a line, taken in the order of the way-1 tag flips.
// Returns the skip-th of them whose L2 set differs from the line's, or the line itself.
function automatic logic [LineW-1:0] corr_alias(input logic [LineW-1:0] line, input int skip);
  for (int flip = 1; flip < 1 << 21; flip++) begin
    logic [LineW-1:0] alias_line = corr_conflict(line, 21'(flip));
    if (corr_row_of(0, alias_line) != corr_row_of(0, line) || alias_line[10:0] == line[10:0])
      continue;
    if (skip == 0) return alias_line;
    skip--;
  end
  return line;
endfunction

// Takes both entries of a line when neither is taken yet, and tells whether it did
function automatic bit corr_take_entries(input logic [LineW-1:0] line, ref bit taken[int]);
  for (int way = 0; way < CorrWays; way++) if (taken.exists(corr_key(way, line))) return 0;
  for (int way = 0; way < CorrWays; way++) taken[corr_key(way, line)] = 1;
  return 1;
endfunction

// Entries of each way that a set of lines can take, for the figures
function automatic string corr_entries_text(input logic [LineW-1:0] lines[$]);
  bit way0[int];
  bit way1[int];
  foreach (lines[i]) begin
    way0[corr_row_of(0, lines[i])] = 1;
    way1[corr_row_of(1, lines[i])] = 1;
  end
  return $sformatf("%0d way-0 and %0d way-1 entries", way0.size(), way1.size());
endfunction

// Random lines of the L2 set of set_line. No two of them, and none of them and pad_line, share
// an entry of either way, so each line keeps the entry it takes.
task automatic corr_spread_lines(input logic [LineW-1:0] set_line, input logic [LineW-1:0] pad_line,
                                 input int count, output logic [LineW-1:0] lines[$]);
  bit taken[int];
  void'(corr_take_entries(pad_line, taken));
  lines.delete();
  while (lines.size() < count) begin
    logic [LineW-1:0] line = LineW'((longint'(rng.range(
        1, (1 << 17) - 1
    )) << 11)) | (set_line & LineW'(11'h7FF));
    if (corr_take_entries(line, taken)) lines.push_back(line);
  end
endtask

function automatic void corr_ref_clear();
  corr_table.delete();
  corr_count = '0;
  corr_history.delete();
  corr_recent.delete();
endfunction

function automatic void corr_ref_apply(input logic [LineW-1:0] line, input int distance,
                                       input int degree, output logic [LineW-1:0] cands[$]);
  corr_entry_t entry;
  int          way = corr_find(line);

  // predict
  cands.delete();
  if (way >= 0) begin
    entry = corr_table[corr_key(way, line)];
    cands.push_back(entry.succ0);
    if (degree >= 2 && entry.succ1_valid && entry.succ1 != entry.succ0)
      cands.push_back(entry.succ1);
  end

  // train
  if (corr_history.size() >= distance) begin
    logic [LineW-1:0] previous = corr_history[distance-1];
    way = corr_find(previous);
    if (way >= 0) begin
      entry = corr_table[corr_key(way, previous)];
      if (entry.succ0 != line) begin
        entry.succ1 = entry.succ0;
        entry.succ1_valid = 1;
        entry.succ0 = line;
      end
    end else begin
      way = corr_victim(previous);
      entry = '{valid: 1, tag: corr_tag_of(way, previous), succ0: line, succ1_valid: 0, succ1: '0,
                stamp: '0};
    end
    entry.stamp = corr_count;
    corr_count++;
    corr_table[corr_key(way, previous)] = entry;
  end
  corr_history.push_front(line);
  if (corr_history.size() > CorrHistoryDepth) void'(corr_history.pop_back());
endfunction

// Replays the recorded accesses through the recent-line filter and the reference engine and
// returns the lines it expects at the issue port. A candidate whose line was loaded among the
// last 64 requests is dropped, which also covers every line still in flight while the test
// keeps its accesses apart.
function automatic void corr_ref_replay(input int first_access,
                                        output logic [LineW-1:0] expected[$]);
  logic [LineW-1:0] filter[$];
  logic [LineW-1:0] cands[$];
  longint last_cycle = -1;
  logic [LineW-1:0] lane0_line;

  expected.delete();
  corr_ref_clear();
  for (int i = first_access; i < eng_accesses.size(); i++) begin
    eng_access_t access = eng_accesses[i];
    bit repeat_line = 0;
    foreach (filter[k]) if (filter[k] == access.line) repeat_line = 1;
    if (access.lane == 1 && last_cycle == access.cycle && lane0_line == access.line)
      repeat_line = 1;
    if (access.lane == 0) lane0_line = access.line;
    last_cycle = access.cycle;
    if (repeat_line) continue;
    filter.push_back(access.line);
    if (filter.size() > RecentLineDepth) void'(filter.pop_front());
    if (!access.corr_on || access.kind == AccHit || access.kind == AccRsvd) continue;

    corr_ref_apply(access.line, access.corr_distance, access.corr_degree, cands);
    foreach (cands[c]) begin
      bit recent = 0;
      foreach (corr_recent[k]) if (corr_recent[k] == cands[c]) recent = 1;
      if (recent) continue;
      expected.push_back(cands[c]);
      corr_recent.push_back(cands[c]);
      if (corr_recent.size() > RecentIssueDepth) void'(corr_recent.pop_front());
    end
  end
endfunction

// Lines of one L2 set, 128 KiB apart, in a shuffled order
task automatic corr_chain(input logic [LineW-1:0] first, input int count,
                          output logic [LineW-1:0] lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) lines.push_back(first + LineW'(i) * 46'h800);
  for (int i = count - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    logic [LineW-1:0] swap = lines[i];
    lines[i] = lines[j];
    lines[j] = swap;
  end
endtask

// One pass over the chain, gap empty cycles after each access. The gap keeps every candidate
// of an access out of the port before the next access is presented.
task automatic corr_walk(input logic [LineW-1:0] lines[$], input int gap = 24,
                         input logic [PcW-1:0] pc = 64'h0000_0000_8004_0000);
  foreach (lines[i]) begin
    direct_access(pc, {lines[i], 6'h0}, 1);
    direct_gap(gap);
  end
endtask

task automatic corr_static_row(input int distance, input int degree);
  reg_write(reg_eng_static(EngCorr), row(distance, degree, 1));
  eng_corr_distance = distance;
  eng_corr_degree   = degree;
endtask

// Compares the correlation requests from issue record first_issue on with the reference fed
// from access record first_access on.
task automatic corr_check(input string where, input int first_access, input int first_issue);
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen[$];
  corr_ref_replay(first_access, expected);
  eng_lines_from(first_issue, EngCorr, seen);
  eng_compare_lines(where, seen, expected);
  for (int i = first_issue; i < eng_issues.size(); i++)
    if (eng_issues[i].source == EngCorr && eng_issues[i].conf != CorrConf)
      test_fail($sformatf("%s: correlation request with confidence %0d", where, eng_issues[i].conf
                ));
  $display("%s: %0d correlation requests as expected", where, seen.size());
endtask

// LEVELS
function automatic int eng_level_field(input logic [31:0] value, input int engine);
  return int'((value >> (4 * engine)) & 7);
endfunction

// Reads LEVELS clear of a boundary and checks one engine's field against the model and the
// expected level.
task automatic eng_check_level(input string where, input int engine, input int expected);
  logic [31:0] value;
  wait_cycles(20);
  reg_read(RegLevels, value);
  if (eng_level_field(value, engine) != apf_model_level(engine))
    test_fail($sformatf(
              "%s: LEVELS 0x%04h, model level %0d", where, value[15:0], apf_model_level(engine)));
  if (eng_level_field(value, engine) != expected)
    test_fail($sformatf(
              "%s: engine %0d at level %0d, expected %0d",
              where,
              engine,
              eng_level_field(
                  value, engine
              ),
              expected
              ));
endtask

// Pads the epoch with repeats of one line, which the recent-line filter keeps from the engines,
// until the port has carried the given number of accesses since the test began.
task automatic eng_pad_to(input longint total, input logic [PcW-1:0] pc,
                          input logic [PaW-1:0] addr);
  longint start = cycle;
  wait_idle();
  while (eng_lane_count < total) begin
    longint left = total - eng_lane_count;
    for (longint i = 0; i < left; i++) begin
      direct_access(pc, addr, 1);
      direct_gap(1);
    end
    wait_idle();
    if (cycle - start > 200_000) test_fail("padding did not reach the epoch end");
  end
  if (eng_lane_count != total)
    test_fail($sformatf("%0d accesses at the epoch end, %0d planned", eng_lane_count, total));
endtask

// TABLE SWEEP
localparam logic [PcW-1:0] SweepSpatialPc = 64'h0000_0000_8006_0040;
localparam logic [PcW-1:0] SweepFillerPc = 64'h0000_0000_8006_0404;
localparam logic [PcW-1:0] SweepRandomPc = 64'h0000_0000_8006_0808;

// Spatial and correlation engines on, the others off
function automatic int unsigned sweep_ctrl();
  return (CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(EngSpatial) | ctrl_enable(EngCorr);
endfunction

// Fills both tables and shows that each proposes lines: a full spatial pattern at offset 8,
// learned twice and replayed once, and two passes over a correlation chain. The replayed region
// is then used whole, so the background traffic that ends its generation stores the pattern
// confirmed again and only the sweep can remove it.
task automatic sweep_train(input logic [LineW-1:0] area, output logic [LineW-1:0] chain[$]);
  longint spatial_before = eng_issued_by[EngSpatial];
  longint corr_before = eng_issued_by[EngCorr];
  spatial_learn(SweepSpatialPc, area, 8, '1);
  spatial_fill(SweepFillerPc, area + 46'h1000, 66);
  spatial_learn(SweepSpatialPc, area + RegionLines, 8, '1);
  spatial_fill(SweepFillerPc, area + 46'h4000, 66);
  wait_idle();
  direct_access(SweepSpatialPc, {area + 46'h2000 + 46'd8, 6'h0}, 1);
  wait_idle();
  for (int o = 0; o < RegionLines; o++) begin
    if (o == 8) continue;
    direct_access(SweepSpatialPc, {area + 46'h2000 + LineW'(o), 6'h0}, 1);
    direct_gap(2);
  end
  corr_chain(area + 46'h40_0000 + 46'h7D, 40, chain);
  corr_walk(chain);
  corr_walk(chain);
  wait_idle();
  if (eng_issued_by[EngSpatial] == spatial_before) test_fail("the spatial table proposed nothing");
  if (eng_issued_by[EngCorr] == corr_before) test_fail("the correlation table proposed nothing");
endtask

// Misses on random lines of a 64 GiB area, one every fourth cycle. They never repeat and never
// share a 2 KiB region, so they train both engines but make neither propose a line.
task automatic sweep_background(input logic [LineW-1:0] area, input int count);
  for (int i = 0; i < count; i++) begin
    direct_access(SweepRandomPc, {area + LineW'(rng.next() & 64'h3FFF_FFFF), 6'h0}, 1);
    direct_gap(3);
  end
endtask

// After the sweep the trained PC, offset and chain find nothing in either table.
task automatic sweep_check_empty(input string where, input logic [LineW-1:0] area,
                                 input logic [LineW-1:0] chain[$], input int first_issue);
  logic [LineW-1:0] lines[$];
  direct_access(SweepSpatialPc, {area + 46'h3000 + 46'd8, 6'h0}, 1);
  direct_gap(24);
  corr_walk(chain);
  wait_idle();
  eng_lines_from(first_issue, EngSpatial, lines);
  if (lines.size() != 0)
    test_fail(
        $sformatf(
        "%s: %0d spatial requests from a swept table:%s", where, lines.size(), eng_lines_text(lines)
        ));
  eng_lines_from(first_issue, EngCorr, lines);
  if (lines.size() != 0)
    test_fail($sformatf(
              "%s: %0d correlation requests from a swept table:%s",
              where,
              lines.size(),
              eng_lines_text(
                  lines
              )
              ));
endtask

// Polls STATUS from now until the sweep ends. Bit 8 must be set up to the last cycle of the
// sweep, whose closing edge is last_edge, and clear after it. One cycle either way is allowed
// for the read path.
task automatic sweep_poll(input string where, input longint last_edge);
  longint last_set = -1;
  longint clear_edge;
  logic [31:0] value;
  longint start = cycle;
  forever begin
    read_status(value);
    if (!value[EngSweepBit]) break;
    last_set = cycle;
    if (cycle - start > 10_000) test_fail($sformatf("%s: the sweep never ended", where));
  end
  clear_edge = cycle;
  $display("%s: STATUS bit 8 last read set at edge %0d, first read clear at %0d, sweep ends at %0d",
           where, last_set, clear_edge, last_edge);
  if (last_set < 0) test_fail($sformatf("%s: STATUS bit 8 never read set", where));
  if (last_set > last_edge + 1 || clear_edge < last_edge)
    test_fail($sformatf(
              "%s: STATUS bit 8 read set at edge %0d and clear at %0d, the sweep ends at %0d",
              where,
              last_set,
              clear_edge,
              last_edge
              ));
endtask

// Accesses recorded from first on that leave the intake FIFO inside one of the sweep windows
// (closing edges start .. start + length - 1). With one access every fourth cycle the FIFO
// holds no backlog, so an access presented at edge E leaves at edge E + 4.
function automatic longint sweep_expected_drops(input int first, input longint starts[$],
                                                input int length, input bit misses_only);
  longint count = 0;
  for (int i = first; i < eng_accesses.size(); i++) begin
    bit in_window = 0;
    if (misses_only && eng_accesses[i].kind == AccHit) continue;
    foreach (starts[s])
    if (eng_accesses[i].cycle + 4 >= starts[s] &&
          eng_accesses[i].cycle + 4 <= starts[s] + length - 1)
      in_window = 1;
    if (in_window) count++;
  end
  return count;
endfunction

// The counts are added to the counter values read before the traffic, because training at one
// access every two cycles can fill the correlation engine's intake FIFO.
task automatic sweep_check_drops(input string where, input int first, input longint starts[$],
                                 input longint spatial_before = 0, input longint corr_before = 0);
  logic [31:0] value;
  longint expected;
  expected = spatial_before + sweep_expected_drops(first, starts, SpatialSweepCycles, 0);
  reg_read(cnt_eng(EngSpatial, CntIntakeDrop), value);
  $display("%s: spatial intake drops %0d, expected %0d", where, value, expected);
  if (value != expected || value == 0)
    test_fail($sformatf("%s: spatial intake drops %0d, expected %0d", where, value, expected));
  expected = corr_before + sweep_expected_drops(first, starts, CorrSweepCycles, 1);
  reg_read(cnt_eng(EngCorr, CntIntakeDrop), value);
  $display("%s: correlation intake drops %0d, expected %0d", where, value, expected);
  if (value != expected || value == 0)
    test_fail($sformatf("%s: correlation intake drops %0d, expected %0d", where, value, expected));
endtask

// PERFORMANCE RUNS
// Second-pass figures of a trace that walks the same data twice, from the training port: a
// prefetch hit is a first use or a late merge, and a late merge is one whose line is still in
// a prefetch MSHR.
longint     eng_pass_length;  // accesses of the first pass, 0 for none
longint     eng_pass_seen;
longint     eng_pass_primary;
longint     eng_pass_hits;
longint     eng_pass_late;
apf_l2_mshr eng_pass_mshr                                              [logic [LineW-1:0]];

always @(negedge clk) begin
  if (perf_monitor_on && rst_ni && l2 != null && eng_pass_length > 0) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [LineW-1:0] line;
      if (!train[lane].valid) continue;
      line = train[lane].addr[PaW-1:LineOffW];
      eng_pass_seen++;
      if (eng_pass_seen <= eng_pass_length) continue;
      if (train[lane].kind == AccPfHit) begin
        eng_pass_hits++;
        if (l2.mshrs.exists(line) && l2.mshrs[line].prefetch) eng_pass_late++;
      end
      if (train[lane].kind == AccMiss && l2.mshrs.exists(
              line
          ) && (!eng_pass_mshr.exists(
              line
          ) || eng_pass_mshr[line] != l2.mshrs[line])) begin
        eng_pass_primary++;
        eng_pass_mshr[line] = l2.mshrs[line];
      end
    end
  end
end

typedef struct {
  perf_run_t run;
  longint    pass_primary;
  longint    pass_hits;
  longint    pass_late;
} eng_perf_t;

function automatic string eng_engine_text();
  string names[NumEngines] = '{"stride", "stream", "spatial", "correlation"};
  string text = "";
  for (int engine = 0; engine < NumEngines; engine++)
  text = {
    text,
    $sformatf(
        " %s taken %0d used %0d",
        names[engine],
        l2.source_taken[engine],
        l2.source_first_uses[engine] + l2.source_late_merges[engine]
    )
  };
  return text;
endfunction

// One trace from a fresh L2 and a reset block, in the reset configuration or with the block
// disabled, started once the table sweep has ended.
task automatic eng_perf_trace(input string name, input bit large_page, input bit enabled,
                              input longint pass_length, output eng_perf_t result,
                              input int latency = 60);
  longint start;
  logic [31:0] ctrl;

  perf_fresh(latency);
  eng_pass_length = pass_length;
  eng_pass_seen = 0;
  eng_pass_primary = 0;
  eng_pass_hits = 0;
  eng_pass_late = 0;
  eng_pass_mshr.delete();
  if (!enabled) reg_write(RegCtrl, CtrlReset & ~32'h1);
  reg_read(RegCtrl, ctrl);
  eng_sweep_done();
  start = cycle;
  run_trace(name, large_page);
  wait_traffic_done(40_000_000);
  result.run.cycles = cycle - start;
  wait_idle();

  result.run.trace = name;
  result.run.large_page = large_page;
  result.run.enabled = enabled;
  result.run.accesses = perf_accesses;
  result.run.new_lines = perf_line_seen.size();
  result.run.primary_misses = perf_primary_misses;
  result.run.misses = l2.demand_misses;
  result.run.first_uses = l2.first_uses;
  result.run.late_merges = l2.late_merges;
  result.run.issued = l2.prefetches_accepted;
  result.pass_primary = eng_pass_primary;
  result.pass_hits = eng_pass_hits;
  result.pass_late = eng_pass_late;
  $display(
      "run %s %s CTRL 0x%03h: %0d cycles, %0d accesses, %0d primary misses, %0d first uses, %0d late merges, %0d issued; second pass %0d primary misses, %0d prefetch hits (%0d late)",
      name, enabled ? "enabled" : "disabled", ctrl, result.run.cycles, result.run.accesses,
      result.run.primary_misses, result.run.first_uses, result.run.late_merges, result.run.issued,
      result.pass_primary, result.pass_hits, result.pass_late);
  if (enabled) $display("run %s engines:%s", name, eng_engine_text());
  eng_pass_length = 0;
endtask
