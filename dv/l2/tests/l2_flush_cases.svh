// A flush command during the sweep, a second command during a flush, an engine reset during a
// flush with prefetches queued, and a counter clear in mid-traffic
task automatic test_l2_flush_cases();
  logic [31:0] value;
  line_t line = line_at(2, 90, 'h1800);

  // during the sweep: the flush waits for it
  reg_write(RegCmd, CmdFlush);
  reg_read(RegStatus, value);
  if ((value & (StatusFlushBusy | StatusSweepBusy)) != (StatusFlushBusy | StatusSweepBusy))
    test_fail($sformatf("STATUS 0x%08h after a flush command during the sweep", value));
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  if (cycle < sweep_start + Cfg.SetsPerBank * (Cfg.Ways + 1))
    test_fail("the flush ended before the sweep and a walk of every way");

  // a second command while the first runs is ignored
  upstream[0].write_back(line, rng.data());
  wait_done();
  reg_write(RegCmd, CmdFlush);
  wait_cycles(Cfg.SetsPerBank * Cfg.Ways / 4);
  reg_read(RegStatus, value);
  if (!(value & StatusFlushBusy)) test_fail("the flush ended within a quarter of its walk");
  reg_write(RegCmd, CmdFlush);
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  for (int poll = 0; poll < 20; poll++) begin
    wait_cycles(Cfg.SetsPerBank * Cfg.Ways / 10);
    reg_read(RegStatus, value);
    if (value & StatusFlushBusy) test_fail("a flush command during a flush started another flush");
  end

  // an engine reset during a flush, with prefetches waiting at the port and in the queues
  random_setup(200, 16, 300, 800, 0, 10);
  keep_log = 0;
  wait_cycles(1000);
  flush(0);
  reset_engine(3);
  do reg_read(RegStatus, value); while (value & StatusFlushBusy);

  // a counter clear in mid-traffic, then counters read during traffic and once idle
  wait_cycles(500);
  reg_write(RegCmd, CmdClearCounters);
  wait_cycles(300);
  read_all_counters();
endtask
