task automatic test_spatial_footprint();
  logic [PcW-1:0] pc = 64'h0000_0000_8005_1040;
  logic [PcW-1:0] filler_pc = 64'h0000_0000_8005_2080;
  logic [LineW-1:0] learn = line_of(52'h0_6000_0000);
  logic [LineW-1:0] filler = line_of(52'h0_6100_0000);
  logic [LineW-1:0] replay = line_of(52'h0_6200_0000);
  logic [RegionLines-1:0] patterns[2];
  int triggers[2] = '{5, 20};

  l2.memory_latency = 30;
  engine_alone(EngSpatial, 0);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  foreach (patterns[i]) begin
    patterns[i] = RegionLines'(rng.next()) | (32'h1 << triggers[i]);
    $display("footprint %0d: trigger offset %0d, pattern %08h", i, triggers[i], patterns[i]);
  end

  // One PC at two trigger offsets, two rounds of generations, each round ended by 66 fresh
  // regions. The second round's triggers find unconfirmed patterns and propose nothing.
  for (int round = 0; round < 2; round++) begin
    foreach (patterns[i])
      spatial_learn(pc, learn + LineW'(2 * round + i) * RegionLines, triggers[i], patterns[i]);
    spatial_fill(filler_pc, filler + LineW'(66 * round) * RegionLines, 66);
  end
  wait_idle();
  if (eng_issued_by[EngSpatial] != 0)
    test_fail($sformatf("%0d spatial requests while learning", eng_issued_by[EngSpatial]));

  // each fresh region triggered by the same PC replays the footprint of its offset
  for (int r = 0; r < 6; r++)
    spatial_replay($sformatf("replay %0d, offset %0d", r, triggers[r%2]), pc,
                   replay + LineW'(r) * RegionLines, triggers[r%2],
                   spatial_confirmed(patterns[r%2], patterns[r%2], triggers[r%2]), 64, 8);

  // an offset with no generation behind it proposes nothing
  spatial_replay("offset 9", pc, replay + 6 * RegionLines, 9, '0, 64, 8);
endtask
