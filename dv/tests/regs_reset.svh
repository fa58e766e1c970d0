// Every register and counter at its reset value, after power-up and after a reset with traffic.
task automatic regs_expect_reset_values(input string where);
  logic [31:0] value;
  int unsigned reset_value[int unsigned];

  reset_value[RegId] = IdValue;
  reset_value[RegHwcfg] = EnginesBuiltMask;
  reset_value[RegCtrl] = CtrlReset;
  reset_value[RegCmd] = 0;
  reset_value[RegLevels] = LevelsReset;
  reset_value[RegIssue] = IssueReset;
  reset_value[RegAge] = AgeReset;
  reset_value[RegEpoch] = EpochReset;
  reset_value[RegFbthr] = FbthrReset;
  reset_value[RegFbctl] = FbctlReset;
  reset_value[RegMeshceil] = MeshceilReset;
  reset_value[RegStride] = StrideReset;
  reset_value[RegStream] = StreamReset;
  for (int engine = 0; engine < NumEngines; engine++) begin
    reset_value[reg_eng_static(engine)] = RowStaticReset;
    for (int level = 0; level < NumLevels; level++)
    reset_value[reg_eng_level(engine, level)] = row_reset_engine(engine, level);
    for (int index = 0; index < NumEngCounters; index++) reset_value[cnt_eng(engine, 4*index)] = 0;
    for (int index = 0; index < NumEpEngRegs; index++) reset_value[reg_epoch(engine, 4*index)] = 0;
  end
  for (int index = 0; index < NumGlobalCounters; index++) reset_value[CntDemand+4*index] = 0;
  reset_value[RegEpMiss] = 0;
  reset_value[RegEpPoll] = 0;
  reset_value[RegEpMesh] = 0;

  foreach (reset_value[addr]) begin
    reg_read(addr, value);
    if (value !== reset_value[addr])
      test_fail($sformatf(
                "%s: 0x%03h reads 0x%08h, reset value 0x%08h", where, addr, value, reset_value[addr]
                ));
  end

  // the sweep is still running, nothing is in flight
  reg_read(RegStatus, value);
  if (value !== 32'h1 << StatusSweepBit)
    test_fail($sformatf("%s: STATUS 0x%08h, expected the sweep bit alone", where, value));
endtask

task automatic test_regs_reset();
  regs_expect_reset_values("after power-up");

  // change every writable register and run traffic, then reset in the middle of it
  reg_write(RegCtrl, regs_ctrl('hF, 'h5, 0));
  reg_write(RegIssue, issue_value(7, 3, 1));
  reg_write(RegAge, age_value(3, 4000));
  reg_write(RegEpoch, 1024);
  reg_write(RegFbthr, 32'h0102_0304);
  reg_write(RegFbctl, 32'h0005_7001);
  reg_write(RegMeshceil, 32'h0000_0000);
  reg_write(RegStride, 3);
  reg_write(RegStream, stream_value(64, 1));
  for (int engine = 0; engine < NumEngines; engine++) regs_rows(engine, 3, 5, 0);
  regs_wait_sweep();
  reg_write(RegCtrl, CtrlReset);
  reg_write(RegEpoch, 1024);
  regs_mixed_traffic(2, 52'h7_0000_0000);
  wait_cycles(3000);

  // stale fill dones would count as spurious after the reset, so the L2 discards them
  l2.discard_stale = 1;
  core.direct.delete();
  wait_cycles(4);
  reset_dut(4);
  regs_expect_reset_values("after a reset with traffic");
  wait_idle();
endtask
