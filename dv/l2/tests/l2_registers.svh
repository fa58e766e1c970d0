// Reset values, the PSLVERR rules and the range ends of every register, each access checked by
// the model
task automatic test_l2_registers();
  logic [31:0] value;
  logic err;
  int unsigned offsets[$];
  for (int unsigned offset = 0; offset <= RegStatus; offset += 4) offsets.push_back(offset);
  for (int index = 0; index < NumCounters; index++) offsets.push_back(RegCounters + 4 * index);
  offsets.push_back(RegStatus + 4);
  offsets.push_back(RegCounters + 4 * NumCounters);
  offsets.push_back('h200);
  offsets.push_back('hFFC);

  // during the sweep, then after it
  for (int pass = 0; pass < 2; pass++) begin
    foreach (offsets[i]) begin
      apb_read(offsets[i], value, err, 4'(rng.next()), 3'(rng.next()));
      apb_read(offsets[i] + 1 + i % 3, value, err);
    end
    wait_sweep();
  end

  // writes: read-only, strobes, ranges, reserved bits
  foreach (offsets[i]) apb_write(offsets[i], 32'(rng.next()), err);
  apb_write(RegCtrl, 0, err, 4'b0111);
  apb_write(RegCtrl, 32'hFFFF_FFFE, err);
  apb_write(RegCtrl, 1, err, 4'hF, 3'b111);
  apb_write(RegPflimit, 0, err);
  apb_write(RegPflimit, Cfg.Mshrs + 1, err);
  apb_write(RegPflimit, 1, err);
  apb_write(RegPflimit, Cfg.Mshrs, err);
  apb_write(RegPflimit, 32'hFFFF_FF00 | Cfg.PrefetchLimitReset, err);
  apb_write(RegPfage, 0, err);
  apb_write(RegPfage, 1, err);
  apb_write(RegPfage, 4095, err);
  apb_write(RegPfage, 4096, err);
  apb_write(RegPfage, 16, err);
  apb_write(RegCmd, CmdClearCounters, err, 4'b1110);
  apb_write(RegCmd, 32'hFFFF_FFFC, err);
  apb_write(RegCmd, CmdClearCounters, err);
  apb_write(RegId, 0, err);
  apb_write(RegStatus, 0, err);
  apb_write(CntReads, 0, err);
  foreach (offsets[i]) apb_read(offsets[i], value, err);

  // prefetch enable off lowers the port's ready, which the model checks in every cycle
  reg_write(RegCtrl, 0);
  prefetcher.prefetch(line_at(0, 1, 'hF00));
  wait_cycles(50);
  if (prefetcher.taken_count != 0) test_fail("prefetch taken with prefetch enable clear");
  reg_write(RegCtrl, 1);
  wait_done();
endtask
