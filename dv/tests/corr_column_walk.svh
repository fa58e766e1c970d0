// A column of 2,048 rows 64 KiB apart, walked four times with the correlation engine alone at a
// static distance of 16. The rows lie 1,024 lines apart, and way 0 gives each of them an entry
// of its own, because its index folds line bits 21:11 onto the low bits. Every row is then
// proposed once in each pass after the first, the first 16 rows of a pass by the last 16 of the
// pass before. The rows fall in two L2 sets, so every pass misses without prefetching.
task automatic corr_column_run(input string name, input bit enabled, input int rows,
                               input int passes, output longint issued[logic [LineW-1:0]],
                               output longint misses, output longint hits);
  localparam logic [PcW-1:0] ColumnPc = 64'h0000_0000_800C_00C0;
  localparam longint Pitch = 64 * 1024;
  logic [PaW-1:0] column = 52'h0_6000_0000 + 52'h1A8;
  int unsigned ctrl = ((CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(
      EngCorr
  )) & ~ctrl_adaptive(
      EngCorr
  );
  int first_issue;
  perf_fresh(30);
  reg_write(RegCtrl, enabled ? ctrl : ctrl & ~32'h1);
  corr_static_row(16, 1);
  eng_sweep_done();
  set_exact(enabled);
  first_issue = eng_issues.size();
  rev_pass_accesses = 0;
  rev_pass_misses = 0;
  rev_pass_hits = 0;
  rev_pass_first = rows;
  for (int pass = 0; pass < passes; pass++) direct_sweep(ColumnPc, column, Pitch, rows, 0, 4);
  wait_traffic_done();
  wait_idle();
  if (enabled) check_exact_clean();
  set_exact(0);
  misses = rev_pass_misses;
  hits = rev_pass_hits;
  rev_pass_first = 0;
  issued.delete();
  for (int row = 0; row < rows; row++) issued[line_of(column+PaW'(Pitch*row))] = 0;
  for (int i = first_issue; i < eng_issues.size(); i++)
    if (eng_issues[i].source == EngCorr) begin
      if (!issued.exists(eng_issues[i].line))
        test_fail($sformatf(
                  "%s: correlation request for line %h, not a row", name, eng_issues[i].line));
      else issued[eng_issues[i].line]++;
    end
  $display("run %s %s: later passes %0d misses, %0d prefetch hits, %0d correlation requests", name,
           enabled ? "enabled" : "disabled", misses, hits, eng_issued_by[EngCorr]);
endtask

task automatic test_corr_column_walk();
  localparam int Rows = 2048;
  localparam int Passes = 4;
  longint issued[logic [LineW-1:0]];
  longint base_misses, base_hits, misses, hits;
  int short_rows = 0;
  logic [LineW-1:0] rows[$];
  real coverage;

  watchdog_cycles = 2_000_000;
  corr_column_run("column 64 KiB", 0, Rows, Passes, issued, base_misses, base_hits);
  if (base_misses < (Passes - 1) * Rows * 9 / 10)
    test_fail($sformatf("the disabled later passes missed %0d times for %0d rows", base_misses, Rows
              ));
  corr_column_run("column 64 KiB", 1, Rows, Passes, issued, misses, hits);
  foreach (issued[line]) begin
    rows.push_back(line);
    if (issued[line] != Passes - 1) short_rows++;
  end
  coverage = perf_ratio(hits, base_misses);
  $display(
      "figure: corr_column_walk %0d rows at 64 KiB on %s, %0d passes: %0d rows proposed in every later pass, later-pass coverage %0.3f (%0d prefetch hits over %0d misses of the disabled run)",
      Rows, corr_entries_text(rows), Passes, Rows - short_rows, coverage, hits, base_misses);
  if (short_rows != 0)
    test_fail($sformatf(
              "%0d of %0d rows not proposed once in each of the %0d later passes",
              short_rows,
              Rows,
              Passes - 1
              ));
endtask
