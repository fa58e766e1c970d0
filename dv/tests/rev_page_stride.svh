// Prefetch hits over accesses of the passes after the first, from the training port
longint rev_pass_accesses;
longint rev_pass_first;  // accesses of the first pass, 0 while not counting
longint rev_pass_misses;
longint rev_pass_hits;

always @(negedge clk) begin
  if (rst_ni && l2 != null && rev_pass_first > 0) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (!train[lane].valid) continue;
      rev_pass_accesses++;
      if (rev_pass_accesses <= rev_pass_first) continue;
      if (train[lane].kind == AccMiss) rev_pass_misses++;
      if (train[lane].kind == AccPfHit) rev_pass_hits++;
    end
  end
end

// A column walk at a 4 KiB pitch, one access every fourth cycle. The correlation engine lets an
// access at distance 16 leave every third cycle, so its intake FIFO keeps no backlog.
task automatic rev_column_run(input string name, input int unsigned ctrl, input bit exact,
                              input int rows, input int passes, output longint later,
                              output longint misses, output longint hits);
  localparam logic [PcW-1:0] ColumnPc = 64'h0000_0000_800C_0080;
  logic [PaW-1:0] column = 52'h0_5000_0000 + 52'h128;
  perf_fresh(60);
  reg_write(RegCtrl, ctrl);
  eng_sweep_done();
  set_exact(exact);
  rev_pass_accesses = 0;
  rev_pass_misses = 0;
  rev_pass_hits = 0;
  rev_pass_first = rows;
  for (int pass = 0; pass < passes; pass++)
    direct_sweep(ColumnPc, column, 4096, rows, 0, 4);
  wait_traffic_done();
  wait_idle();
  if (exact) check_exact_clean();
  set_exact(0);
  later = rev_pass_accesses - rows;
  misses = rev_pass_misses;
  hits = rev_pass_hits;
  rev_pass_first = 0;
  $display("run %s CTRL 0x%03h: later passes %0d accesses, %0d misses, %0d prefetch hits; taken stride %0d, stream %0d, spatial %0d, correlation %0d",
           name, ctrl, later, misses, hits, l2.source_taken[EngStride], l2.source_taken[EngStream],
           l2.source_taken[EngSpatial], l2.source_taken[EngCorr]);
endtask

task automatic test_rev_page_stride();
  localparam int Rows = 1024;
  localparam int Passes = 4;
  localparam real Target = 0.50;
  // region mode 4 KiB, every engine enabled and adaptive
  int unsigned ctrl = CtrlReset & ~32'h2;
  longint base_later, base_misses, base_hits, later, misses, hits;
  real coverage;

  watchdog_cycles = 2_000_000;

  // 1,024 rows 4 KiB apart put 32 lines in each of 32 L2 sets, so every pass misses
  rev_column_run("disabled", ctrl & ~32'h1, 0, Rows, Passes, base_later, base_misses,
                 base_hits);
  if (base_misses < base_later * 9 / 10)
    test_fail($sformatf("the disabled later passes missed %0d of %0d times", base_misses,
                        base_later));

  rev_column_run("every engine", ctrl, 1, Rows, Passes, later, misses, hits);
  coverage = perf_ratio(hits, base_misses);
  $display("figure: rev_page_stride %0d rows at 4 KiB, %0d passes: later-pass coverage %0.3f (%0d prefetch hits over %0d misses of the disabled run), target %0.2f",
           Rows, Passes, coverage, hits, base_misses, Target);
  if (l2.source_taken[EngCorr] == 0) test_fail("the correlation engine issued nothing");
  if (coverage < Target)
    test_fail($sformatf("later-pass coverage %0.3f, below %0.2f", coverage, Target));
endtask
