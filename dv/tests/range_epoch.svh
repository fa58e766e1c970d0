// Epoch lengths at both ends. The epochs counter must equal the demand accesses over the
// length, and the epoch registers and LEVELS are read after every boundary.
task automatic range_epoch_run(input int length, input int epochs, input logic [PaW-1:0] base);
  logic [31:0] value;
  int levels[NumEngines];
  longint start_demand = regs_demand;
  logic [31:0] start_epochs;

  reg_read(CntEpoch, start_epochs);
  reg_write(RegEpoch, length);
  regs_stride_traffic(64'h8000_9400, base, epochs * length + length / 2, 1, 0);
  for (int epoch = 1; epoch <= epochs; epoch++) begin
    regs_wait_epoch(epoch, length, 4 * longint'(length));
    regs_epoch_snapshot($sformatf("epoch %0d of %0d accesses", epoch, length), levels);
  end
  wait_idle();
  reg_read(CntEpoch, value);
  if (value - start_epochs != (regs_demand - start_demand) / length)
    test_fail($sformatf("%0d epochs ended for %0d accesses of epochs of %0d", value - start_epochs,
                        regs_demand - start_demand, length));
endtask

task automatic test_range_epoch();
  l2.demand_mshrs = 1 << 20;
  // the epoch count runs from the last reset, so each length starts from a fresh block
  reset_dut(3);
  regs_wait_sweep();
  range_epoch_run(1024, 3, 52'h20_0000_0000);
  wait_idle();
  reset_dut(3);
  regs_wait_sweep();
  range_epoch_run(65536, 2, 52'h21_0000_0000);
endtask
