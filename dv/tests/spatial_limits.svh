task automatic test_spatial_limits();
  logic [PcW-1:0] pc = 64'h0000_0000_8005_5040;
  logic [LineW-1:0] learn = line_of(52'h0_6C00_0000);
  logic [LineW-1:0] filler = line_of(52'h0_6D00_0000);
  logic [LineW-1:0] replay = line_of(52'h0_6E00_0000);
  logic [RegionLines-1:0] full = '1;
  // trigger offset, distance, degree
  int settings[10][3] = '{'{10, 1, 8}, '{10, 64, 8}, '{10, 64, 1}, '{10, 1, 1}, '{10, 2, 8},
                          '{10, 16, 2}, '{0, 64, 8}, '{0, 64, 1}, '{0, 1, 1}, '{31, 20, 8}};

  l2.memory_latency = 30;
  engine_alone(EngSpatial, 0);
  eng_sweep_done();
  set_exact(1);

  // every line of the region, learned twice at offsets 10, 0 and 31
  for (int round = 0; round < 2; round++) begin
    spatial_learn(pc, learn + LineW'(3 * round) * RegionLines, 10, full);
    spatial_learn(pc, learn + LineW'(3 * round + 1) * RegionLines, 0, full);
    spatial_learn(pc, learn + LineW'(3 * round + 2) * RegionLines, 31, full);
    spatial_fill(64'h0000_0000_8005_5404, filler + LineW'(67 * round) * RegionLines, 67);
  end
  wait_idle();

  foreach (settings[i]) begin
    reg_write(reg_eng_static(EngSpatial), row(settings[i][1], settings[i][2], 1));
    spatial_replay($sformatf("offset %0d distance %0d degree %0d", settings[i][0], settings[i][1],
                             settings[i][2]), pc, replay + LineW'(i) * RegionLines,
                   settings[i][0], full, settings[i][1], settings[i][2]);
  end
endtask
