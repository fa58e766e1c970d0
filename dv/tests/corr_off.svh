task automatic test_corr_off();
  int unsigned corr_on = ((CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(EngCorr)) &
                         ~ctrl_adaptive(EngCorr);
  logic [LineW-1:0] chain[$];
  logic [LineW-1:0] half[2][$];
  int first_access, first_issue;
  longint issued_before;
  logic [31:0] value;

  l2.memory_latency = 30;
  reg_write(RegCtrl, corr_on);
  corr_static_row(1, 2);
  eng_sweep_done();
  set_exact(1);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();

  corr_chain(line_of(52'h0_8400_0000) + 46'h59, 40, chain);
  foreach (chain[i]) half[i < 20 ? 0 : 1].push_back(chain[i]);
  corr_walk(chain);
  wait_idle();

  // a pass with the engine disabled trains nothing and leaves the history as it was
  reg_write(RegCtrl, corr_on & ~ctrl_enable(EngCorr));
  eng_corr_on = 0;
  issued_before = eng_issued_by[EngCorr];
  corr_walk(chain);
  wait_idle();
  if (eng_issued_by[EngCorr] != issued_before)
    test_fail("correlation requests while the engine was disabled");
  reg_write(RegCtrl, corr_on);
  eng_corr_on = 1;
  corr_walk(chain);
  wait_idle();

  // the global enable cleared for the second half of a pass
  corr_walk(half[0]);
  wait_idle();
  reg_write(RegCtrl, corr_on & ~32'h1);
  eng_corr_on = 0;
  corr_walk(half[1]);
  wait_idle();
  reg_write(RegCtrl, corr_on);
  eng_corr_on = 1;
  corr_walk(chain);
  wait_idle();

  corr_check("passes with the engine and the global enable off", first_access, first_issue);
  reg_read(cnt_eng(EngCorr, CntIntakeDrop), value);
  if (value != 0) test_fail($sformatf("%0d intake drops counted while disabled", value));
endtask
