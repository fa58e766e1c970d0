task automatic test_corr_distance();
  logic [LineW-1:0] chain[$];
  int first_access, first_issue;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  eng_sweep_done();
  set_exact(1);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();

  // distance 1: each access names the next one
  corr_static_row(1, 1);
  corr_chain(line_of(52'h0_8100_0000) + 46'h21, 72, chain);
  for (int pass = 0; pass < 2; pass++) begin
    corr_walk(chain);
    wait_idle();
  end
  corr_check("distance 1", first_access, first_issue);

  // Distance 64: each access names the one 64 places later, across the end of a pass. The
  // history still holds the lines of the first chain when the second begins.
  corr_static_row(64, 1);
  corr_chain(line_of(52'h0_8200_0000) + 46'h33, 72, chain);
  for (int pass = 0; pass < 3; pass++) begin
    corr_walk(chain);
    wait_idle();
  end
  corr_check("distance 1, then 64", first_access, first_issue);
  if (eng_issued_by[EngCorr] < 72 + 72)
    test_fail($sformatf("only %0d correlation requests", eng_issued_by[EngCorr]));
endtask
