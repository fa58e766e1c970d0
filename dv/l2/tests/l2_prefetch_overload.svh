// L2-fill prefetches of absent lines offered at a steady rate against a 60-cycle memory, each line
// read 300 cycles after it was taken. Up to one filled prefetch every two cycles, no prefetch may
// be dropped and no read may wait for event space.
typedef struct {
  int per_mille;  // offered rate
  longint cycles;
  longint offered;
  longint taken;  // in the window
  longint filled;  // taken in the window and read from memory as prefetches
  longint taken_all;  // with the one taken after the window
  longint dropped;
  longint fill_dones_wrong;  // prefetches without exactly one fill done
  longint reads;
  longint misses;  // reads that made a demand memory read
  longint waiting;  // hits later than the arbitration allows
  longint worst;  // latest hit, first cycle offered to valid response
  longint worst_excess;  // cycles beyond the allowance
  longint port_waits;  // cycles with a read offered and request ready low
} overload_rate_t;

typedef struct {
  line_t line;
  longint due;  // falling edge at which the read is queued
} overload_read_t;

typedef struct {
  int port;
  line_t line;
  longint taken;
  longint waited;  // cycles offered before the transfer
  longint valid_at;
  longint allowance;
} overload_hit_t;

// Cycles a hit may take from the cycle it is first offered. Beyond the stated 8, each fill of its
// bank with read data near the read may take its slot and empty the third slot after it, the other
// port may win the bank once, older reads may hold the response port, and the read waits behind
// its own port's previous read for as long as that one was allowed.
function automatic longint overload_allowance(overload_hit_t hit, overload_hit_t previous,
                                              ref longint data_edges[int][$],
                                              ref overload_hit_t hits[NumPorts][$]);
  int unsigned bank = bank_of(hit.line);
  longint offered = hit.taken - hit.waited;
  longint allowance = 8;
  longint previous_end;
  foreach (data_edges[bank][index])
    if (data_edges[bank][index] >= offered - 4 && data_edges[bank][index] <= hit.taken + 8)
      allowance += 2;
  foreach (hits[1-hit.port][index])
    if (hits[1-hit.port][index].taken == hit.taken &&
        bank_of(hits[1-hit.port][index].line) == bank)
      allowance++;
  foreach (hits[hit.port][index])
    if (hits[hit.port][index].taken < hit.taken &&
        hits[hit.port][index].valid_at >= hit.taken + 8 &&
        hits[hit.port][index].valid_at < hit.valid_at)
      allowance++;
  if (previous.taken >= 0) begin
    previous_end = previous.taken - previous.waited + previous.allowance;
    if (previous.valid_at < previous_end) previous_end = previous.valid_at;
    if (previous_end - offered - 7 > 0) allowance += previous_end - offered - 7;
  end
  return allowance;
endfunction

task automatic prefetch_overload_rate(input int per_mille, input line_t first,
                                      output overload_rate_t result);
  int cycles = 6000;
  int next_line = 0;
  longint start;
  longint events_before = events.size();
  longint prefetch_reads_of[line_t];
  longint demand_reads_of[line_t];
  longint port_wait_of[line_t];
  longint fill_dones_of[line_t];
  longint data_edges[int][$];
  overload_hit_t hits[NumPorts][$];
  line_t taken_lines[$];
  overload_read_t reads_due[$];

  result = '{default: 0};
  result.per_mille = per_mille;
  result.cycles = cycles;
  for (int port = 0; port < NumPorts; port++) begin
    upstream[port].keep_completions = 1;
    upstream[port].completions.delete();
  end
  start = cycle;

  // WINDOW AND DRAIN
  // Each step samples the handshakes of the edge that follows its falling edge
  while (cycle - start < cycles || reads_due.size() > 0 || !stimulus_idle()) begin
    longint step = cycle - start;
    @(negedge clk);

    // offer
    if (step < cycles) begin
      longint due = (step + 1) * per_mille / 1000;
      while (result.offered < due) begin
        line_t line = first + LineW'(next_line);
        prefetcher.prefetch(line, FillL2, engine_e'(line[1:0]), 2);
        next_line++;
        result.offered++;
      end
    end else if (step == cycles) begin
      prefetcher.clear();
    end

    // taken prefetches
    if (prefetch_valid && prefetch_ready) begin
      taken_lines.push_back(prefetch.line);
      if (step < cycles) result.taken++;
      // queued now, the read is valid for the edge 300 after the take
      reads_due.push_back('{prefetch.line, cycle + 299});
    end

    // reads of taken lines
    while (reads_due.size() > 0 && reads_due[0].due <= cycle) begin
      upstream[int'(reads_due[0].line[0])].read(reads_due[0].line);
      void'(reads_due.pop_front());
    end

    // memory reads and read data
    if (mem_read_req_valid && mem_read_req_ready) begin
      if (mem_read_req.kind == MemPrefetch) prefetch_reads_of[mem_read_req.line]++;
      else if (mem_read_req.kind == MemDemand) demand_reads_of[mem_read_req.line]++;
    end
    if (mem_read_data_valid && mem_read_data_ready)
      data_edges[mem_bank(mem_read_data.id)].push_back(cycle + 1);

    // reads held at a request port
    for (int port = 0; port < NumPorts; port++)
      if (req_valid[port] && !req_ready[port]) begin
        port_wait_of[req[port].addr[PaW-1:LineOffW]]++;
        result.port_waits++;
      end
  end
  wait_idle();

  // PREFETCHES
  for (int index = int'(events_before); index < events.size(); index++)
    if (events[index].kind == FbFillDone) fill_dones_of[events[index].line]++;
  result.taken_all = taken_lines.size();
  foreach (taken_lines[index]) begin
    line_t line = taken_lines[index];
    if (!prefetch_reads_of.exists(line)) result.dropped++;
    else if (index < result.taken) result.filled++;
    if (!fill_dones_of.exists(line) || fill_dones_of[line] != 1) result.fill_dones_wrong++;
  end

  // READS
  // In the order taken, so that each read knows what the read ahead of it was allowed
  for (int port = 0; port < NumPorts; port++)
    foreach (upstream[port].completions[index]) begin
      completion_t done = upstream[port].completions[index];
      overload_hit_t hit;
      result.reads++;
      if (demand_reads_of.exists(done.line)) begin
        result.misses++;
        continue;
      end
      hit.port = port;
      hit.line = done.line;
      hit.taken = done.taken;
      hit.waited = port_wait_of.exists(done.line) ? port_wait_of[done.line] : 0;
      hit.valid_at = done.taken + done.latency;
      hits[port].push_back(hit);
    end
  for (int port = 0; port < NumPorts; port++) begin
    overload_hit_t previous;
    previous.taken = -1;
    hits[port].sort(hit) with (hit.taken);
    foreach (hits[port][index]) begin
      longint spent = hits[port][index].valid_at - hits[port][index].taken +
          hits[port][index].waited;
      hits[port][index].allowance = overload_allowance(hits[port][index], previous, data_edges,
                                                       hits);
      previous = hits[port][index];
      if (spent > result.worst) result.worst = spent;
      if (spent > hits[port][index].allowance) begin
        result.waiting++;
        if (spent - hits[port][index].allowance > result.worst_excess)
          result.worst_excess = spent - hits[port][index].allowance;
      end
    end
  end
endtask

task automatic test_l2_prefetch_overload();
  int rates[5] = '{300, 400, 500, 600, 1000};
  overload_rate_t results[5];
  string problems = "";
  memory.read_latency_min = 60;
  memory.read_latency_max = 60;
  memory.oldest_first = 1;
  wait_sweep();

  foreach (rates[index]) begin
    overload_rate_t result;
    prefetch_overload_rate(rates[index], LineW'(64'hE0_0000 + 64'(index) * 64'h1_0000), result);
    results[index] = result;
    figure($sformatf("prefetch overload, offered %.3f a cycle: taken %.3f, filled %.3f, dropped %0d of %0d, reads not hit %0d of %0d, reads waiting %0d (latest hit %0d cycles, %0d beyond the arbitration allowed), request ready low under a read %0d cycles, l2_prefetch_overload",
                     real'(result.offered) / real'(result.cycles),
                     real'(result.taken) / real'(result.cycles),
                     real'(result.filled) / real'(result.cycles), result.dropped,
                     result.taken_all, result.misses, result.reads, result.waiting, result.worst,
                     result.worst_excess, result.port_waits));
  end

  // CHECKS
  // Reported together, so that a failure shows every rate that misses
  foreach (results[index]) begin
    overload_rate_t result = results[index];
    string rate = $sformatf("%.1f offered", real'(result.per_mille) / 1000.0);
    if (result.fill_dones_wrong != 0)
      problems = {problems, $sformatf("; %s: %0d prefetches without exactly one fill done", rate,
                                      result.fill_dones_wrong)};
    if (result.dropped != 0)
      problems = {problems, $sformatf("; %s: %0d of %0d prefetches dropped", rate,
                                      result.dropped, result.taken_all)};
    if (result.reads != result.taken_all)
      problems = {problems, $sformatf("; %s: %0d reads of %0d prefetched lines", rate,
                                      result.reads, result.taken_all)};
    if (result.misses != 0)
      problems = {problems, $sformatf("; %s: %0d of %0d reads missed", rate, result.misses,
                                      result.reads)};
    if (result.waiting != 0)
      problems = {problems, $sformatf("; %s: %0d reads waited, up to %0d cycles", rate,
                                      result.waiting, result.worst_excess)};
  end
  // We read "up to one every two cycles" as at least 0.48, as l2_prefetch_fill_rate does
  if (real'(results[4].filled) / real'(results[4].cycles) < 0.48)
    problems = {problems, $sformatf("; 1.0 offered: %.3f filled a cycle",
                                    real'(results[4].filled) / real'(results[4].cycles))};
  if (problems != "") test_fail(problems.substr(2, problems.len() - 1));
endtask
