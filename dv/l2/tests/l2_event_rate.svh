// L2-8 at the L2 alone: prefetches of new lines at the port's full rate over every bank, with
// demand reads that use them and read hits beside them. No event may be lost, and the rates
// are reported.
task automatic test_l2_event_rate();
  int count = 4000;
  longint start;
  longint fills_before;
  longint events_before;
  longint span;
  longint worst = 0;
  memory.read_latency_min = 60;
  memory.read_latency_max = 60;
  wait_sweep();
  for (int bank = 0; bank < Cfg.Banks; bank++) warm_lines(bank, 16);
  for (int port = 0; port < NumPorts; port++) upstream[port].keep_completions = 1;

  for (int index = 0; index < count; index++)
    prefetcher.prefetch(LineW'(64'h20_0000 + index), FillL2, engine_e'(index % 4));
  for (int index = 0; index < count / 4; index++) begin
    upstream[0].read(hit_line(index % Cfg.Banks, index % 16));
    upstream[0].gap(3);
    upstream[1].read(LineW'(64'h20_0000 + 4 * index));
    upstream[1].gap(3);
  end
  start = cycle;
  fills_before = memory.read_count;
  events_before = event_cycles;
  while (!prefetcher.idle()) @(negedge clk);
  span = cycle - start;
  wait_done();
  foreach (upstream[0].completions[i])
    if (upstream[0].completions[i].latency > worst) worst = upstream[0].completions[i].latency;
  figure($sformatf("prefetch reads a cycle with the prefetch port always valid: %.3f, events a cycle %.3f, l2_event_rate",
                   real'(memory.read_count - fills_before) / real'(span),
                   real'(event_cycles - events_before) / real'(span)));
  figure($sformatf("read hit latency beside the prefetch flood: at most %0d cycles, l2_event_rate",
                   worst));
endtask
