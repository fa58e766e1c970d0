task automatic test_spatial_off();
  logic [PcW-1:0] pc = 64'h0000_0000_8005_6040;
  logic [LineW-1:0] learn = line_of(52'h0_7000_0000);
  logic [LineW-1:0] filler = line_of(52'h0_7100_0000);
  logic [LineW-1:0] replay = line_of(52'h0_7200_0000);
  logic [RegionLines-1:0] full = '1;
  int unsigned spatial_on = ((CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(EngSpatial)) &
                            ~ctrl_adaptive(EngSpatial);
  logic [31:0] value;
  longint start;
  longint issued_before;
  longint issued_at_write;

  l2.memory_latency = 30;
  reg_write(RegCtrl, spatial_on);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  // two generations of the full region at offset 16
  for (int round = 0; round < 2; round++) begin
    spatial_learn(pc, learn + LineW'(round) * RegionLines, 16, full);
    spatial_fill(64'h0000_0000_8005_6404, filler + LineW'(65 * round) * RegionLines, 65);
  end
  wait_idle();

  // engine disabled, then the global enable cleared: triggers are discarded and allocate nothing
  reg_write(RegCtrl, spatial_on & ~ctrl_enable(EngSpatial));
  spatial_replay("engine disabled", pc, replay, 16, '0, 64, 8);
  reg_write(RegCtrl, spatial_on & ~32'h1);
  spatial_replay("global enable cleared", pc, replay + RegionLines, 16, '0, 64, 8);

  // the pattern table keeps its contents
  reg_write(RegCtrl, spatial_on);
  spatial_replay("enabled again", pc, replay + 2 * RegionLines, 16, full, 64, 8);

  // Disabling the engine once the first request of a 31-line burst is out empties the burst
  // FIFO without counting. The queue behind it holds at most 16 pending lines, the candidate
  // being checked and the output register.
  issued_before = eng_issued_by[EngSpatial];
  direct_access(pc, {replay + 3 * RegionLines + 46'd16, 6'h0}, 1);
  start = cycle;
  while (eng_issued_by[EngSpatial] == issued_before) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("the trigger never issued");
  end
  reg_write(RegCtrl, spatial_on & ~ctrl_enable(EngSpatial));
  issued_at_write = eng_issued_by[EngSpatial] - issued_before;
  wait_idle();
  $display("burst cut: %0d of 31 lines issued, %0d by the end of the disable write",
           eng_issued_by[EngSpatial] - issued_before, issued_at_write);
  if (eng_issued_by[EngSpatial] - issued_before >= 31)
    test_fail("every line of the burst issued despite the disable");
  if (eng_issued_by[EngSpatial] - issued_before - issued_at_write > 18)
    test_fail($sformatf("%0d spatial requests after the disable",
                        eng_issued_by[EngSpatial] - issued_before - issued_at_write));
  reg_read(cnt_eng(EngSpatial, CntBurstDrop), value);
  if (value != 0) test_fail($sformatf("%0d burst drops counted for the emptied FIFO", value));
  reg_read(cnt_eng(EngSpatial, CntIntakeDrop), value);
  if (value != 0) test_fail($sformatf("%0d intake drops counted while disabled", value));

  reg_write(RegCtrl, spatial_on);
  spatial_replay("enabled after the cut", pc, replay + 4 * RegionLines, 16, full, 64, 8);
endtask
