// Event cycles (closing edges) of the intake drops of one engine for the accesses recorded from
// first on, all of which leave inside the table sweep. A sweep drop counts at the leave and a
// full-FIFO drop at the port cycle. pops is the number of accesses the engine lets leave a cycle
// while its sweep runs.
function automatic void rev_flood_events(input int first, input int pops,
                                         output longint events[$], output int full_drops);
  longint fifo[$];
  longint when = eng_accesses[first].cycle;
  int next = first;
  events.delete();
  full_drops = 0;
  while (next < eng_accesses.size() || fifo.size() > 0) begin
    for (int k = 0; k < pops && fifo.size() > 0 && fifo[0] + 4 <= when; k++) begin
      void'(fifo.pop_front());
      events.push_back(when);
    end
    while (next < eng_accesses.size() && eng_accesses[next].cycle + 3 == when) begin
      if (fifo.size() >= 8) begin
        events.push_back(eng_accesses[next].cycle);
        full_drops++;
      end else fifo.push_back(eng_accesses[next].cycle);
      next++;
    end
    when++;
  end
endfunction

function automatic int rev_events_upto(input longint events[$], input longint when);
  int count = 0;
  foreach (events[i]) if (events[i] <= when) count++;
  return count;
endfunction

// A read whose access phase ends at when R returns every event of cycles up to R - 5 and may
// return those of R - 4 to R.
task automatic rev_flood_read(input string name, input int unsigned addr, input longint when,
                              input longint events[$]);
  logic [31:0] value;
  int low = rev_events_upto(events, when - 5);
  int high = rev_events_upto(events, when);
  rev_read_at(when, addr, value);
  $display("%s intake drops read at when %0d: %0d, allowed %0d to %0d", name, when, value, low,
           high);
  if (value < low || value > high)
    test_fail($sformatf("%s intake drops %0d at when %0d, expected %0d to %0d", name, value,
                        when, low, high));
endtask

task automatic test_rev_sweep_flood();
  localparam int Cycles = 100;
  localparam logic [PcW-1:0] FloodPc = 64'h0000_0000_800A_0000;
  logic [LineW-1:0] area = line_of(52'h3_0000_0000_0000);
  int unsigned spatial_addr = cnt_eng(EngSpatial, CntIntakeDrop);
  int unsigned corr_addr = cnt_eng(EngCorr, CntIntakeDrop);

  l2.demand_mshrs = 1 << 20;
  set_exact(1);
  for (int round = 0; round < 2; round++) begin
    longint first_edge;
    longint last_edge;
    int first;
    longint spatial_events[$];
    longint corr_events[$];
    int spatial_full, corr_full;
    logic [31:0] value;

    // The flood waits in the core during a reset, so that its first pair is presented in the
    // first cycle after it. Each access has a PC, a page and a spatial region of its own, so
    // the stride engine covers none of them and no spatial pair shares a region.
    wait_idle();
    core.hold = 1;
    @(negedge clk);
    rst_ni = 0;
    psel = 0;
    penable = 0;
    for (int i = 0; i < 2 * Cycles; i++)
      direct_access(FloodPc + 64'(16 * (i + 1000 * round)),
                    {area + LineW'(i + 2 * Cycles * round) * 64 + LineW'(rng.range(0, 31)),
                     6'h0}, 1);
    repeat (3) @(negedge clk);
    core.hold = 0;
    first = eng_accesses.size();
    @(negedge clk);
    rst_ni = 1;
    first_edge = cycle + 1;
    wait_traffic_done();
    wait_cycles(2);

    if (eng_accesses.size() - first != 2 * Cycles)
      test_fail($sformatf("%0d accesses recorded, %0d sent", eng_accesses.size() - first,
                          2 * Cycles));
    if (eng_accesses[first].cycle != first_edge)
      test_fail($sformatf("first access at when %0d, the first cycle after reset ends at %0d",
                          eng_accesses[first].cycle, first_edge));
    last_edge = eng_accesses[eng_accesses.size()-1].cycle;
    if (last_edge != first_edge + Cycles - 1)
      test_fail($sformatf("last access at when %0d, expected %0d", last_edge,
                          first_edge + Cycles - 1));
    for (int i = first; i < eng_accesses.size(); i++)
      if (eng_accesses[i].kind != AccMiss)
        test_fail($sformatf("flood access %0d was not a miss", i - first));

    // The spatial engine lets two accesses leave a cycle while its sweep runs, the correlation
    // engine one.
    rev_flood_events(first, 2, spatial_events, spatial_full);
    rev_flood_events(first, 1, corr_events, corr_full);

    // the first round reads the spatial counter five cycles after the last access, the second
    // the correlation counter
    if (round == 0) begin
      rev_flood_read("spatial", spatial_addr, last_edge + 5, spatial_events);
      rev_flood_read("correlation", corr_addr, last_edge + 7, corr_events);
    end else begin
      rev_flood_read("correlation", corr_addr, last_edge + 5, corr_events);
      rev_flood_read("spatial", spatial_addr, last_edge + 7, spatial_events);
    end

    // once the FIFOs are empty every access has been dropped and counted
    rev_check_counter("spatial after the flood", spatial_addr, value);
    if (value != spatial_events.size())
      test_fail($sformatf("spatial intake drops %0d, %0d accesses", value, spatial_events.size()));
    rev_check_counter("correlation after the flood", corr_addr, value);
    if (value != corr_events.size())
      test_fail($sformatf("correlation intake drops %0d, %0d accesses", value, corr_events.size()));
    $display("figure: rev_sweep_flood round %0d: %0d spatial intake drops (%0d at a full FIFO), %0d correlation intake drops (%0d at a full FIFO)",
             round, spatial_events.size(), spatial_full, corr_events.size(), corr_full);
  end
endtask
