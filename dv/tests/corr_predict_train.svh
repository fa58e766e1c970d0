// Two lines of one L2 set that share both successor entries, found as a repeat among random
// lines of the set
task automatic corr_entry_pair(input logic [LineW-1:0] set_line, output logic [LineW-1:0] first,
                               output logic [LineW-1:0] second);
  logic [LineW-1:0] seen[int];
  forever begin
    logic [LineW-1:0] line = LineW'((longint'(rng.range(
        1, (1 << 21) - 1
    )) << 11)) | (set_line & LineW'(11'h7FF));
    int key = corr_row_of(0, line) * CorrRows + corr_row_of(1, line);
    if (seen.exists(key) && seen[key] != line) begin
      first  = seen[key];
      second = line;
      return;
    end
    seen[key] = line;
  end
endtask

task automatic test_corr_predict_train();
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] walk [$];
  logic [LineW-1:0] x, y, x_alias;
  int first_access, first_issue;
  int position;
  bit same_entries;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  corr_static_row(1, 2);
  eng_sweep_done();
  set_exact(1);

  // Y shares both of X's entries with other tags, so X takes way 0 and Y way 1, and X_ALIAS
  // lies 2^32 lines on, where both indices and tags repeat. All of them sit in one L2 set with
  // the chain, so every pass misses, and the other chain lines take entries of their own.
  corr_entry_pair(line_of(52'h0_8000_0000) + 46'h15, x, y);
  corr_spread_lines(x, x, 36, chain);
  position = rng.range(4, 30);
  chain.insert(position, x);
  x_alias = x + (LineW'(1) << 32);
  same_entries = 1;
  for (int way = 0; way < CorrWays; way++) begin
    if (corr_row_of(way, y) != corr_row_of(way, x) || corr_tag_of(way, y) == corr_tag_of(way, x))
      same_entries = 0;
    if (corr_row_of(way, x_alias) != corr_row_of(way, x) ||
        corr_tag_of(way, x_alias) != corr_tag_of(way, x))
      same_entries = 0;
  end
  if (!same_entries || y[10:0] != x[10:0]) test_fail("the lines of one entry are built wrong");
  foreach (chain[i]) begin
    walk.push_back(chain[i]);
    if (i == position) walk = {walk, y, x_alias};
  end

  first_access = eng_accesses.size();
  first_issue  = eng_issues.size();
  for (int pass = 0; pass < 3; pass++) begin
    corr_walk(walk);
    wait_idle();
  end
  corr_check("three passes over X, Y and X_ALIAS", first_access, first_issue);
endtask
