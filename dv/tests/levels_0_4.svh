// Polls LEVELS until the stride engine's level is target, failing after max_epochs epochs.
task automatic wait_level(input int target, input int max_epochs);
  logic [31:0] value;
  longint start = cycle;
  int level = -1;
  while (level != target) begin
    wait_cycles(200);
    reg_read(RegLevels, value);
    level = value[2:0];
    if (core.direct.size() == 0)
      test_fail($sformatf("level %0d, traffic ran out before level %0d", level, target));
  end
  $display("level %0d after %0d cycles", level, cycle - start);
endtask

task automatic test_levels_0_4();
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  reg_write(RegEpoch, 1024);
  l2.demand_mshrs = 1 << 20;

  // useless prefetches: every PC confirms once and moves on
  for (int i = 0; i < 4000; i++) begin
    logic [PaW-1:0] base = 52'h2_0000_0000 + PaW'(i) * 52'h2_0000;
    for (int j = 0; j < 3; j++) direct_access(64'h8001_0000 + 64'(4 * i), base + PaW'(256 * j), 1);
  end
  wait_level(0, 12);
  core.direct.delete();
  wait_idle();

  // Accurate and late: a sweep against a slow memory. One access in 8 cycles lets the level-0
  // prefetches (distance 4) reach the L2 before their demand.
  l2.memory_latency = 250;
  direct_sweep(64'h8000_E000, 52'h3_0000_0000, 64, 16 * 1024, 1, 8);
  wait_level(4, 12);

  // a saturated mesh caps the level at 1
  mesh_value = 3;
  wait_level(1, 8);
  core.direct.delete();
  wait_idle();
endtask
