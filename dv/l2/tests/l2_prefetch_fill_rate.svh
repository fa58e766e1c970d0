// Filled L2 prefetches over the whole L2, and the rate of two read-miss streams, against a
// memory that answers every read after 60 cycles
typedef struct {
  longint cycles;
  longint offered;  // cycles with prefetch valid
  longint taken;
  longint filled;  // taken in the window and read from memory as prefetches
  longint held_back;  // cycles with read data valid and not ready
} fill_window_t;

task automatic fixed_memory();
  memory.read_latency_min = 60;
  memory.read_latency_max = 60;
  memory.oldest_first = 1;
endtask

// One cycle of the port counts, sampled at the falling edge for the edge that follows. Memory
// reads are counted through the drain as well.
task automatic count_fill_cycle(inout fill_window_t window, inout longint prefetch_reads,
                                input bit in_window);
  @(negedge clk);
  if (in_window && prefetch_valid) window.offered++;
  if (in_window && mem_read_data_valid && !mem_read_data_ready) window.held_back++;
  if (mem_read_req_valid && mem_read_req_ready && mem_read_req.kind == MemPrefetch)
    prefetch_reads++;
endtask

// L2-fill prefetches of consecutive absent lines from first, one every period cycles for the
// window, then the drain. A prefetch that fills shows as a memory read of kind prefetch of its
// line, and one that is dropped as a fill done without any read.
task automatic prefetch_fill_window(input line_t first, input int period, input int cycles,
                                    output fill_window_t window);
  longint taken_before = prefetcher.taken_count;
  longint reads_before = memory.read_count;
  longint hints_before = memory.hint_count;
  longint prefetch_reads = 0;
  int fill_dones[line_t];
  window = '{default: 0};
  window.cycles = cycles;
  for (int index = 0; index < cycles / period + 16; index++) begin
    line_t line = first + LineW'(index);
    prefetcher.prefetch(line, FillL2, engine_e'(line[1:0]), 2);
    prefetcher.gap(period - 1);
  end
  repeat (cycles) count_fill_cycle(window, prefetch_reads, 1);
  window.taken = prefetcher.taken_count - taken_before;
  prefetcher.clear();
  while (!stimulus_idle()) count_fill_cycle(window, prefetch_reads, 0);
  wait_idle();

  foreach (events[i])
    if (events[i].kind == FbFillDone) begin
      if (fill_dones.exists(events[i].line)) fill_dones[events[i].line]++;
      else fill_dones[events[i].line] = 1;
    end
  for (int index = 0; index < window.taken; index++) begin
    line_t line = first + LineW'(index);
    expect_count($sformatf("fill dones of prefetch %h", line),
                 fill_dones.exists(line) ? fill_dones[line] : 0, 1);
    if (reads_of(line) > 0) window.filled++;
  end
  expect_count("hints of L2-fill prefetches", memory.hint_count - hints_before, 0);
  expect_count("memory reads of the prefetch kind", prefetch_reads,
               memory.read_count - reads_before);
endtask

task automatic report_fill_window(input string name, input fill_window_t window);
  figure($sformatf("prefetch fills, %s: offered %.3f a cycle, taken %.3f, filled %.3f, dropped %.1f%% of taken, read data held back in %.1f%% of cycles, l2_prefetch_fill_rate",
                   name, real'(window.offered) / real'(window.cycles),
                   real'(window.taken) / real'(window.cycles),
                   real'(window.filled) / real'(window.cycles),
                   100.0 * real'(window.taken - window.filled) /
                       real'(window.taken > 0 ? window.taken : 1),
                   100.0 * real'(window.held_back) / real'(window.cycles)));
endtask

task automatic test_l2_prefetch_fill_rate();
  int cycles = 5000;
  fill_window_t half;
  fill_window_t full;
  fixed_memory();
  wait_sweep();

  prefetch_fill_window(LineW'(64'hB0_0000), 2, cycles, half);
  report_fill_window("one offered every 2 cycles", half);
  prefetch_fill_window(LineW'(64'hB1_0000), 1, cycles, full);
  report_fill_window("one offered every cycle", full);

  // Every prefetch offered at half rate is taken and fills, less two at each edge of the window
  if (half.taken != half.filled)
    test_fail($sformatf("%0d of %0d prefetches dropped at one every 2 cycles",
                        half.taken - half.filled, half.taken));
  if (half.filled < cycles / 2 - 4)
    test_fail($sformatf("%0d prefetches filled in %0d cycles at one every 2 cycles", half.filled,
                        cycles));
  // We read "up to one every two cycles" as within 4% of it, which also covers the edges
  if (real'(full.filled) / real'(cycles) < 0.48)
    test_fail($sformatf("%.3f filled prefetches a cycle at one offered every cycle",
                        real'(full.filled) / real'(cycles)));
endtask

// Unit-stride read misses on both ports, the prefetch port idle. Port 1's stream starts 512 lines
// further on, which flips bank bit 1, so the two ports use different banks at every step. The
// specification states the misses in flight and no rate, so only the peak is checked.
task automatic test_l2_stream_misses();
  int count = 4000;
  int target = Cfg.Banks * Cfg.Mshrs;
  longint start;
  longint cycles = 0;
  longint held_back = 0;
  longint sum = 0;
  longint memory_sum = 0;
  int peak = 0;
  int memory_peak = 0;
  fixed_memory();
  keep_log = 0;
  wait_sweep();
  for (int index = 0; index < count; index++) begin
    upstream[0].read(LineW'(64'hC0_0000 + index));
    upstream[1].read(LineW'(64'hC8_0200 + index));
  end
  start = cycle;
  while (!upstream[0].idle() || !upstream[1].idle()) begin
    int misses;
    @(negedge clk);
    cycles++;
    if (mem_read_data_valid && !mem_read_data_ready) held_back++;
    misses = int'(memory.read_count - upstream[0].read_response_count -
                  upstream[1].read_response_count);
    sum += misses;
    memory_sum += memory.reads_out;
    if (misses > peak) peak = misses;
    if (memory.reads_out > memory_peak) memory_peak = memory.reads_out;
  end
  figure($sformatf("two unit-stride read-miss streams: %.3f lines a cycle, misses in flight %.1f on average and %0d at most (target %0d), memory reads outstanding %.1f on average, read data held back in %.1f%% of cycles, l2_stream_misses",
                   real'(2 * count) / real'(cycles), real'(sum) / real'(cycles), peak, target,
                   real'(memory_sum) / real'(cycles), 100.0 * real'(held_back) / real'(cycles)));
  expect_count("memory reads of the streams", memory.read_count, 2 * count);
  if (peak < target) test_fail($sformatf("%0d misses in flight at most", peak));
endtask
