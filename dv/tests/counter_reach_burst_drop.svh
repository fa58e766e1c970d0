// BURST DROP REACH
localparam int ReachPromise = 5;  // cycles from the event cycle to a read that must count it
localparam int ReachStrideDropAfter = 4;  // cycles from the first filler trigger to the dropped one
localparam int ReachSettle = 40;  // cycles from the last read to the final one
localparam int ReachDegree = 8;
localparam int ReachIntakeDelay = 4;  // port cycle to intake FIFO exit, FIFO empty
localparam int ReachNever = -100;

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

// One trial: walks that leave each tracker or stride entry one access short of a trigger, then
// as many triggers as the burst FIFO holds behind a stalled issue port, then one more trigger
// on the given lane. Returns the port cycle of that last trigger and the counter's increase at
// each read, placed at the given offsets from that cycle.
task automatic reach_trial(input engine_e engine, input int trial, input int lane,
                           input int offsets[$], output longint drop_cycle, output int counts[$],
                           output int total);
  int unsigned counter = cnt_eng(engine, CntBurstDrop);
  int fillers = DefaultCfg.BurstDepth;
  int step = engine == EngStride ? 256 : 64;
  int drop_after = engine == EngStride ? ReachStrideDropAfter : fillers;
  logic [PcW-1:0] pcs[$];
  logic [PaW-1:0] triggers[$];
  logic [31:0] baseline, value;
  int first_access, first_issue;
  longint start, first_cycle;

  // Walks
  for (int i = 0; i <= fillers; i++) begin
    logic [PaW-1:0] base = 52'h0_5000_0000 + PaW'(engine) * 52'h1000_0000 +
        PaW'(trial * 8 + i) * 52'h20_0000 + 52'h1_0000;
    pcs.push_back(64'h0000_0000_8003_0000 + 64'(trial << 8) + 64'(i << 2));  // stride set i
    triggers.push_back(base + PaW'(2 * step));
    direct_access(pcs[i], base, 1);
    direct_gap(3);
    direct_access(pcs[i], base + PaW'(step), 1);
    direct_gap(3);
  end
  wait_idle();

  l2.force_ready_low = 1;
  wait_cycles(4);
  reg_read(counter, baseline);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();
  start = cycle;

  // Triggers
  // The stride engine takes two triggers a cycle. The stream engine's accesses are sent one a
  // cycle, so that each leaves its intake FIFO with no wait.
  for (int i = 0; i < fillers; i++) begin
    direct_access(pcs[i], triggers[i], 1);
    if (engine != EngStride) direct_gap(0);
  end
  if (engine == EngStride) begin
    if (fillers % 2 != 0) direct_gap(0);
    direct_gap(drop_after - (fillers + 1) / 2);
  end
  if (lane == 1) direct_lane1();
  direct_access(pcs[fillers], triggers[fillers], 1);

  // Reads
  while (!(train_cycle[0] > start && train_addr[0] == triggers[0])) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("the first trigger never reached the port");
  end
  first_cycle = train_cycle[0];
  if (cycle != first_cycle) test_fail("the first trigger was seen late");
  drop_cycle = first_cycle + drop_after;
  counts.delete();
  foreach (offsets[i]) begin
    reach_read_at(drop_cycle + offsets[i], counter, value);
    counts.push_back(int'(value - baseline));
  end
  wait_cycles(ReachSettle);
  reg_read(counter, value);
  total = int'(value - baseline);
  l2.force_ready_low = 0;
  wait_idle();

  // Stimulus as planned
  if (eng_accesses.size() - first_access != fillers + 1)
    test_fail($sformatf("%0d triggers seen, %0d sent", eng_accesses.size() - first_access,
                        fillers + 1));
  for (int i = 0; i <= fillers; i++) begin
    eng_access_t seen = eng_accesses[first_access+i];
    longint planned = i == fillers ? drop_cycle :
        engine == EngStride ? first_cycle + i / 2 : first_cycle + i;
    int planned_lane = i == fillers ? lane : engine == EngStride ? i % 2 : 0;
    if (seen.line != triggers[i][PaW-1:LineOffW] || seen.cycle != planned ||
        seen.lane != planned_lane)
      test_fail($sformatf("trigger %0d seen in cycle %0d on lane %0d, planned %0d on lane %0d",
                          i, seen.cycle, seen.lane, planned, planned_lane));
  end

  // Nothing of the dropped burst issues
  for (int i = first_issue; i < eng_issues.size(); i++)
    for (int k = 1; k <= ReachDegree; k++)
      if (eng_issues[i].line == triggers[fillers][PaW-1:LineOffW] + LineW'(k * step / 64))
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
  int stride_even[$] = '{-2, 0, 2, 4, 6, 8};
  int stride_odd[$] = '{-1, 1, 3, 5, 7, 9};
  int stream_even[$] = '{0, 2, 4, 6, 8, 10, 12, 14};
  int stream_odd[$] = '{1, 3, 5, 7, 9, 11, 13, 15};
  engine_e engines[5] = '{EngStride, EngStride, EngStride, EngStream, EngStream};
  int lanes[5] = '{0, 0, 1, 0, 0};
  int first_seen[NumEngines] = '{default: ReachNever};
  string failures = "";

  for (int trial = 0; trial < 5; trial++) begin
    int offsets[$];
    int counts[$];
    int total;
    longint drop_cycle;
    string name = regs_engine_name(engines[trial]);

    if (trial == 0 || engines[trial] != engines[trial-1]) begin
      engine_alone(engines[trial], 0);
      reg_write(reg_eng_static(engines[trial]), row(64, ReachDegree, 1));
    end
    if (engines[trial] == EngStride) offsets = trial == 0 ? stride_even : stride_odd;
    else offsets = trial == 3 ? stream_even : stream_odd;
    reach_trial(engines[trial], trial, lanes[trial], offsets, drop_cycle, counts, total);
    $display("figure: counter_reach_burst_drop %s drop on lane %0d in cycle %0d, increase at read offsets%s, %0d at +%0d",
             name, lanes[trial], drop_cycle, reach_text(offsets, counts), total,
             offsets[$] + ReachSettle);

    if (total != 1)
      failures = {failures, $sformatf(" %s trial %0d: %0d burst drops counted, one made;", name,
                                      trial, total)};
    foreach (offsets[i]) begin
      if (counts[i] > total || (i > 0 && counts[i] < counts[i-1]))
        failures = {failures, $sformatf(" %s trial %0d: read at %s shows %0d;", name, trial,
                                        reach_offset(offsets[i]), counts[i])};
      if (offsets[i] <= 0 && counts[i] != 0)
        failures = {failures, $sformatf(" %s trial %0d: read at %s counts the drop before its access;",
                                        name, trial, reach_offset(offsets[i]))};
      if (counts[i] > 0 && (first_seen[engines[trial]] == ReachNever ||
                            offsets[i] < first_seen[engines[trial]]))
        first_seen[engines[trial]] = offsets[i];
      // The stream engine is held to no reach bound, because no cycle is fixed for its burst
      // meeting the FIFO. Its reads are printed and checked for causality only.
      if (engines[trial] == EngStride && offsets[i] >= ReachPromise && counts[i] == 0)
        failures = {failures, $sformatf(" stride trial %0d: read at %s misses the drop;",
                                        trial, reach_offset(offsets[i]))};
    end
  end

  $display("figure: counter_reach_burst_drop stride burst drop first counted by a read %0d cycles after the port cycle of its trigger access, promised at %0d",
           first_seen[EngStride], ReachPromise);
  $display("figure: counter_reach_burst_drop stream burst drop first counted by a read %0d cycles after the port cycle of its trigger access, %0d after the access left its intake FIFO",
           first_seen[EngStream], first_seen[EngStream] - ReachIntakeDelay);
  if (first_seen[EngStride] == ReachNever || first_seen[EngStream] == ReachNever)
    failures = {failures, " a drop never counted;"};
  if (failures != "") test_fail({"burst drop reach:", failures});
endtask
