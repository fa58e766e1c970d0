// L2-9: a read-modify-write sweep over more than the L2's capacity, so that every victim of the
// second part is dirty, against a slow memory. Every read misses, and a miss is in flight from
// its memory read request to its response, which covers the time its MSHR waits for a
// write-back entry and fills. Memory reads outstanding alone are reported as well.
task automatic test_l2_dirty_sweep();
  int capacity = Cfg.Banks * Cfg.SetsPerBank * Cfg.Ways;
  int count = capacity + capacity / 4;
  int behind = 4 * Cfg.Banks * Cfg.Mshrs;
  longint samples = 0;
  longint sum = 0;
  longint memory_sum = 0;
  int peak = 0;
  int memory_peak = 0;
  int misses;
  memory.read_latency_min = 200;
  memory.read_latency_max = 200;
  memory.ack_latency_min = 63;
  memory.ack_latency_max = 63;
  keep_log = 0;
  wait_sweep();
  for (int index = 0; index < count + behind; index++) begin
    if (index < count) upstream[index % 2].read(LineW'(64'h100_0000 + index));
    if (index >= behind)
      upstream[(index - behind) % 2].write_back(LineW'(64'h100_0000 + index - behind), rng.data());
  end
  while (!upstream[0].idle() || !upstream[1].idle()) begin
    @(negedge clk);
    if (memory.write_count > 0 && (upstream[0].items.size() > 0 || upstream[1].items.size() > 0))
    begin
      misses = int'(memory.read_count - upstream[0].read_response_count -
                    upstream[1].read_response_count);
      samples++;
      sum += misses;
      memory_sum += memory.reads_out;
      if (misses > peak) peak = misses;
      if (memory.reads_out > memory_peak) memory_peak = memory.reads_out;
    end
  end
  figure($sformatf("misses in flight during a dirty sweep of %0d lines: %.1f on average, %0d at most (target %0d), l2_dirty_sweep",
                   count, real'(sum) / real'(samples > 0 ? samples : 1), peak,
                   Cfg.Banks * Cfg.Mshrs));
  figure($sformatf("memory reads outstanding during the same sweep: %.1f on average, %0d at most, l2_dirty_sweep",
                   real'(memory_sum) / real'(samples > 0 ? samples : 1), memory_peak));
  if (samples == 0) test_fail("no dirty eviction during the sweep");
  if (peak < Cfg.Banks * Cfg.Mshrs) test_fail($sformatf("%0d misses in flight at most", peak));
endtask
