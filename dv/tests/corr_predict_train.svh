task automatic test_corr_predict_train();
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] walk [$];
  logic [LineW-1:0] x, y, x_alias;
  int first_access, first_issue;
  int position;
  bit same_set;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  corr_static_row(1, 2);
  eng_sweep_done();
  set_exact(1);

  // Y shares X's set with another tag, X_ALIAS shares both set and tag with X, and all of them
  // sit in one L2 set with the chain, so every pass misses. X is a chain line whose set no
  // other chain line takes, Y is found by stepping 128 KiB at a time, and X_ALIAS lies 2^32
  // lines on, where the product is the same.
  corr_chain(line_of(52'h0_8000_0000) + 46'h15, 37, chain);
  position = -1;
  for (int tries = 0; tries < 100 && position < 0; tries++) begin
    int candidate = rng.range(4, 30);
    bit shared = 0;
    foreach (chain[i])
    if (i != candidate && corr_slot(chain[i]) == corr_slot(chain[candidate])) shared = 1;
    if (!shared) position = candidate;
  end
  if (position < 0) test_fail("every chain line shares its set with another");
  x = chain[position];
  y = x;
  for (int step = 64; step < 1 << 20 && y == x; step++)
    if (corr_slot(x + LineW'(step) * 46'h800) == corr_slot(x)) y = x + LineW'(step) * 46'h800;
  x_alias  = x + (LineW'(1) << 32);
  same_set = corr_slot(y) == corr_slot(x) && corr_slot(x_alias) == corr_slot(x);
  if (!same_set || y == x || corr_tag(y) == corr_tag(x) || corr_tag(x_alias) != corr_tag(x))
    test_fail("the lines of one set are built wrong");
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
