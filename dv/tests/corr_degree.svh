task automatic test_corr_degree();
  logic [LineW-1:0] first_order[$];
  logic [LineW-1:0] second_order[$];
  // degree of each pass, and which order it walks
  int degrees[5] = '{2, 2, 1, 8, 2};
  bit second[5] = '{0, 1, 0, 1, 0};
  int first_access, first_issue;

  l2.memory_latency = 30;
  engine_alone(EngCorr, 0);
  eng_sweep_done();
  set_exact(1);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();

  // two orders of one set of lines give every entry a second successor
  corr_chain(line_of(52'h0_8300_0000) + 46'h47, 40, first_order);
  second_order = first_order;
  for (int i = second_order.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    logic [LineW-1:0] swap = second_order[i];
    second_order[i] = second_order[j];
    second_order[j] = swap;
  end

  foreach (degrees[p]) begin
    corr_static_row(1, degrees[p]);
    if (second[p]) corr_walk(second_order);
    else corr_walk(first_order);
    wait_idle();
  end
  corr_check("degrees 2, 2, 1, 8 and 2", first_access, first_issue);
endtask
