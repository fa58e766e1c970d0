// An ascending stream over lines of which some runs are already in the L2. Hits never reach
// the engine, so after a run the next miss lands further from the tracker's last line.
// With distance 4 a run of up to six lines puts that miss past the head but inside the window,
// where it moves the head and the stream goes on. With the reset rows (distance 16) a run of up
// to fourteen lines leaves the miss behind the head, outside the window, and the head rule
// keeps the match.
task automatic dr4_hits_phase(input string name, input logic [LineW-1:0] first,
                              input int longest_run, output real coverage, output int runs);
  localparam int Lines = 480;
  bit warm[Lines];
  logic [LineW-1:0] cold[$];
  int i = 8;

  // runs of warm lines between stretches of at least 8 cold lines
  runs = 0;
  while (i < Lines - 8) begin
    int run = rng.range(1, longest_run);
    for (int k = 0; k < run && i + k < Lines; k++) warm[i+k] = 1;
    runs++;
    i += run + rng.range(8, 16);
  end

  reg_write(RegCtrl, CtrlReset & ~32'h1);
  for (int k = 0; k < Lines; k++)
    if (warm[k]) direct_access(64'h8002_9208, addr_of(first + LineW'(k)), 1);
  wait_idle();

  stream_alone(name == "reset rows");
  stream_sweep(first, 1, Lines, 1, 6, 64'h8002_9000);
  wait_idle();

  // The first miss past a run and the line after it are left out, because the head may have
  // to move to the miss before anything beyond it is proposed.
  for (int k = 10; k < Lines; k++)
    if (!warm[k] && !warm[k-1] && !warm[k-2]) cold.push_back(first + LineW'(k));
  coverage = stream_coverage(cold);
endtask

task automatic test_dr4_scattered_hits();
  real coverage[2];
  int runs[2];

  l2.memory_latency = 30;
  set_exact(1);
  reg_write(reg_eng_static(EngStream), row(4, 4, 1));
  dr4_hits_phase("distance 4", line_of(52'h0_5600_0000), 6, coverage[0], runs[0]);
  dr4_hits_phase("reset rows", line_of(52'h0_5640_0000), 14, coverage[1], runs[1]);
  $display("figure: dr4_scattered_hits coverage of cold lines past each run of hits: %0.3f with distance 4 (%0d runs of up to 6), %0.3f with the reset rows (%0d runs of up to 14)",
           coverage[0], runs[0], coverage[1], runs[1]);
  foreach (coverage[p])
    if (coverage[p] < PerfCoverageTarget)
      test_fail($sformatf("coverage %0.3f after runs of hits, target %0.2f", coverage[p],
                          PerfCoverageTarget));
endtask
