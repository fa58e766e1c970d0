// L2-7: a fill with every target while both response ports are held and other reads of its bank
// fill the response queue. Everything is answered once the ports take responses again.
task automatic test_l2_fill_targets_stalled();
  int unsigned bank = 1 % Cfg.Banks;
  line_t line = line_at(bank, 300, 'hE00);
  wait_sweep();
  for (int index = 0; index < 32; index++) upstream[index % 2].read(hit_line(bank, index));
  wait_done();

  memory.hold_read[line] = 1;
  for (int index = 0; index < Cfg.Targets; index++) upstream[index % 2].read(line, index);
  wait_read_sent(line);
  for (int port = 0; port < NumPorts; port++) upstream[port].rsp_throttle.force_low = 1;
  for (int index = 0; index < 32; index++) upstream[index % 2].read(hit_line(bank, index));
  wait_cycles(50);
  memory.release_read(line);
  wait_cycles(300);
  for (int port = 0; port < NumPorts; port++) upstream[port].rsp_throttle.force_low = 0;
  wait_done();
  expect_count("memory reads of the line", reads_of(line), 1);

  // the same with the ports released one at a time
  line = line_at(bank, 301, 'hE00);
  memory.hold_read[line] = 1;
  for (int index = 0; index < Cfg.Targets; index++) upstream[index % 2].read(line, index);
  wait_read_sent(line);
  upstream[0].rsp_throttle.force_low = 1;
  upstream[1].rsp_throttle.set(900, 5, 40);
  for (int index = 0; index < 32; index++) upstream[index % 2].read(hit_line(bank, index));
  memory.release_read(line);
  wait_cycles(400);
  upstream[0].rsp_throttle.force_low = 0;
  upstream[1].rsp_throttle.set(0);
  wait_done();
endtask
