// Lines of a bank that hit after warm_lines has read them
function automatic line_t hit_line(int unsigned bank, int index);
  return line_at(bank, index % Cfg.SetsPerBank, 'hB00 + index / Cfg.SetsPerBank);
endfunction

task automatic warm_lines(input int unsigned bank, input int count);
  for (int index = 0; index < count; index++) upstream[index % 2].read(hit_line(bank, index));
  wait_done();
endtask

// Read hits that meet no other op, each alone in the L2
task automatic test_l2_hit_latency();
  longint worst = 0;
  longint best = 1000;
  wait_sweep();
  for (int bank = 0; bank < Cfg.Banks; bank++) warm_lines(bank, 4);
  for (int port = 0; port < NumPorts; port++) upstream[port].keep_completions = 1;
  for (int index = 0; index < 32; index++) begin
    upstream[index % 2].read(hit_line(index % Cfg.Banks, index / Cfg.Banks % 4));
    wait_done();
    wait_cycles(10);
  end
  for (int port = 0; port < NumPorts; port++)
    foreach (upstream[port].completions[i]) begin
      longint latency = upstream[port].completions[i].latency;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
    end
  figure($sformatf("read hit latency, request transfer to valid response: %0d to %0d cycles (target at most 8), l2_hit_latency",
                   best, worst));
  if (worst > 8) test_fail($sformatf("read hit latency of %0d cycles", worst));
endtask

// Two streams of read hits, port 0 to one bank and port 1 to another. Returns the transfers a
// cycle of both ports together over the span of the streams.
task automatic two_hit_streams(input int unsigned bank0, input int unsigned bank1,
                               input int count, output real rate);
  longint first;
  longint last;
  longint taken_before[NumPorts];
  taken_before = req_taken_of;
  for (int index = 0; index < count; index++) begin
    upstream[0].read(hit_line(bank0, index % 64));
    upstream[1].read(hit_line(bank1, index % 64));
  end
  wait_taken(0, cycle, first);
  wait_responses();
  last = req_taken_cycle[0] > req_taken_cycle[1] ? req_taken_cycle[0] : req_taken_cycle[1];
  rate = real'(req_taken_of[0] - taken_before[0] + req_taken_of[1] - taken_before[1]) /
      real'(last - first + 1);
endtask

task automatic test_l2_two_hits();
  real rate;
  real worst = 2.0;
  wait_sweep();
  for (int bank = 0; bank < Cfg.Banks; bank++) warm_lines(bank, 64);
  for (int bank = 0; bank < Cfg.Banks; bank++) begin
    two_hit_streams(bank, (bank + 1) % Cfg.Banks, 400, rate);
    if (rate < worst) worst = rate;
  end
  figure($sformatf("read hits taken a cycle, two ports to two banks: %.2f (target 2), l2_two_hits",
                   worst));
  if (worst < 1.98) test_fail($sformatf("%.2f read hits a cycle", worst));
endtask

// L2-7: the same with four reads waiting in the retry queue of every bank, each on a full MSHR
// whose data memory holds back
task automatic test_l2_retry_throughput();
  real rate;
  real worst = 2.0;
  line_t held[$];
  wait_sweep();
  for (int bank = 0; bank < Cfg.Banks; bank++) warm_lines(bank, 64);
  for (int bank = 0; bank < Cfg.Banks; bank++) begin
    line_t line = line_at(bank, 200, 'hC00);
    memory.hold_read[line] = 1;
    held.push_back(line);
    for (int index = 0; index < Cfg.Targets + Cfg.RetryWaiting; index++)
      upstream[index % 2].read(line, index);
  end
  while (upstream[0].items.size() > 0 || upstream[1].items.size() > 0) @(negedge clk);
  wait_cycles(40);
  for (int bank = 0; bank < Cfg.Banks; bank++) begin
    two_hit_streams_waiting(bank, (bank + 1) % Cfg.Banks, 400, rate);
    if (rate < worst) worst = rate;
  end
  figure($sformatf("read hits taken a cycle, two ports to two banks, %0d retries waiting in each bank: %.2f (target 2), l2_retry_throughput",
                   Cfg.RetryWaiting, worst));
  foreach (held[i]) memory.release_read(held[i]);
  wait_done();
  if (worst < 1.98) test_fail($sformatf("%.2f read hits a cycle with retries waiting", worst));
endtask

// As two_hit_streams, while the held reads stay outstanding
task automatic two_hit_streams_waiting(input int unsigned bank0, input int unsigned bank1,
                                       input int count, output real rate);
  longint first;
  longint start = cycle;
  longint taken_before[NumPorts];
  longint last;
  taken_before = req_taken_of;
  for (int index = 0; index < count; index++) begin
    upstream[0].read(hit_line(bank0, index % 64));
    upstream[1].read(hit_line(bank1, index % 64));
  end
  wait_taken(0, cycle, first);
  while (upstream[0].items.size() > 0 || upstream[1].items.size() > 0 || upstream[0].valid_next ||
         upstream[1].valid_next) begin
    @(negedge clk);
    if (cycle - start > 100_000) test_fail("the hit streams did not finish");
  end
  last = req_taken_cycle[0] > req_taken_cycle[1] ? req_taken_cycle[0] : req_taken_cycle[1];
  rate = real'(req_taken_of[0] - taken_before[0] + req_taken_of[1] - taken_before[1]) /
      real'(last - first + 1);
endtask

// 64 misses in flight (16 a bank) against a slow memory
task automatic test_l2_misses_in_flight();
  int target = Cfg.Banks * Cfg.Mshrs;
  memory.read_latency_min = 400;
  memory.read_latency_max = 400;
  wait_sweep();
  for (int index = 0; index < 2 * target; index++)
    upstream[index % 2].read(line_at(index % Cfg.Banks, index / Cfg.Banks, 'hD00));
  wait_done();
  figure($sformatf("misses in flight at once: %0d (target %0d), l2_misses_in_flight",
                   memory.reads_out_max, target));
  if (memory.reads_out_max < target)
    test_fail($sformatf("%0d misses in flight", memory.reads_out_max));
endtask
