localparam int RowsGap = 16;  // cycles from one access to the next
localparam int RowsCorrTriggers = 128;  // a multiple of every reset distance

// RESET ROWS
function automatic string rows_text(input int engine, input int level);
  int unsigned value = row_reset_engine(engine, level);
  return $sformatf("LEVEL%0d (%0d, %0d)", level, value & 'h7F, (value >> 8) & 'hF);
endfunction

// STRIDE
// Runs of six accesses on eight PCs with strides of one to four lines, then one long sweep
task automatic rows_stride_triggers(input logic [PaW-1:0] base);
  for (int run = 0; run < 8; run++)
    regs_stride_traffic(64'h8003_1000 + 64'(4 * run), base + PaW'(run) * 52'h1_0000, 6, 1, RowsGap,
                        64 * (1 + run % 4));
  regs_stride_traffic(64'h8003_1100, base + 52'h10_0000, 64, 1, RowsGap);
endtask

// STREAM
// Ascending streams of 8, 16 and 48 misses in regions of their own, one line a step
task automatic rows_stream_triggers(input logic [PaW-1:0] base);
  int lengths[3] = '{8, 16, 48};
  foreach (lengths[i])
    stream_sweep(line_of(base + PaW'(i) * 52'h20_0000), 1, lengths[i], 1, RowsGap);
endtask

// SPATIAL
// The full region at trigger offset 16, learned twice, then replayed on four fresh regions.
// The reference of engines_common checks the lines of each replay.
localparam int RowsSpatialOffset = 16;

task automatic rows_spatial_train(input logic [PcW-1:0] pc, input logic [PaW-1:0] base);
  logic [LineW-1:0] fill_first = line_of(base + 52'h10_0000);
  for (int round = 0; round < 2; round++) begin
    spatial_learn(pc, line_of(base) + LineW'(round) * RegionLines, RowsSpatialOffset, '1);
    spatial_fill(64'h0000_0000_8003_2404, fill_first + LineW'(66 * round) * RegionLines, 66);
  end
  wait_idle();
endtask

task automatic rows_spatial_triggers(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                     input int unsigned row_value);
  logic [LineW-1:0] first = line_of(base + 52'h20_0000);
  int distance = int'(row_value & 'h7F);
  int degree = int'((row_value >> 8) & 'hF);
  for (int i = 0; i < 4; i++)
    spatial_replay($sformatf("replay %0d", i), pc, first + LineW'(i) * RegionLines,
                   RowsSpatialOffset, '1, distance, degree);
endtask

// CORRELATION
// Trigger lines T, and lines A and B that become their successors at the row's distance D.
// The first pass walks blocks of D trigger lines followed by their D A lines, the second the
// same with B lines, so each trigger line's entry holds B as succ0 and A as succ1 whatever D
// is. The trigger phase then walks the trigger lines alone. All lines sit in one L2 set, so
// every access misses, and no two of them share an entry of either way.
task automatic rows_corr_lines(input int count, output logic [LineW-1:0] lines[$]);
  bit taken[int];
  lines.delete();
  while (lines.size() < count) begin
    logic [LineW-1:0] line = LineW'((longint'(rng.range(16, (1 << 17) - 1)) << 11) | 11'h2A7);
    if (corr_take_entries(line, taken)) lines.push_back(line);
  end
endtask

task automatic rows_corr_train(input logic [LineW-1:0] lines[$], input int distance);
  for (int pass = 1; pass <= 2; pass++)
    for (int block = 0; block < RowsCorrTriggers; block += distance) begin
      for (int i = block; i < block + distance; i++) begin
        direct_access(64'h0000_0000_8003_3000, {lines[i], 6'h0}, 1);
        direct_gap(3);
      end
      for (int i = block; i < block + distance; i++) begin
        direct_access(64'h0000_0000_8003_3000, {lines[pass*RowsCorrTriggers+i], 6'h0}, 1);
        direct_gap(3);
      end
    end
  wait_idle();
endtask

task automatic rows_corr_triggers(input logic [LineW-1:0] lines[$]);
  for (int i = 0; i < RowsCorrTriggers; i++) begin
    direct_access(64'h0000_0000_8003_3000, {lines[i], 6'h0}, 1);
    direct_gap(24);
  end
endtask

// ONE ROW
task automatic rows_run(input int engine, input int level, input logic [LineW-1:0] corr_lines[$],
                        output longint triggered);
  int unsigned row_value = row_reset_engine(engine, level);
  logic [PaW-1:0] base = 52'h30_0000_0000 + PaW'(engine) * 52'h1_0000_0000;
  logic [PcW-1:0] spatial_pc = 64'h0000_0000_8003_2040;
  longint earlier[NumEngines];
  logic [31:0] value;
  string where;

  perf_fresh(30);
  l2.prefetch_mshrs = 64;
  l2.demand_mshrs   = 1 << 20;
  regs_monitor_clear();
  engine_alone(engine, 0);
  reg_write(reg_eng_static(engine), row_value);
  regs_wait_sweep();
  set_exact(1);

  case (engine)
    EngSpatial: rows_spatial_train(spatial_pc, base);
    EngCorr: rows_corr_train(corr_lines, int'(row_value & 'h7F));
    default: ;
  endcase

  earlier = regs_issued_by;
  case (engine)
    EngStride: rows_stride_triggers(base);
    EngStream: rows_stream_triggers(base);
    EngSpatial: rows_spatial_triggers(spatial_pc, base, row_value);
    default: rows_corr_triggers(corr_lines);
  endcase
  wait_idle();
  check_exact_clean();
  triggered = regs_issued_by[engine] - earlier[engine];

  // every request of the row, against the issued counter and the model's
  where = {regs_engine_name(engine), " ", rows_text(engine, level)};
  reg_read(cnt_eng(engine, CntIssued), value);
  if (longint'(value) != regs_issued_by[engine])
    test_fail($sformatf("%s: issued counter %0d, %0d taken", where, value, regs_issued_by[engine]));
  for (int other = 0; other < NumEngines; other++)
    if (other != engine && regs_issued_by[other] != 0)
      test_fail($sformatf("%s: %0d requests from engine %0d", where, regs_issued_by[other], other));
endtask

// Each engine alone and static, with its static row set to each reset level row in turn, on a
// fresh block and L2 for every row. The requests of the trigger phase must not decrease from
// the LEVEL0 row to the LEVEL4 row, and exact mode checks each of them against the model.
task automatic test_level_rows_monotone();
  logic [LineW-1:0] corr_lines[$];
  rows_corr_lines(3 * RowsCorrTriggers, corr_lines);

  for (int engine = 0; engine < NumEngines; engine++) begin
    string name = regs_engine_name(engine);
    longint counts[NumLevels];
    string text = "";
    for (int level = 0; level < NumLevels; level++) begin
      rows_run(engine, level, corr_lines, counts[level]);
      text = {text, $sformatf(" %s %0d", rows_text(engine, level), counts[level])};
    end
    $display("figure: level_rows_monotone %s requests of the trigger phase:%s", name, text);
    if (counts[0] == 0) test_fail($sformatf("%s: the LEVEL0 row issued nothing", name));
    for (int level = 1; level < NumLevels; level++) begin
      string  row = rows_text(engine, level);
      string  below = rows_text(engine, level - 1);
      longint lower = counts[level-1];
      if (counts[level] < lower)
        test_fail($sformatf("%s: %s %0d under %s %0d", name, row, counts[level], below, lower));
    end
  end
endtask
