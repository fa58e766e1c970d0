task automatic test_corr_predict_train();
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] walk [$];
  logic [LineW-1:0] x, y, x_alias;
  int first_access, first_issue;
  int position;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  corr_static_row(1, 2);
  eng_sweep_done();
  set_exact(1);

  // Y shares X's set with another tag, X_ALIAS shares both set and tag with X, and all of them
  // sit in one L2 set with the chain, so every pass misses. Adding 2,047 to line bits 31:11
  // or 45:32 leaves the remainder modulo 2,047 as it was.
  corr_chain(line_of(52'h0_8000_0000) + 46'h15, 37, chain);
  position = rng.range(4, 30);
  x = chain[position];
  y = x + (LineW'(CorrModulus) << 11);
  x_alias = x + (LineW'(CorrModulus) << 32);
  if (corr_slot(
          y
      ) != corr_slot(
          x
      ) || corr_tag(
          y
      ) == corr_tag(
          x
      ) || corr_slot(
          x_alias
      ) != corr_slot(
          x
      ) || corr_tag(
          x_alias
      ) != corr_tag(
          x
      ))
    test_fail("the lines of one set are built wrong");
  foreach (chain[i])
    if (i != position && corr_slot(chain[i]) == corr_slot(x))
      test_fail("a chain line shares the set under test");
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
