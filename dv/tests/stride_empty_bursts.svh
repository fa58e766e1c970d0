// One run of six 4 KiB column walks at numerator / denominator accesses a cycle beside a
// unit-stride walk on lane 1. Returns the unit-stride candidates of the stride rules and how
// many of them were issued, and the stride burst drops.
task automatic empty_bursts_run(input int numerator, input int denominator,
                                output int expected_count, output int issued_count_unit,
                                output logic [31:0] drops);
  localparam int Cycles = 4000;
  localparam int Columns = 6;
  localparam int UnitEvery = 40;  // cycles between unit-stride accesses
  localparam int Distance = 4;
  localparam int Degree = 1;
  localparam int Threshold = 1;
  localparam int PageShift = 12;
  localparam int Latency = 8;  // keeps the demand MSHRs from holding back the schedule
  localparam logic [PcW-1:0] PcBase = 64'h0000_0000_8000_0000;
  localparam logic [PaW-1:0] UnitBase = 52'h0_0300_0000;
  localparam logic [PaW-1:0] ColumnBase = 52'h0_4000_0000;
  localparam logic [PaW-1:0] ColumnApart = 52'h0_0800_0000;
  // The PCs hash to sets 0 to 6, so no two share a set of the full table and no three a set
  // of the reduced one.
  logic [PcW-1:0] unit_pc = PcBase + 64'(Columns << 2);
  logic [PaW-1:0] unit_addrs[$];
  logic [LineW-1:0] expected[$];
  logic [LineW-1:0] seen_lines[$];
  longint seen_cycles[$];
  bit expected_line[logic [LineW-1:0]];
  bit issued_line[logic [LineW-1:0]];
  int lane0_column[Cycles];  // column index, or -1
  int lane1_column[Cycles];  // column index, -1, or Columns for the unit-stride access
  int column_rows[Columns];
  int first_access;
  int first_issue;
  int first_busy = -1;
  int last_busy = -1;
  int accumulator = 0;
  int next_column = 0;
  bit next_lane = 0;
  int planned = 0;

  perf_fresh(Latency);
  // global enable, region mode 4 KiB, stride engine alone, static
  reg_write(RegCtrl, 32'h011);
  reg_write(reg_eng_static(EngStride), 32'h0001_0000 | (Degree << 8) | Distance);
  first_access = eng_accesses.size();
  first_issue = eng_issues.size();

  // Schedule
  foreach (column_rows[i]) column_rows[i] = 0;
  for (int c = 0; c < Cycles; c++) begin
    int due;
    bit unit_slot = c % UnitEvery == 0;
    lane0_column[c] = -1;
    lane1_column[c] = unit_slot ? Columns : -1;
    accumulator += numerator;
    due = accumulator / denominator;
    accumulator -= due * denominator;
    if (due > 2) due = 2;
    if (unit_slot && due > 1) due = 1;
    if (due == 2) begin
      lane0_column[c] = next_column;
      lane1_column[c] = (next_column + 1) % Columns;
      next_column = (next_column + 2) % Columns;
    end else if (due == 1) begin
      if (unit_slot || !next_lane) lane0_column[c] = next_column;
      else lane1_column[c] = next_column;
      next_column = (next_column + 1) % Columns;
      next_lane = !next_lane;
    end
  end

  // Stimulus
  for (int c = 0; c < Cycles; c++) begin
    int lanes[2] = '{lane0_column[c], lane1_column[c]};
    int empty = 0;
    if (lanes[0] < 0 && lanes[1] < 0) continue;
    if (first_busy < 0) first_busy = c;
    last_busy = c;
    if (lanes[0] < 0) direct_lane1();
    foreach (lanes[lane]) begin
      if (lanes[lane] < 0) continue;
      if (lanes[lane] == Columns) begin
        unit_addrs.push_back(UnitBase + PaW'(64 * unit_addrs.size()));
        direct_access(unit_pc, unit_addrs[$], 0);
      end else begin
        direct_access(PcBase + 64'(lanes[lane] << 2),
                      ColumnBase + PaW'(lanes[lane]) * ColumnApart +
                      PaW'(column_rows[lanes[lane]]) * 4096 + 52'h140, 0);
        column_rows[lanes[lane]]++;
      end
      planned++;
    end
    for (int n = c + 1; n < Cycles && lane0_column[n] < 0 && lane1_column[n] < 0; n++) empty++;
    direct_gap(empty);
  end
  wait_traffic_done();
  wait_idle();

  // The schedule must have reached the port unchanged
  if (eng_accesses.size() - first_access != planned)
    test_fail($sformatf("%0d accesses seen, %0d sent", eng_accesses.size() - first_access,
                        planned));
  if (eng_accesses[eng_accesses.size()-1].cycle - eng_accesses[first_access].cycle !=
      last_busy - first_busy)
    test_fail($sformatf("accesses spread over %0d cycles, planned %0d",
                        eng_accesses[eng_accesses.size()-1].cycle -
                        eng_accesses[first_access].cycle + 1, last_busy - first_busy + 1));

  // Unit-stride candidates against the issue records
  stride_reference(unit_addrs, Distance, Degree, Threshold, PageShift, expected);
  foreach (expected[i]) expected_line[expected[i]] = 1;
  stride_issued_from(first_issue, seen_lines, seen_cycles);
  if (eng_issues.size() - first_issue != seen_lines.size())
    test_fail("a request from another engine");
  foreach (seen_lines[i]) begin
    if (!expected_line.exists(seen_lines[i]))
      test_fail($sformatf("line %h issued, not a unit-stride candidate", seen_lines[i]));
    issued_line[seen_lines[i]] = 1;
  end
  expected_count = expected_line.size();
  issued_count_unit = issued_line.size();
  reg_read(cnt_eng(EngStride, CntBurstDrop), drops);
endtask

task automatic test_stride_empty_bursts();
  localparam int Rates = 3;
  localparam real Target = 0.99;
  int numerators[Rates] = '{2, 1, 2};
  int denominators[Rates] = '{3, 1, 1};
  string failures = "";

  for (int i = 0; i < Rates; i++) begin
    int expected, issued;
    logic [31:0] drops;
    real rate = real'(numerators[i]) / real'(denominators[i]);
    real share;
    empty_bursts_run(numerators[i], denominators[i], expected, issued, drops);
    share = perf_ratio(issued, expected);
    $display("figure: stride_empty_bursts columns at %0.2f a cycle: %0d of %0d unit-stride candidates issued (%0.1f%%), stride burst drops %0d, target %0.0f%% and no drop",
             rate, issued, expected, 100.0 * share, drops, 100.0 * Target);
    if (expected == 0) failures = {failures, $sformatf(" %0.2f: no candidate expected;", rate)};
    if (share < Target)
      failures = {failures, $sformatf(" %0.2f: %0d of %0d issued;", rate, issued, expected)};
    if (drops != 0) failures = {failures, $sformatf(" %0.2f: %0d burst drops;", rate, drops)};
  end
  if (failures != "") test_fail({"columns at", failures});
endtask
