// CORRELATION TRAINING STIMULUS
// A line that the engine sees more than once lies in a slow range, so the L2 keeps its first
// demand miss open and shows every later access as a miss. Hits on lines that the L2 holds move
// a line out of the recent-line filter without reaching the engine. Every port access of these
// tests is planned here, so the plan, the port record and the reference line up one to one.
localparam logic [PcW-1:0] CtPc = 64'h0000_0000_8012_0000;
localparam logic [LineW-1:0] CtRepeatArea = LineW'(10'h155) << 36;
localparam logic [LineW-1:0] CtOnceArea = LineW'(10'h0AA) << 36;
localparam logic [LineW-1:0] CtHitArea = LineW'(10'h033) << 36;
localparam logic [LineW-1:0] CtAreaSize = LineW'(1) << 36;
localparam logic [LineW-1:0] CtAlias = LineW'(1) << 32;  // same entries and tags in both ways
localparam int CtSlowLatency = 40_000;
localparam int CtIntakeDepth = DefaultCfg.IntakeDepth;
localparam int CtFar = CorrHistoryDepth < 7 ? CorrHistoryDepth : 7;

typedef enum int {
  CtNotTaken,  // disabled when presented
  CtFull,  // found the intake FIFO full
  CtDropped,  // left during a table sweep
  CtDiscarded,  // left while the engine was disabled
  CtApplied
} ct_outcome_e;

typedef struct {
  logic [LineW-1:0] line;
  bit               hit;    // planned as an L2 hit
  longint           cycle;  // planned port cycle
  int               lane;
} ct_port_t;

typedef struct {
  longint      cycle;       // access phase of the write
  int unsigned ctrl;
  int unsigned static_row;
  int unsigned level_row;   // every level row holds the same value
} ct_setting_t;

// What the reference found for one engine access
typedef struct {
  ct_outcome_e outcome;
  longint      leave;
  bit          prompt;      // left as soon as the slots of the access ahead allowed
  int          distance;
  int          degree;
  bit          trained;
  int          way;         // way of the training write
  bit          allocated;
  bit          valid0;      // entries of P before the write, allocations only
  bit          valid1;
  int          age0;        // modulo 256, as the replacement rule takes them
  int          age1;
  longint      true_age0;   // in training writes, without the wrap
  longint      true_age1;
  int          candidates;
  longint      due;
  bit          lost;        // candidates due after a flush or while disabled
} ct_exit_t;

ct_port_t ct_plan[$];
logic [LineW-1:0] ct_filter[$];  // recent-line filter as the plan leaves it
longint ct_edge;  // port cycle being planned
int ct_lane;
logic [LineW-1:0] ct_pool[$];  // lines the L2 holds
int ct_pool_next;
bit ct_used[logic [31:0]];
bit ct_reserved[int];  // entries kept for key lines, by corr_key
ct_setting_t ct_settings[$];
longint ct_flushes[$];  // cycles in which a flush acts
int unsigned ct_on;  // CTRL with the engine alone, static and enabled
ct_exit_t ct_exits[int];  // by port record index
longint ct_checked;  // correlation requests compared so far

// REGISTER LOG
function automatic void ct_log(input longint when, input int unsigned addr,
                               input int unsigned data);
  ct_setting_t setting = ct_settings[$];
  setting.cycle = when;
  if (addr == RegCmd) begin
    if (data & CmdFlush) ct_flushes.push_back(when + 1);
    return;
  end
  if (addr == RegCtrl) setting.ctrl = data;
  else if (addr == reg_eng_static(EngCorr)) setting.static_row = data;
  else if (addr >= reg_eng_level(EngCorr, 0) && addr <= reg_eng_level(EngCorr, 4))
    setting.level_row = data;
  else return;
  ct_settings.push_back(setting);
endfunction

task automatic ct_reg(input int unsigned addr, input int unsigned data);
  reg_write(addr, data);
  ct_log(cycle, addr, data);
endtask

// Write whose access phase is in the cycle closed by edge when
task automatic ct_write_at(input longint when, input int unsigned addr, input int unsigned data);
  logic [31:0] unused;
  logic err;
  if (cycle > when - 2)
    test_fail($sformatf("write of 0x%03h planned for edge %0d, too late at %0d", addr, when, cycle
              ));
  while (cycle < when - 2) @(negedge clk);
  apb_transfer(1, ApbAddrW'(addr), data, 4'hF, 3'b000, unused, err, 0);
  if (err) test_fail($sformatf("write 0x%08h to 0x%03h got PSLVERR", data, addr));
  if (cycle != when)
    test_fail($sformatf("write of 0x%03h completed at edge %0d, planned %0d", addr, cycle, when));
  ct_log(when, addr, data);
endtask

// Settings of the writes in cycles before when, or up to and including it
function automatic ct_setting_t ct_setting_at(input longint when, input bit inclusive);
  ct_setting_t setting = ct_settings[0];
  foreach (ct_settings[i])
  if (ct_settings[i].cycle < when || (inclusive && ct_settings[i].cycle == when))
    setting = ct_settings[i];
  return setting;
endfunction

function automatic bit ct_enabled(input ct_setting_t setting);
  return (setting.ctrl & 1) != 0 && (setting.ctrl & ctrl_enable(EngCorr)) != 0;
endfunction

function automatic int unsigned ct_row(input ct_setting_t setting);
  return (setting.ctrl & ctrl_adaptive(EngCorr)) != 0 ? setting.level_row : setting.static_row;
endfunction

function automatic bit ct_sweeping(input longint when);
  foreach (ct_flushes[i])
  if (when >= ct_flushes[i] && when < ct_flushes[i] + CorrSweepCycles) return 1;
  return 0;
endfunction

// LINES
// A line of an area with the given way-0 index. The fold is undone for line bits 21:11, whose
// bits 15:11 the fold also takes in L[15:5].
function automatic logic [LineW-1:0] ct_with_index0(input logic [LineW-1:0] area, input int index0);
  logic [10:0] low = 11'(rng.next());
  logic [ 9:0] high = 10'(rng.next());
  logic [10:0] folded = 11'(index0) ^ low ^ {5'h0, low[10:5]} ^ {1'b0, high};
  logic [10:0] middle;
  middle[5:0]  = folded[5:0];
  middle[10:6] = folded[10:6] ^ middle[4:0];
  return area | LineW'({high, middle, low});
endfunction

// A new line of an area whose successor rows are row0 and row1. A row of -1 is any row that
// no key line keeps.
function automatic logic [LineW-1:0] ct_line_at(input logic [LineW-1:0] area, input int row0,
                                                input int row1);
  for (int attempt = 0; attempt < 1_000_000; attempt++) begin
    int index0 = row0 >= 0 ? row0 + CorrRows * rng.range(
        0, 2048 / CorrRows - 1
    ) : rng.range(
        0, 2047
    );
    logic [LineW-1:0] line = ct_with_index0(area, index0);
    if (corr_index0(line) != index0) begin
      test_fail($sformatf(
                "line %h has way-0 index %0d, built for %0d", line, corr_index0(line), index0));
      return line;
    end
    if (ct_used.exists(line[31:0])) continue;
    if (row0 < 0 && ct_reserved.exists(corr_key(0, line))) continue;
    if (row1 >= 0 && corr_row_of(1, line) != row1) continue;
    if (row1 < 0 && ct_reserved.exists(corr_key(1, line))) continue;
    ct_used[line[31:0]] = 1;
    return line;
  end
  test_fail($sformatf("no line found for rows %0d and %0d", row0, row1));
  return '0;
endfunction

// A line that the engine sees again, whose entries are kept from the other lines
function automatic logic [LineW-1:0] ct_key(input int row0 = -1, input int row1 = -1);
  logic [LineW-1:0] line = ct_line_at(CtRepeatArea, row0, row1);
  for (int way = 0; way < CorrWays; way++) ct_reserved[corr_key(way, line)] = 1;
  return line;
endfunction

// A key line on one row of another line, the row of the other way its own
function automatic logic [LineW-1:0] ct_partner(input logic [LineW-1:0] line, input int way);
  return way == 0 ? ct_key(corr_row_of(0, line), -1) : ct_key(-1, corr_row_of(1, line));
endfunction

// A key line on both rows of another line, with another tag in each way
function automatic logic [LineW-1:0] ct_sharer(input logic [LineW-1:0] line);
  return ct_key(corr_row_of(0, line), corr_row_of(1, line));
endfunction

function automatic logic [LineW-1:0] ct_once();
  return ct_line_at(CtOnceArea, -1, -1);
endfunction

// PLAN
// Called at a falling edge once the core has presented everything queued. An access queued now
// is presented in the cycle closed by the second rising edge from here.
task automatic ct_begin();
  while (!core.idle()) @(negedge clk);
  ct_edge = cycle + 2;
  ct_lane = 0;
endtask

task automatic ct_port(input logic [LineW-1:0] line, input bit hit);
  ct_plan.push_back('{line: line, hit: hit, cycle: ct_edge, lane: ct_lane});
  direct_access(CtPc, {line, 6'h0}, 1);
  ct_filter.push_back(line);
  if (ct_filter.size() > RecentLineDepth) void'(ct_filter.pop_front());
  if (ct_lane == 1) begin
    ct_lane = 0;
    ct_edge++;
  end else ct_lane = 1;
endtask

// Ends the cycle and leaves the given number of cycles empty
task automatic ct_gap(input int cycles);
  direct_gap(cycles);
  if (ct_lane != 0) begin
    ct_lane = 0;
    ct_edge++;
  end
  ct_edge += cycles;
endtask

// Hits on lines of the pool that the filter does not hold
task automatic ct_hits(input int count);
  for (int i = 0; i < count; i++) begin
    logic [LineW-1:0] line;
    bit held;
    do begin
      line = ct_pool[ct_pool_next];
      ct_pool_next = (ct_pool_next + 1) % ct_pool.size();
      held = 0;
      foreach (ct_filter[k]) if (ct_filter[k] == line) held = 1;
    end while (held);
    ct_port(line, 1);
  end
endtask

// One engine access, after the hits that move the line out of the recent-line filter. Returns
// the index of its port record.
task automatic ct_send(input logic [LineW-1:0] line, output int index);
  ct_clear(line);
  index = ct_plan.size();
  ct_port(line, 0);
endtask

// An engine access and then room for its slots, so that the next one leaves right after it
task automatic ct_step(input logic [LineW-1:0] line, input int distance, output int index);
  ct_send(line, index);
  ct_gap(distance == 1 ? 1 : 2);
endtask

task automatic ct_walk(input logic [LineW-1:0] lines[$], input int gap);
  int unused;
  foreach (lines[i]) begin
    ct_send(lines[i], unused);
    ct_gap(gap);
  end
endtask

// Hits until the line has left the recent-line filter
task automatic ct_clear(input logic [LineW-1:0] line);
  int position = -1;
  foreach (ct_filter[i]) if (ct_filter[i] == line) position = i;
  if (position >= 0) ct_hits(position + 1);
endtask

// Requests on lines that nothing else proposes, enough to push every earlier line out of the
// recent-issue filter, so that a later prediction of a line proposed before is seen again: a
// chain one longer than the filter, walked twice at distance 1.
task automatic ct_flood();
  logic [LineW-1:0] chain[$];
  int unused;
  for (int i = 0; i <= RecentIssueDepth; i++) chain.push_back(ct_line_at(CtRepeatArea, -1, -1));
  repeat (2) foreach (chain[i]) ct_step(chain[i], 1, unused);
  ct_gap(12);
endtask

// One probe of a line's prediction. The line seen once ahead of it takes the probe's training
// write, and the one after it trains the probed line's entry, which renews its stamp.
task automatic ct_probe(input logic [LineW-1:0] line, output int index);
  int unused;
  ct_step(ct_once(), 1, unused);
  ct_step(line, 1, index);
  ct_step(ct_once(), 1, unused);
endtask

// Accesses on lines seen once, two a cycle, which queue up in the intake FIFO so that the
// accesses after them leave without a gap across the next run of hits
task automatic ct_backlog(input int count);
  int unused;
  for (int i = 0; i < count; i++) ct_send(ct_once(), unused);
endtask

// Waits until the port, the issue queue and the L2's prefetches have been quiet for 64 cycles.
// The slow demand misses stay open.
task automatic ct_quiet();
  int quiet = 0;
  longint start = cycle;
  while (quiet < 64) begin
    @(negedge clk);
    if (core.idle() && !issue_valid && !train[0].valid && !train[1].valid &&
        l2.held_total == 0 && l2.events.size() == 0 && l2.driven == null)
      quiet++;
    else quiet = 0;
    if (cycle - start > 200_000) test_fail("the port did not become quiet");
  end
endtask

// An empty table for the next phase: a flush once the L2 holds no prefetch, and the end of the
// sweep. Lines planned after it may take any entry.
task automatic ct_flush_table();
  ct_settled("before a flush");
  ct_reg(RegCmd, CmdFlush);
  eng_sweep_done();
  ct_reserved.delete();
endtask

// SETUP
// The engine alone and static at distance 1 and degree 2, every level row at distance 2, and a
// pool of hits twice the recent-line filter, touched once while the engine is disabled.
task automatic ct_setup();
  ct_setting_t reset_setting = '{
      cycle: -1,
      ctrl: CtrlReset,
      static_row: RowStaticReset,
      level_row: row_reset_engine(EngCorr, 2)
  };
  int unsigned ctrl = (CtrlReset & ~32'hF0 & ~ctrl_adaptive(
      EngCorr
  )) | 32'h1 | ctrl_enable(
      EngCorr
  );

  l2.memory_latency = 30;
  l2.slow_first = CtRepeatArea;
  l2.slow_last = CtRepeatArea + CtAreaSize - 1;
  l2.slow_latency = CtSlowLatency;
  l2.demand_mshrs = 1 << 20;
  ct_settings = '{reset_setting};
  ct_on = ctrl;
  ct_reg(RegEpoch, 65536);
  ct_reg(reg_eng_static(EngCorr), row(1, 2, 1));
  for (int level = 0; level < 5; level++) ct_reg(reg_eng_level(EngCorr, level), row(2, 2, 1));
  ct_reg(RegCtrl, ct_on & ~ctrl_enable(EngCorr));
  eng_sweep_done();
  set_exact(1);

  for (int i = 0; i < 2 * RecentLineDepth; i++)
    ct_pool.push_back(CtHitArea | LineW'((i + 1) << 11) | LineW'(11'h400 + i));
  ct_begin();
  foreach (ct_pool[i]) ct_port(ct_pool[i], 0);
  ct_quiet();
  ct_reg(RegCtrl, ct_on);
endtask

// REFERENCE
// The recorded port accesses through the recent-line filter, the intake FIFO with its exit
// rule, the settings in force at each exit, the sweeps and the reference table of
// engines_common. Returns the correlation requests expected at the issue port.
function automatic void ct_replay(output logic [LineW-1:0] expected[$]);
  logic [LineW-1:0] filter[$];
  longint fifo[$];  // leave cycles of the accesses in the intake FIFO
  longint next_leave = 0;
  bit ahead_applied = 0;
  int flush_next = 0;
  longint writes = 0;  // training writes since the last flush, without the wrap
  longint written[int];  // by corr_key, the write count of the last write
  longint last_cycle = -1;
  logic [LineW-1:0] lane0_line;

  expected.delete();
  ct_exits.delete();
  corr_ref_clear();
  for (int i = 0; i < eng_accesses.size(); i++) begin
    eng_access_t access = eng_accesses[i];
    ct_exit_t info = '{outcome: CtNotTaken, leave: -1, way: -1, default: 0};
    ct_setting_t setting;
    logic [LineW-1:0] cands[$];
    bit repeat_line = 0;
    bit lost = 0;
    longint due;

    // front end
    foreach (filter[k]) if (filter[k] == access.line) repeat_line = 1;
    if (access.lane == 1 && last_cycle == access.cycle && lane0_line == access.line)
      repeat_line = 1;
    if (access.lane == 0) lane0_line = access.line;
    last_cycle = access.cycle;
    if (repeat_line) continue;
    filter.push_back(access.line);
    if (filter.size() > RecentLineDepth) void'(filter.pop_front());
    if (access.kind == AccHit || access.kind == AccRsvd) continue;
    if (!ct_enabled(ct_setting_at(access.cycle, 1))) begin
      ct_exits[i] = info;
      continue;
    end

    // intake FIFO, pushed at the end of p + 3
    while (fifo.size() > 0 && fifo[0] <= access.cycle + 3) void'(fifo.pop_front());
    if (fifo.size() >= CtIntakeDepth) begin
      info.outcome = CtFull;
      ct_exits[i]  = info;
      continue;
    end
    info.leave  = access.cycle + 4 > next_leave ? access.cycle + 4 : next_leave;
    info.prompt = ahead_applied && info.leave == next_leave;
    fifo.push_back(info.leave);

    while (flush_next < ct_flushes.size() && ct_flushes[flush_next] <= info.leave) begin
      corr_ref_clear();
      written.delete();
      writes = 0;
      flush_next++;
    end
    setting = ct_setting_at(info.leave, 0);
    if (ct_sweeping(info.leave) || !ct_enabled(setting)) begin
      info.outcome = ct_sweeping(info.leave) ? CtDropped : CtDiscarded;
      next_leave = info.leave + 1;
      ahead_applied = 0;
      ct_exits[i] = info;
      continue;
    end

    // the access, and what its training write finds
    info.outcome  = CtApplied;
    info.distance = int'(ct_row(setting) & 'h7F);
    info.degree   = int'((ct_row(setting) >> 8) & 'hF);
    info.trained  = corr_history.size() >= info.distance;
    if (info.trained) begin
      logic [LineW-1:0] previous = corr_history[info.distance-1];
      info.way = corr_find(previous);
      info.allocated = info.way < 0;
      if (info.allocated) begin
        corr_entry_t first = corr_held(0, previous);
        corr_entry_t second = corr_held(1, previous);
        info.way = corr_victim(previous);
        info.valid0 = first.valid;
        info.valid1 = second.valid;
        info.age0 = int'(8'(corr_count - first.stamp));
        info.age1 = int'(8'(corr_count - second.stamp));
        info.true_age0 = written.exists(corr_key(0, previous)) ?
            writes - written[corr_key(0, previous)] : -1;
        info.true_age1 = written.exists(corr_key(1, previous)) ?
            writes - written[corr_key(1, previous)] : -1;
      end
      written[corr_key(info.way, previous)] = writes;
      writes++;
    end
    corr_ref_apply(access.line, info.distance, info.degree, cands);
    next_leave = info.leave + (info.distance == 1 ? 2 : 3);
    ahead_applied = 1;

    // candidates come due at the end of c + 3 or c + 4
    due = info.leave + (info.distance == 1 ? 3 : 4);
    foreach (ct_flushes[k]) if (ct_flushes[k] > info.leave && ct_flushes[k] <= due) lost = 1;
    if (!ct_enabled(ct_setting_at(due, 0))) lost = 1;
    info.candidates = cands.size();
    info.due = due;
    info.lost = lost;
    if (!lost) begin
      foreach (cands[c]) begin
        bit recent = 0;
        foreach (corr_recent[k]) if (corr_recent[k] == cands[c]) recent = 1;
        if (recent) continue;
        expected.push_back(cands[c]);
        corr_recent.push_back(cands[c]);
        if (corr_recent.size() > RecentIssueDepth) void'(corr_recent.pop_front());
      end
    end
    ct_exits[i] = info;
  end
endfunction

// CHECKS
// Once the port is quiet, the model holds no candidate that the port has not shown. A flush
// forgets the model's waiting candidates, so this runs before each flush that follows a probe.
task automatic ct_settled(input string where);
  ct_quiet();
  if (apf_model_outstanding_candidates() != 0)
    test_fail(
        $sformatf(
        "%s: %0d candidates of the model never issued", where, apf_model_outstanding_candidates()));
endtask

// The port carried the plan, every correlation request so far is the reference's, and no
// candidate came due near a disable or a flush, where the queues may lose it.
task automatic ct_check(input string where);
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen[$];
  ct_settled(where);
  if (eng_accesses.size() != ct_plan.size())
    test_fail($sformatf(
              "%s: %0d port accesses, %0d planned", where, eng_accesses.size(), ct_plan.size()));
  foreach (ct_plan[i]) begin
    eng_access_t access = eng_accesses[i];
    bit kind_ok = ct_plan[i].hit ? access.kind == AccHit : access.kind != AccHit;
    if (access.line != ct_plan[i].line || access.cycle != ct_plan[i].cycle ||
        access.lane != ct_plan[i].lane || !kind_ok)
      test_fail($sformatf(
                "%s: port access %0d is line %h at %0d lane %0d kind %0d, planned at %0d",
                where,
                i,
                access.line,
                access.cycle,
                access.lane,
                access.kind,
                ct_plan[i].cycle
                ));
  end

  ct_replay(expected);
  foreach (ct_exits[i]) begin
    if (ct_exits[i].outcome == CtFull)
      test_fail($sformatf("%s: access %0d planned into a full intake FIFO", where, i));
    if (ct_exits[i].candidates == 0) continue;
    for (int k = 1; k < ct_settings.size(); k++) begin
      bit disable_write = ct_enabled(ct_settings[k-1]) && !ct_enabled(ct_settings[k]);
      longint lead = ct_settings[k].cycle - ct_exits[i].leave;
      if (disable_write && lead >= 0 && lead <= 8)
        test_fail($sformatf(
                  "%s: access %0d has candidates and leaves just before a disable", where, i));
    end
    foreach (ct_flushes[k])
    if (ct_exits[i].due < ct_flushes[k] && ct_exits[i].due + 20 >= ct_flushes[k])
      test_fail($sformatf("%s: access %0d has candidates just before a flush", where, i));
  end

  eng_lines_from(0, EngCorr, seen);
  eng_compare_lines(where, seen, expected);
  foreach (eng_issues[i])
    if (eng_issues[i].source == EngCorr && eng_issues[i].conf != CorrConf)
      test_fail($sformatf("%s: correlation request with confidence %0d", where, eng_issues[i].conf
                ));
  $display("%s: %0d correlation requests as expected, %0d in this phase", where, seen.size(),
           seen.size() - ct_checked);
  ct_checked = seen.size();
endtask

function automatic ct_exit_t ct_exit_of(input string where, input int index);
  if (!ct_exits.exists(index)) begin
    test_fail($sformatf("%s: port access %0d never reached the engine", where, index));
    return '{outcome: CtNotTaken, leave: -1, way: -1, default: 0};
  end
  return ct_exits[index];
endfunction

// The stimulus did what the phase relies on, as the reference replays it
function automatic void ct_expect_prompt(input string where, input int index);
  ct_exit_t info = ct_exit_of(where, index);
  if (info.outcome != CtApplied || !info.prompt)
    test_fail(
        $sformatf(
        "%s: access %0d left at %0d, not right after the access ahead", where, index, info.leave));
endfunction

function automatic void ct_expect_write(input string where, input int index, input int way,
                                        input bit allocated);
  ct_exit_t info = ct_exit_of(where, index);
  if (info.outcome != CtApplied || !info.trained || info.way != way || info.allocated != allocated)
    test_fail($sformatf(
              "%s: access %0d writes way %0d (allocation %0d, outcome %0d), planned %0d (%0d)",
              where,
              index,
              info.way,
              info.allocated,
              info.outcome,
              way,
              allocated
              ));
endfunction

function automatic void ct_expect_outcome(input string where, input int index,
                                          input ct_outcome_e outcome, input int distance = 0);
  ct_exit_t info = ct_exit_of(where, index);
  if (info.outcome != outcome || (distance > 0 && info.distance != distance))
    test_fail($sformatf(
              "%s: access %0d has outcome %0d at distance %0d, planned %0d at %0d",
              where,
              index,
              info.outcome,
              info.distance,
              outcome,
              distance
              ));
endfunction

// End of a test: no epoch ended, so the level rows were never judged
task automatic ct_finish();
  logic [31:0] value;
  ct_quiet();
  reg_read(CntEpoch, value);
  if (value != 0 || apf_model_level(EngCorr) != 2)
    test_fail($sformatf("%0d epochs ended, level %0d", value, apf_model_level(EngCorr)));
  $display("%0d port accesses, %0d correlation requests checked", ct_plan.size(), ct_checked);
endtask

function automatic void ct_require(input bit condition, input string where, input string what);
  if (!condition) test_fail($sformatf("%s: the stimulus missed its case, %s", where, what));
endfunction
