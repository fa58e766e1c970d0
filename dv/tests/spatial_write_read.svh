// Learns two generations of one footprint, the first ended by 64 fresh regions, and makes the
// second the least recently used entry with 63 more.
task automatic spatial_wr_prepare(input logic [PcW-1:0] pc, input int t,
                                  input logic [RegionLines-1:0] pattern,
                                  input logic [LineW-1:0] learn_line,
                                  input logic [LineW-1:0] filler_line);
  logic [PcW-1:0] filler_pc = 64'h0000_0000_8005_3000;
  spatial_learn(pc, learn_line, t, pattern);
  spatial_fill(filler_pc, filler_line, 64);
  spatial_learn(pc, learn_line + RegionLines, t, pattern);
  spatial_fill(filler_pc, filler_line + 64 * RegionLines, 63);
  wait_idle();
endtask

task automatic test_spatial_write_read();
  logic [LineW-1:0] learn = line_of(52'h0_6400_0000);
  logic [LineW-1:0] filler = line_of(52'h0_6500_0000);
  logic [LineW-1:0] fresh = line_of(52'h0_6600_0000);
  logic [PcW-1:0] other_pc = 64'h0000_0000_8005_3404;
  // the distance from the replacing access to the reading one: same access, lane 1 of the same
  // port cycle, and 1, 2 and 5 port cycles later
  int spacing[5] = '{-1, 0, 1, 2, 5};
  string names[5] = '{"own replacement", "lane 1 of the same port cycle", "next port cycle",
                      "two port cycles later", "five port cycles later"};
  logic [RegionLines-1:0] pattern;
  logic [PcW-1:0] pc;
  logic [LineW-1:0] trigger_region;
  int t;
  int offsets[$];
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen[$];
  int first;

  l2.memory_latency = 30;
  engine_alone(EngSpatial, 0);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  foreach (spacing[v]) begin
    pc = 64'h0000_0000_8005_3100 + 64'(4 * v);
    // offset 0 is left to the fillers, whose writes would replace the pattern
    t = rng.range(1, RegionLines - 1);
    pattern = RegionLines'(rng.next()) | (32'h1 << t);
    spatial_wr_prepare(pc, t, pattern, learn + LineW'(2 * v) * RegionLines,
                       filler + LineW'(v) * 128 * RegionLines);

    // The first access below replaces the second generation, whose write enters the buffer,
    // and the access with the learned PC and offset reads that index. Only that write carries
    // the confirmed bit, because the SRAM still holds the first generation's.
    trigger_region = fresh + LineW'(2 * v) * RegionLines;
    first = eng_issues.size();
    if (spacing[v] < 0) begin
      direct_access(pc, {trigger_region + LineW'(t), 6'h0}, 1);
    end else begin
      direct_access(other_pc, {trigger_region + RegionLines, 6'h0}, 1);
      if (spacing[v] > 0) direct_gap(spacing[v] - 1);
      direct_access(pc, {trigger_region + LineW'(t), 6'h0}, 1);
    end
    wait_idle();

    spatial_expected(spatial_confirmed(pattern, pattern, t), t, 64, 8, offsets);
    expected.delete();
    foreach (offsets[i]) expected.push_back(trigger_region + LineW'(offsets[i]));
    eng_lines_from(first, EngSpatial, seen);
    eng_compare_lines(names[v], seen, expected);
    $display("%s: pattern %08h at offset %0d, %0d lines", names[v], pattern, t, seen.size());
  end
endtask
