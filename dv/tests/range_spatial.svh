// The spatial engine at the range ends of range_common. A pattern replays only after two
// generations of its trigger, so each phase learns one footprint twice, ends each generation
// with fresh regions, and then triggers fresh regions whose requests are compared with the
// replay order of the reference as well as checked by the model.
localparam int RangeSpatialTrigger = 13;
localparam int RangeSpatialReplays = 3;
localparam int RangeSpatialFill = 66;

// Every offset but two, so that distance 64 and degree 8 leave some of the region out while
// both neighbours of the trigger stay in
function automatic logic [RegionLines-1:0] range_spatial_pattern();
  logic [RegionLines-1:0] pattern = '1;
  for (int cleared = 0; cleared < 2;) begin
    int offset = rng.range(0, RegionLines - 1);
    if (offset >= RangeSpatialTrigger - 1 && offset <= RangeSpatialTrigger + 1) continue;
    if (!pattern[offset]) continue;
    pattern[offset] = 0;
    cleared++;
  end
  return pattern;
endfunction

// One generation: the trigger, then the rest of the footprint in a shuffled order
task automatic range_spatial_learn(input logic [PcW-1:0] pc, input logic [LineW-1:0] region_line,
                                   input logic [RegionLines-1:0] pattern, input bit large_page);
  int offsets[$];
  for (int o = 0; o < RegionLines; o++)
    if (pattern[o] && o != RangeSpatialTrigger) offsets.push_back(o);
  for (int i = offsets.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    int swap = offsets[i];
    offsets[i] = offsets[j];
    offsets[j] = swap;
  end
  direct_access(pc, {region_line + LineW'(RangeSpatialTrigger), 6'h0}, large_page);
  direct_gap(2);
  foreach (offsets[i]) begin
    direct_access(pc, {region_line + LineW'(offsets[i]), 6'h0}, large_page);
    direct_gap(2);
  end
endtask

// Fresh regions at offset 0 from another PC end every generation before them. They form a
// stride of one region, and one access every fourth cycle keeps the stride engine of the last
// phase clear of burst drops, which exact mode does not predict.
task automatic range_spatial_fill(input logic [LineW-1:0] first_region, input bit large_page);
  for (int i = 0; i < RangeSpatialFill; i++) begin
    direct_access(64'h8005_9000, {first_region + LineW'(i) * RegionLines, 6'h0}, large_page);
    direct_gap(3);
  end
endtask

// A trigger on a fresh region, and the spatial requests after it against the reference
task automatic range_spatial_replay(input string where, input logic [PcW-1:0] pc,
                                    input logic [LineW-1:0] region_line,
                                    input logic [RegionLines-1:0] pattern, input int distance,
                                    input int degree, input bit large_page);
  int offsets[$];
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen[$];
  int first = eng_issues.size();

  spatial_expected(pattern, RangeSpatialTrigger, distance, degree, offsets);
  foreach (offsets[i]) expected.push_back(region_line + LineW'(offsets[i]));
  direct_access(pc, {region_line + LineW'(RangeSpatialTrigger), 6'h0}, large_page);
  wait_idle();
  eng_lines_from(first, EngSpatial, seen);
  eng_compare_lines(where, seen, expected);
endtask

task automatic test_range_spatial();
  string figures = "";
  longint earlier[NumEngines];

  regs_wait_sweep();
  l2.memory_latency = 30;
  reg_write(RegEpoch, 1024);
  // level 0 passes every trigger, so the adaptive phases replay whatever level they reach
  reg_write(RegFbctl, FbctlReset & ~32'h7000);
  set_exact(1);

  for (int phase = 0; phase < RangePhases; phase++) begin
    range_phase_t setting = range_phase_of(phase);
    int unsigned own = 1 << EngSpatial;
    int unsigned enabled = setting.enabled ? own : 'hF & ~own;
    // a PC hash and a region block of its own for every phase
    logic [PcW-1:0] pc = 64'h8005_8000 + 64'(4 * phase);
    logic [LineW-1:0] region = line_of(52'h12_0000_0000 + PaW'(phase) * 52'h1000_0000);
    logic [LineW-1:0] filler = region + LineW'(16 * RegionLines);
    logic [LineW-1:0] replay = filler + LineW'(2 * RangeSpatialFill * RegionLines);
    logic [RegionLines-1:0] pattern = range_spatial_pattern();
    logic [RegionLines-1:0] replayed = setting.enabled ?
        spatial_confirmed(pattern, pattern, RangeSpatialTrigger) : '0;

    reg_write(RegCtrl, regs_ctrl(enabled, setting.adaptive ? own : 0, setting.region_2m));
    regs_rows(EngSpatial, setting.distance, setting.degree);
    earlier = regs_issued_by;

    // LEARN TWICE
    for (int generation = 0; generation < 2; generation++) begin
      range_spatial_learn(pc, region + LineW'(generation) * RegionLines, pattern,
                          setting.large_page);
      range_spatial_fill(filler + LineW'(generation * RangeSpatialFill) * RegionLines,
                         setting.large_page);
    end
    wait_idle();
    if (regs_issued_by[EngSpatial] != earlier[EngSpatial])
      test_fail($sformatf("spatial engine, %s: %0d issued while learning", setting.label,
                          regs_issued_by[EngSpatial] - earlier[EngSpatial]));

    // REPLAY
    for (int r = 0; r < RangeSpatialReplays; r++)
      range_spatial_replay($sformatf("%s, replay %0d", setting.label, r), pc,
                           replay + LineW'(r) * RegionLines, replayed, setting.distance,
                           setting.degree, setting.large_page);
    wait_idle();

    figures = {figures, $sformatf(" | %s: %0d issued", setting.label,
                                  regs_issued_by[EngSpatial] - earlier[EngSpatial])};
    if (setting.enabled && regs_issued_by[EngSpatial] == earlier[EngSpatial])
      test_fail($sformatf("spatial engine, %s: nothing issued", setting.label));
    if (!setting.enabled && regs_issued_by[EngSpatial] != earlier[EngSpatial])
      test_fail($sformatf("spatial engine off: %0d issued",
                          regs_issued_by[EngSpatial] - earlier[EngSpatial]));
    for (int other = 0; other < NumEngines; other++)
      if (setting.enabled && other != EngSpatial && regs_issued_by[other] != earlier[other])
        test_fail($sformatf("spatial engine alone, %s: %0d issued by engine %0d", setting.label,
                            regs_issued_by[other] - earlier[other], other));
  end
  $display("figure: range spatial%s", figures);
endtask
