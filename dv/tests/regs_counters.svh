// COUNTER CLEAR
// Clears during traffic are checked by the model, which allows either count for an event
// within 4 cycles of the clear. A clear in a quiet block must zero every counter and leave the
// epoch registers and LEVELS, which are not counters, as they were.
task automatic test_regs_counter_clear();
  logic [31:0] value;
  logic [31:0] epoch_before[int unsigned];
  int unsigned epoch_regs[$] = '{RegLevels, RegEpMiss, RegEpPoll, RegEpMesh};
  int levels[NumEngines];

  for (int engine = 0; engine < NumEngines; engine++)
    for (int index = 0; index < NumEpEngRegs; index++)
      epoch_regs.push_back(reg_epoch(engine, 4 * index));

  regs_wait_sweep();
  reg_write(RegEpoch, 1024);
  regs_mixed_traffic(6, 52'h8_0000_0000);
  for (int i = 0; i < 5; i++) begin
    wait_cycles(rng.range(300, 900));
    reg_write(RegCmd, CmdClearCounters);
  end
  wait_idle();
  regs_epoch_snapshot("before the clear", levels);
  foreach (epoch_regs[i]) reg_read(epoch_regs[i], epoch_before[epoch_regs[i]]);

  reg_write(RegCmd, CmdClearCounters);
  wait_cycles(2);
  for (int engine = 0; engine < NumEngines; engine++)
    for (int index = 0; index < NumEngCounters; index++) begin
      reg_read(cnt_eng(engine, 4 * index), value);
      if (value != 0)
        test_fail($sformatf("counter 0x%03h reads %0d after the clear",
                            cnt_eng(engine, 4 * index), value));
    end
  for (int index = 0; index < NumGlobalCounters; index++) begin
    reg_read(CntDemand + 4 * index, value);
    if (value != 0)
      test_fail($sformatf("counter 0x%03h reads %0d after the clear", CntDemand + 4 * index,
                          value));
  end
  foreach (epoch_before[addr]) begin
    reg_read(addr, value);
    if (value != epoch_before[addr])
      test_fail($sformatf("0x%03h changed from 0x%08h to 0x%08h at the counter clear", addr,
                          epoch_before[addr], value));
  end

  // counting starts again from zero
  regs_mixed_traffic(1, 52'h8_8000_0000);
  wait_idle();
  reg_read(CntDemand, value);
  if (value == 0 || value != apf_model_counter(CntDemand))
    test_fail($sformatf("demand accesses %0d after the clear, model %0d", value,
                        apf_model_counter(CntDemand)));
endtask

// COUNTER SATURATION
// The demand access counter is preloaded near 2^32 - 1 through a hierarchical force and release
// on its state in the design, and the model's counter through apf_model_counter_preload. The
// build names the state with +define+APF_TB_DEMAND_COUNTER=<path>, and the model announces its
// preload with APF_MODEL_COUNTER_PRELOAD. Without both the test cannot run, so it fails.
`ifdef APF_MODEL_COUNTER_PRELOAD
`ifdef APF_TB_DEMAND_COUNTER
`define REGS_SATURATION_READY
`endif
`endif

task automatic test_regs_counter_saturation();
`ifdef REGS_SATURATION_READY
  logic [31:0] value;
  localparam logic [31:0] Preload = 32'hFFFF_FFF0;

  @(negedge clk);
  force `APF_TB_DEMAND_COUNTER = Preload;
  if (apf_model_counter_preload(CntDemand, Preload) != 0) test_fail("the model refused the preload");
  @(negedge clk);
  release `APF_TB_DEMAND_COUNTER;
  reg_read(CntDemand, value);
  if (value != Preload) test_fail($sformatf("preloaded demand counter reads 0x%08h", value));

  // 40 accesses take it past 2^32 - 1, where it stays
  regs_stride_traffic(64'h8000_F000, 52'h9_0000_0000, 40, 1, 3);
  wait_idle();
  reg_read(CntDemand, value);
  if (value != 32'hFFFF_FFFF)
    test_fail($sformatf("demand counter 0x%08h after 40 more accesses, expected 0xFFFFFFFF",
                        value));
  regs_stride_traffic(64'h8000_F000, 52'h9_0010_0000, 40, 1, 3);
  wait_idle();
  reg_read(CntDemand, value);
  if (value != 32'hFFFF_FFFF) test_fail($sformatf("saturated demand counter moved to 0x%08h", value));

  reg_write(RegCmd, CmdClearCounters);
  wait_cycles(2);
  reg_read(CntDemand, value);
  if (value != 0) test_fail($sformatf("saturated demand counter reads 0x%08h after the clear", value));
`else
  test_fail("no counter preload: the model lacks apf_model_counter_preload or the build does not name APF_TB_DEMAND_COUNTER");
`endif
endtask
