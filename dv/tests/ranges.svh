task automatic ranges_phase(input int phase, input int distance, input int degree,
                            input int cap);
  logic [31:0] value;
  logic [PaW-1:0] base = 52'h1_0000_0000 + PaW'(phase) * 52'h100_0000;

  reg_write(reg_eng_static(0), row(distance, degree, 1));
  reg_write(RegIssue, issue_value(cap, 1, 4));
  max_lead = -1;
  l2.max_held = 0;
  cap_check = cap;
  direct_sweep(64'h8000_B000 + 64'(phase * 4), base, 64, 400, 1, 2);
  while (core.direct.size() > 0) begin
    wait_cycles(23);
    read_status(value);
    if (value[5:0] > cap) test_fail($sformatf("%0d in flight with cap %0d", value[5:0], cap));
  end
  wait_idle();
  cap_check = 0;
  $display("distance %0d degree %0d cap %0d: lead %0d lines, most held %0d", distance, degree,
           cap, max_lead, l2.max_held);
  if (max_lead > distance)
    test_fail($sformatf("prefetch %0d lines ahead with distance %0d", max_lead, distance));
  // with degree 1 the run-ahead stays at one line, so the demand overtakes every prefetch
  if (degree >= 2 && distance >= 8 && max_lead < 1) test_fail("no prefetch ahead of the sweep");
  if (l2.max_held > cap) test_fail($sformatf("%0d held with cap %0d", l2.max_held, cap));
  if (cap == 48 && degree == 8 && distance == 64 && max_lead < 32)
    test_fail($sformatf("lead of %0d lines only with distance 64", max_lead));
endtask

task automatic test_ranges();
  int settings[8][3] = '{'{1, 1, 48}, '{64, 8, 48}, '{1, 8, 48}, '{64, 1, 48},
                         '{1, 1, 1}, '{64, 8, 1}, '{16, 4, 1}, '{64, 8, 2}};
  reg_write(RegCtrl, CtrlReset & ~ctrl_adaptive(EngStride) & ~ctrl_enable(EngStream));
  foreach (settings[i]) ranges_phase(i, settings[i][0], settings[i][1], settings[i][2]);
endtask
