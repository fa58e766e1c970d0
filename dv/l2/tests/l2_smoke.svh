task automatic test_l2_smoke();
  logic [31:0] value;
  line_t line = line_at(1, 5, 'h321);
  line_data_t data = rng.data();

  reg_read(RegId, value);
  if (value != L2IdValue) test_fail($sformatf("ID reads 0x%08h", value));
  reg_read(RegHwcfg, value);
  wait_sweep();

  // miss, then a hit on the other port
  upstream[0].read(line, 8);
  wait_done();
  upstream[1].read(line, 16);
  wait_done();
  expect_count("memory reads of the line", reads_of(line), 1);
  expect_count("hits observed", count_observations(AccHit, line), 1);

  // write-back hit, then a read of the new value
  upstream[1].write_back(line, data);
  wait_done();
  upstream[0].read(line);
  wait_done();
  expect_count("memory reads of the line", reads_of(line), 1);
endtask
