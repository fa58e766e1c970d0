// BURST DROP REACH
localparam int ReachBound = 8;  // a read this many cycles after the event cycle counts the drop
localparam int ReachStrideDropAfter = 4;  // cycles from the first filler trigger to the dropped one
localparam int ReachCorrStart = 6;  // cycles from the spatial trigger to the first successor one
localparam int ReachSettle = 40;  // cycles from the last read to the final one
localparam int ReachDegree = 8;
localparam int ReachIntakeDelay = 4;  // port cycle to intake FIFO exit, FIFO empty
localparam int ReachSpatialOffset = 8;
localparam int ReachNever = -100;
localparam logic [PcW-1:0] ReachSpatialPc = 64'h0000_0000_8007_0020;  // trial in bits 12:8
localparam logic [PcW-1:0] ReachFillerPc = 64'h0000_0000_8007_0404;
localparam logic [PcW-1:0] ReachCorrPc = 64'h0000_0000_8007_0808;

typedef struct {
  logic [PcW-1:0] pc;
  logic [PaW-1:0] addr;
  int             at;  // port cycle counted from the first access
  int             lane;
} reach_access_t;

// Reads a register with its access phase in the given cycle, starting at a falling edge at
// least two cycles earlier.
task automatic reach_read_at(input longint access_cycle, input int unsigned addr,
                             output logic [31:0] value);
  logic err;
  if (cycle > access_cycle - 2)
    test_fail($sformatf("a read for cycle %0d cannot start in cycle %0d", access_cycle, cycle));
  while (cycle < access_cycle - 2) @(negedge clk);
  apb_transfer(0, ApbAddrW'(addr), 32'h0, 4'h0, 3'b000, value, err, 0);
  if (err) test_fail($sformatf("read of 0x%03h got PSLVERR", addr));
  if (cycle != access_cycle)
    test_fail($sformatf("read of 0x%03h completed in cycle %0d, planned %0d", addr, cycle,
                        access_cycle));
endtask

// Every engine static, the given ones enabled
function automatic int unsigned reach_ctrl(input int unsigned enables);
  return (CtrlReset & ~32'hFF0) | 32'h1 | enables;
endfunction

// Accesses at their planned cycles and lanes
task automatic reach_queue(input reach_access_t plan[$]);
  int open = -1;
  foreach (plan[i]) begin
    if (open >= 0 && plan[i].at == open && plan[i].lane == 1) begin
      direct_access(plan[i].pc, plan[i].addr, 1);
      continue;
    end
    if (open >= 0) direct_gap(plan[i].at - open - 1);
    open = plan[i].at;
    if (plan[i].lane == 1) direct_lane1();
    direct_access(plan[i].pc, plan[i].addr, 1);
  end
endtask

// Stride or stream walks that leave each entry or tracker one access short of a trigger. The
// triggers fill the burst FIFO, two a cycle for the stride engine and one a cycle for the
// stream engine, and the last one is dropped.
task automatic reach_plan_walks(input engine_e engine, input int trial, input int lane,
                                output reach_access_t plan[$],
                                output logic [LineW-1:0] dropped[$]);
  int fillers = DefaultCfg.BurstDepth;
  int step = engine == EngStride ? 256 : 64;
  plan.delete();
  dropped.delete();
  for (int i = 0; i <= fillers; i++) begin
    logic [PcW-1:0] pc = 64'h0000_0000_8003_0000 + 64'(trial << 8) + 64'(i << 2);  // stride set i
    logic [PaW-1:0] base = 52'h0_5000_0000 + PaW'(engine) * 52'h1000_0000 +
        PaW'(trial * 8 + i) * 52'h20_0000 + 52'h1_0000;
    direct_access(pc, base, 1);
    direct_gap(3);
    direct_access(pc, base + PaW'(step), 1);
    direct_gap(3);
    plan.push_back('{pc: pc, addr: base + PaW'(2 * step),
                     at: engine != EngStride ? i : i == fillers ? ReachStrideDropAfter : i / 2,
                     lane: i == fillers ? lane : engine == EngStride ? i % 2 : 0});
  end
  for (int k = 1; k <= ReachDegree; k++)
    dropped.push_back(line_of(plan[fillers].addr) + LineW'(k * step / 64));
endtask

// Two generations of the full footprint, each ended by fresh regions, so that the pattern is
// stored confirmed and every later allocation by pc at the offset replays it.
task automatic reach_spatial_learn(input logic [PcW-1:0] pc, input logic [LineW-1:0] area);
  int fill = DefaultCfg.SpatialRegions + 2;
  spatial_learn(pc, area, ReachSpatialOffset, '1);
  spatial_fill(ReachFillerPc, area + 46'h1000, fill);
  spatial_learn(pc, area + RegionLines, ReachSpatialOffset, '1);
  spatial_fill(ReachFillerPc, area + 46'h2000, fill);
  wait_idle();
endtask

function automatic logic [LineW-1:0] reach_area(input int trial);
  return line_of(52'h4_0000_0000) + LineW'(trial) * 46'h10_0000;
endfunction

// Spatial triggers one a cycle in fresh regions, each with a burst of 31 candidates
task automatic reach_plan_spatial(input int trial, output reach_access_t plan[$],
                                  output logic [LineW-1:0] dropped[$]);
  logic [PcW-1:0] pc = ReachSpatialPc + 64'(trial << 8);
  logic [LineW-1:0] area = reach_area(trial);
  logic [LineW-1:0] region;
  plan.delete();
  dropped.delete();
  reach_spatial_learn(pc, area);
  for (int i = 0; i <= DefaultCfg.BurstDepth; i++) begin
    region = area + LineW'(3 + i) * RegionLines;
    plan.push_back('{pc: pc, addr: addr_of(region + ReachSpatialOffset), at: i, lane: 0});
  end
  for (int o = 0; o < RegionLines; o++)
    if (o != ReachSpatialOffset) dropped.push_back(region + LineW'(o));
endtask

// Correlation triggers every second cycle, each predicting one learned successor. The spatial
// trigger ahead of them presents a candidate of confidence 2 in each of 31 cycles, and the issue
// queue takes those ahead of the correlation bursts (confidence 1), so that their FIFO fills.
task automatic reach_plan_corr(input int trial, output reach_access_t plan[$],
                               output logic [LineW-1:0] dropped[$]);
  int triggers = DefaultCfg.BurstDepth + 1;
  logic [PcW-1:0] pc = ReachSpatialPc + 64'(trial << 8);
  logic [LineW-1:0] area = reach_area(trial);
  logic [LineW-1:0] starter = area + 3 * RegionLines + ReachSpatialOffset;
  logic [LineW-1:0] lines[$];
  plan.delete();
  dropped.delete();

  // trigger and successor pairs
  corr_spread_lines(46'h13, starter, 2 * triggers, lines);
  reg_write(RegCtrl, reach_ctrl(ctrl_enable(EngCorr)));
  foreach (lines[i]) begin
    direct_access(ReachCorrPc, addr_of(lines[i]), 1);
    direct_gap(3);
  end
  wait_idle();

  // Spatial pattern. Its accesses also move the trigger lines out of the recent-line filter,
  // and the emptied L2 makes the triggers miss again, because the correlation engine takes no
  // hits.
  reg_write(RegCtrl, reach_ctrl(ctrl_enable(EngSpatial)));
  reach_spatial_learn(pc, area);
  l2.evict_all();
  wait_idle();
  reg_write(RegCtrl, reach_ctrl(ctrl_enable(EngSpatial) | ctrl_enable(EngCorr)));

  plan.push_back('{pc: pc, addr: addr_of(starter), at: 0, lane: 0});
  for (int i = 0; i < triggers; i++)
    plan.push_back('{pc: ReachCorrPc, addr: addr_of(lines[2*i]), at: ReachCorrStart + 2 * i,
                     lane: 0});
  dropped.push_back(lines[2*triggers-1]);
endtask

// One trial. Returns the event cycle of the dropped burst and the counter's increase at each
// read, placed at the given offsets from that cycle.
task automatic reach_trial(input engine_e engine, input int trial, input int lane,
                           input int offsets[$], output longint event_cycle, output int counts[$],
                           output int total);
  int unsigned counter = cnt_eng(engine, CntBurstDrop);
  int delay = engine == EngStride ? 0 : ReachIntakeDelay;
  reach_access_t plan[$];
  logic [LineW-1:0] dropped[$];
  logic [31:0] baseline, value;
  int first_access, first_issue, last;
  longint start, first_cycle;

  case (engine)
    EngStride, EngStream: reach_plan_walks(engine, trial, lane, plan, dropped);
    EngSpatial: reach_plan_spatial(trial, plan, dropped);
    default: reach_plan_corr(trial, plan, dropped);
  endcase
  wait_idle();
  last = plan.size() - 1;

  l2.force_ready_low = 1;
  wait_cycles(4);
  reg_read(counter, baseline);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();
  start = cycle;
  reach_queue(plan);

  // Reads
  while (!(train_cycle[0] > start && train_addr[0] == plan[0].addr)) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("the first trigger never reached the port");
  end
  first_cycle = train_cycle[0];
  if (cycle != first_cycle) test_fail("the first trigger was seen late");
  event_cycle = first_cycle + plan[last].at + delay;
  counts.delete();
  foreach (offsets[i]) begin
    reach_read_at(event_cycle + offsets[i], counter, value);
    counts.push_back(int'(value - baseline));
  end
  wait_cycles(ReachSettle);
  reg_read(counter, value);
  total = int'(value - baseline);
  l2.force_ready_low = 0;
  wait_idle();

  // Stimulus as planned
  if (eng_accesses.size() - first_access != plan.size())
    test_fail($sformatf("%0d accesses seen, %0d sent", eng_accesses.size() - first_access,
                        plan.size()));
  foreach (plan[i]) begin
    eng_access_t seen = eng_accesses[first_access+i];
    if (seen.line != line_of(plan[i].addr) || seen.cycle != first_cycle + plan[i].at ||
        seen.lane != plan[i].lane)
      test_fail($sformatf("access %0d seen in cycle %0d on lane %0d, planned %0d on lane %0d",
                          i, seen.cycle, seen.lane, first_cycle + plan[i].at, plan[i].lane));
  end

  // Nothing of the dropped burst issues
  for (int i = first_issue; i < eng_issues.size(); i++)
    foreach (dropped[k])
      if (eng_issues[i].line == dropped[k])
        test_fail($sformatf("line %h of the dropped burst issued", eng_issues[i].line));
endtask

function automatic string reach_offset(input int offset);
  if (offset > 0) return $sformatf("+%0d", offset);
  return $sformatf("%0d", offset);
endfunction

function automatic string reach_text(input int offsets[$], input int counts[$]);
  string text = "";
  foreach (offsets[i]) text = {text, $sformatf(" %s:%0d", reach_offset(offsets[i]), counts[i])};
  return text;
endfunction

// TEST
task automatic test_counter_reach_burst_drop();
  localparam int Trials = 9;
  int even[$] = '{-2, 0, 2, 4, 6, 8, 10, 12};
  int odd[$] = '{-1, 1, 3, 5, 7, 9, 11, 13};
  engine_e engines[Trials] = '{EngStride, EngStride, EngStride, EngStream, EngStream, EngSpatial,
                               EngSpatial, EngCorr, EngCorr};
  int lanes[Trials] = '{0, 0, 1, 0, 0, 0, 0, 0, 0};
  bit evens[Trials] = '{1, 0, 0, 1, 0, 1, 0, 1, 0};
  int first_seen[NumEngines] = '{default: ReachNever};
  string failures = "";

  for (int trial = 0; trial < Trials; trial++) begin
    engine_e engine = engines[trial];
    int offsets[$] = evens[trial] ? even : odd;
    int counts[$];
    int total;
    longint event_cycle;
    string name = regs_engine_name(engine);

    if (trial == 0 || engine != engines[trial-1]) begin
      engine_alone(engine, 0);
      reg_write(reg_eng_static(engine == EngCorr ? EngSpatial : engine), row(64, ReachDegree, 1));
      if (engine == EngCorr) corr_static_row(1, 1);
      if (engine == EngSpatial || engine == EngCorr) eng_sweep_done();
    end
    reach_trial(engine, trial, lanes[trial], offsets, event_cycle, counts, total);
    $display("figure: counter_reach_burst_drop %s drop on lane %0d with event cycle %0d, increase at read offsets%s, %0d at +%0d",
             name, lanes[trial], event_cycle, reach_text(offsets, counts), total,
             offsets[$] + ReachSettle);

    if (total != 1)
      failures = {failures, $sformatf(" %s trial %0d: %0d burst drops counted, one made;", name,
                                      trial, total)};
    foreach (offsets[i]) begin
      if (counts[i] > total || (i > 0 && counts[i] < counts[i-1]))
        failures = {failures, $sformatf(" %s trial %0d: read at %s shows %0d;", name, trial,
                                        reach_offset(offsets[i]), counts[i])};
      if (offsets[i] <= 0 && counts[i] != 0)
        failures = {failures, $sformatf(" %s trial %0d: read at %s counts the drop before its event cycle;",
                                        name, trial, reach_offset(offsets[i]))};
      if (offsets[i] >= ReachBound && counts[i] == 0)
        failures = {failures, $sformatf(" %s trial %0d: read at %s misses the drop;", name,
                                        trial, reach_offset(offsets[i]))};
      if (counts[i] > 0 && (first_seen[engine] == ReachNever || offsets[i] < first_seen[engine]))
        first_seen[engine] = offsets[i];
    end
  end

  for (int engine = 0; engine < NumEngines; engine++) begin
    $display("figure: counter_reach_burst_drop %s burst drop first counted by a read %0d cycles after its event cycle, bound %0d",
             regs_engine_name(engine), first_seen[engine], ReachBound);
    if (first_seen[engine] == ReachNever)
      failures = {failures, $sformatf(" %s drop never counted;", regs_engine_name(engine))};
  end
  if (failures != "") test_fail({"burst drop reach:", failures});
endtask
