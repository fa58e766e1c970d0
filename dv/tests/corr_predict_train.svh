task automatic test_corr_predict_train();
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] walk[$];
  logic [LineW-1:0] x, y, x_alias;
  int first_access, first_issue;
  int position;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  corr_static_row(1, 2);
  eng_sweep_done();
  set_exact(1);

  // Y shares X's index with another tag, X_ALIAS shares both index and tag with X, and all
  // of them sit in one L2 set with the chain, so every pass misses. Flipping the bits of
  // x^k * P(x) leaves the remainder as it was.
  corr_chain(line_of(52'h0_8000_0000) + 46'h15, 37, chain);
  position = rng.range(4, 30);
  x = chain[position];
  y = x ^ (46'h1053 << 12);
  x_alias = x ^ (46'h1053 << 24);
  if (corr_index(y) != corr_index(x) || corr_tag(y) == corr_tag(x) ||
      corr_index(x_alias) != corr_index(x) || corr_tag(x_alias) != corr_tag(x))
    test_fail("the lines of one index are built wrong");
  foreach (chain[i])
    if (i != position && corr_index(chain[i]) == corr_index(x))
      test_fail("a chain line shares the index under test");
  foreach (chain[i]) begin
    walk.push_back(chain[i]);
    if (i == position) walk = {walk, y, x_alias};
  end

  first_access = eng_accesses.size();
  first_issue = eng_issues.size();
  for (int pass = 0; pass < 3; pass++) begin
    corr_walk(walk);
    wait_idle();
  end
  corr_check("three passes over X, Y and X_ALIAS", first_access, first_issue);
endtask
