// Random traffic on both ports and the prefetch port over a pool of lines, with memory
// latency, reordering, errors and backpressure on every channel that may have it
task automatic random_setup(input int pool_lines, input int sets, input int writeback_per_mille,
                           input int prefetch_per_mille, input int error_per_mille,
                           input int stall_per_mille);
  line_t pool[$];
  for (int index = 0; index < pool_lines; index++)
    pool.push_back(line_at(index % Cfg.Banks, (index / Cfg.Banks) % sets,
                           'h800 + index / (Cfg.Banks * sets)));
  for (int port = 0; port < NumPorts; port++) begin
    upstream[port].pool = pool;
    upstream[port].writeback_per_mille = writeback_per_mille;
    upstream[port].request_per_mille = 600;
    upstream[port].rsp_throttle.set(stall_per_mille, 1, 20);
    upstream[port].random_on = 1;
  end
  // prefetches mostly of lines that no request touches, so that they take MSHRs
  prefetcher.pool = pool;
  for (int index = 0; index < 4 * pool_lines; index++)
    prefetcher.pool.push_back(LineW'(64'h80_0000 + 64'(index)));
  prefetcher.prefetch_per_mille = prefetch_per_mille;
  prefetcher.random_on = prefetch_per_mille > 0;
  memory.error_per_mille = error_per_mille;
  memory.read_latency_min = 10;
  memory.read_latency_max = 150;
  memory.ack_latency_min = 5;
  memory.ack_latency_max = 120;
  memory.read_req_throttle.set(stall_per_mille, 1, 30);
  memory.write_req_throttle.set(stall_per_mille, 1, 30);
  memory.data_throttle.set(stall_per_mille, 1, 10);
  memory.ack_throttle.set(stall_per_mille / 2, 1, 10);
endtask

task automatic random_run(input int cycles);
  int value;
  if ($value$plusargs("cycles=%d", value)) cycles = value;
  keep_log = 0;
  wait_cycles(cycles);
  stop_random();
endtask

task automatic test_l2_random();
  random_setup(600, Cfg.SetsPerBank, 200, 200, 0, 20);
  random_run(20_000);
endtask

// few sets, so lines are evicted, merged and retried all the time
task automatic test_l2_random_conflict();
  random_setup(12 * Cfg.Ways, 2, 300, 300, 0, 20);
  random_run(20_000);
endtask

task automatic test_l2_random_errors();
  random_setup(300, 4, 200, 300, 50, 20);
  random_run(15_000);
endtask

// long stalls on every channel with backpressure
task automatic test_l2_random_stall();
  random_setup(600, 8, 250, 300, 10, 150);
  random_run(20_000);
endtask
