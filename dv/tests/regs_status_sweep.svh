// STATUS bit 8 against the sweep windows: cycles 0 to 2,047 after reset, and f to f + 2,047
// after a flush that acts in cycle f, the cycle after the CMD write. Reads are spread over each
// window and packed around its end.
localparam int RegsSweepCycles = 2048;  // both sweeps

task automatic regs_check_sweep_window(input string where, input longint first,
                                       input longint stop_after);
  logic [31:0] value;
  longint index;
  forever begin
    reg_read(RegStatus, value);
    index = cycle - first;
    if (value[StatusSweepBit] !== (index >= 0 && index < RegsSweepCycles))
      test_fail($sformatf("%s: STATUS 0x%08h in sweep cycle %0d", where, value, index));
    if (index >= stop_after) break;
    if (index < RegsSweepCycles - 40) wait_cycles(rng.range(0, 300));
  end
endtask

task automatic test_regs_status_sweep();
  logic [31:0] value;
  longint first, write_cycle;
  longint accesses;

  // after reset, with spatial and correlation traffic that the sweep must drop
  reset_dut(3);
  first = cycle + 1;
  reg_write(RegCtrl, regs_ctrl((1 << EngSpatial) | (1 << EngCorr), 0));
  regs_stream_traffic(52'h9_8000_0000, 400, 1, 4);
  regs_check_sweep_window("after reset", first, RegsSweepCycles + 40);
  wait_idle();
  accesses = regs_demand;
  reg_read(cnt_eng(EngSpatial, CntIntakeDrop), value);
  if (value != accesses)
    test_fail($sformatf(
              "spatial intake drops %0d for %0d accesses during the sweep", value, accesses));
  reg_read(cnt_eng(EngCorr, CntIntakeDrop), value);
  if (value != accesses)
    test_fail($sformatf(
              "correlation intake drops %0d for %0d misses during the sweep", value, accesses));
  if (regs_issued_by[EngSpatial] + regs_issued_by[EngCorr] != 0)
    test_fail("requests issued from accesses dropped by the sweep");

  // after a flush, then a second flush inside that sweep
  reg_write(RegCmd, CmdFlush);
  write_cycle = cycle;
  regs_check_sweep_window("after a flush", write_cycle + 1, 1500);
  reg_write(RegCmd, CmdFlush);
  write_cycle = cycle;
  regs_check_sweep_window("after a flush during the sweep", write_cycle + 1, RegsSweepCycles + 40);
endtask
