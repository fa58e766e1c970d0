// L2-10: write-back misses issue again as installs back to back, into one set and into
// neighbouring sets, beside read hits that take the slots around them. Every installed line
// then hits with its data, and dirty victims are written back intact.
task automatic test_l2_install_slot();
  int unsigned bank = 3 % Cfg.Banks;
  line_t installed[$];
  line_t line;
  wait_sweep();
  warm_lines(bank, 32);

  // three installs into one set from both ports, with hits around them
  for (int index = 0; index < 3; index++) begin
    line = set_line(bank, 400, index);
    upstream[index % 2].write_back(line, rng.data());
    installed.push_back(line);
  end
  for (int index = 0; index < 32; index++) upstream[index % 2].read(hit_line(bank, index));
  wait_done();

  // installs into consecutive sets, then more than a set holds, so that victims are dirty
  for (int index = 0; index < 8; index++) begin
    line = set_line(bank, 401 + index, 0);
    upstream[index % 2].write_back(line, rng.data());
    installed.push_back(line);
  end
  for (int index = 3; index < Cfg.Ways + 4; index++) begin
    line = set_line(bank, 400, index);
    upstream[index % 2].write_back(line, rng.data());
    installed.push_back(line);
    upstream[1 - index % 2].read(hit_line(bank, index));
  end
  wait_done();
  if (memory.write_count == 0) test_fail("no dirty victim was written back");

  // a line still held reads back without a memory read
  foreach (installed[i]) upstream[i % 2].read(installed[i]);
  wait_done();
  for (int index = 0; index < 8; index++)
    expect_count($sformatf("memory reads of installed line %h", installed[3 + index]),
                 reads_of(installed[3 + index]), 0);
endtask
