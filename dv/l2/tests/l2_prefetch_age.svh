// Prefetches that wait behind a bank kept busy by both request ports reach the age limit and
// are dropped with their fill dones
task automatic test_l2_prefetch_age();
  logic [31:0] value;
  int unsigned bank = 2 % Cfg.Banks;
  wait_sweep();
  warm_lines(bank, 64);
  reg_write(RegPfage, 1);
  for (int index = 0; index < 600; index++) upstream[index % 2].read(hit_line(bank, index % 64));
  wait_cycles(10);
  for (int index = 0; index < 16; index++)
    prefetcher.prefetch(line_at(bank, 100 + index, 'hF10), index % 3 == 0 ? FillLlc : FillL2);
  wait_done();
  wait_cycles(50);
  reg_read(CntAgeOuts, value);
  $display("prefetch age-outs %0d", value);
  if (value == 0) test_fail("no prefetch reached the age limit behind the busy bank");
  reg_write(RegPfage, 16);
endtask
