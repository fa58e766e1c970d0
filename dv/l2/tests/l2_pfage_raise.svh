// PFAGE raised from 1 while aged prefetches wait in bank 0. Both ports send read misses to the
// bank and hold their responses, so a fill that cannot reserve its response entries takes every
// slot ahead of the aged head. The new limit comes from +pfage= or the seed.
function automatic longint fill_done_cycle(line_t line);
  foreach (events[i])
    if (events[i].kind == FbFillDone && events[i].line == line) return events[i].cycle;
  return -1;
endfunction

task automatic test_l2_pfage_raise();
  int unsigned bank = 0;
  int limit;
  int waited = rng.range(17, 36);
  int reads = 600;
  line_t lines[3];
  longint taken_before;
  longint first_taken;
  longint written;
  longint last_request;
  longint start;
  int stalled = 0;
  int late = 0;
  if (!$value$plusargs("pfage=%d", limit)) limit = rng.range(2, 4001);
  wait_sweep();
  reg_write(RegPfage, 1);

  // STALLED BANK
  for (int port = 0; port < NumPorts; port++) upstream[port].rsp_throttle.force_low = 1;
  for (int index = 0; index < reads; index++)
    upstream[index % 2].read(line_at(bank, index % Cfg.SetsPerBank,
                                     'hE00 + index / Cfg.SetsPerBank));
  start = cycle;
  while (stalled < 32) begin
    @(negedge clk);
    stalled = mem_read_data_valid && !mem_read_data_ready ? stalled + 1 : 0;
    if (cycle - start > 10_000) test_fail("read data was never held back behind bank 0's fills");
  end

  // QUEUED PREFETCHES
  // A random offset moves the prefetches' writes against the age tick, so that a raise to 2
  // finds the head at age 1 in some seeds and at age 2 in others.
  wait_cycles(rng.range(0, 15));
  taken_before = prefetcher.taken_count;
  foreach (lines[i]) begin
    lines[i] = line_at(bank, 300 + i, 'hF20);
    prefetcher.prefetch(lines[i], FillL2, engine_e'(i), 2);
  end
  while (prefetcher.taken_count == taken_before) @(negedge clk);
  first_taken = prefetch_taken_cycle;

  // The access phase ends three edges after the call, so the write lands waited cycles after
  // the first prefetch was taken.
  wait_cycles(waited - 3);
  reg_write(RegPfage, limit);
  written = cycle;
  wait_cycles(rng.range(0, 16));
  for (int port = 0; port < NumPorts; port++) upstream[port].rsp_throttle.force_low = 0;
  wait_responses();
  last_request = req_taken_cycle[0] > req_taken_cycle[1] ? req_taken_cycle[0] : req_taken_cycle[1];
  wait_done();
  wait_idle();
  $display("PFAGE 1 to %0d at cycle %0d, %0d cycles after the first prefetch was taken, last read taken at %0d",
           limit, written, written - first_taken, last_request);

  foreach (lines[i]) begin
    longint taken = prefetch_taken_at.exists(lines[i]) ? prefetch_taken_at[lines[i]] : -1;
    longint done = fill_done_cycle(lines[i]);
    $display("prefetch %h taken at %0d, fill done at %0d, memory reads %0d", lines[i], taken,
             done, reads_of(lines[i]));
    expect_count($sformatf("fill dones of prefetch %h", lines[i]),
                 count_events(FbFillDone, lines[i]), 1);
    if (done > written + 8) late++;

    // A head below the new limit issues at the lowest priority, so not while a read of bank 0
    // waits at a port. Eight cycles cover a drop that issued before the write.
    if (taken + 16 * (limit - 1) + 1 > last_request && done > written + 8 && done <= last_request)
      test_fail($sformatf("prefetch %h below the age limit had its fill done at cycle %0d, before the last read of its bank was taken at %0d",
                          lines[i], done, last_request));
  end
  if (late == 0) test_fail("no prefetch was still queued when PFAGE changed");
endtask
