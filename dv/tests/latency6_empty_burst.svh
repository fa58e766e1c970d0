// Two PCs confirm in one cycle, lane 0 on a 4 KiB pitch whose every candidate lies in the next
// page and lane 1 on a 128-byte stride. Returns the cycles from the confirming cycle to issue
// valid and checks that lane 1's candidates alone are issued.
task automatic empty_burst_latency(input int repeat_index, output longint latency);
  localparam int Spacing = 14;  // cycles between the accesses of a walk
  localparam int Distance = 16;  // static row at reset
  localparam int Degree = 4;
  localparam int Threshold = 1;
  localparam int PageShift = 12;
  logic [PcW-1:0] page_pc = 64'h0000_0000_8001_0000 + PcW'(repeat_index * 'h100);
  logic [PcW-1:0] line_pc = page_pc + 4;
  logic [PaW-1:0] page_base = 52'h0_0610_0000 + PaW'(repeat_index) * 52'h10_0000 +
      PaW'(rng.range(0, 4095));
  logic [PaW-1:0] line_base = 52'h0_0720_0000 + PaW'(repeat_index) * 52'h10_0000 +
      PaW'(rng.range(0, 4096 - 4 * 128 - 256 - 1));
  logic [PaW-1:0] page_addrs[$];
  logic [PaW-1:0] line_addrs[$];
  logic [LineW-1:0] page_expected[$];
  logic [LineW-1:0] line_expected[$];
  logic [LineW-1:0] seen_lines[$];
  longint seen_cycles[$];
  int first_access = eng_accesses.size();
  int first_issue = eng_issues.size();
  longint start = cycle;
  longint confirm;

  for (int i = 0; i < 3; i++) begin
    page_addrs.push_back(page_base + PaW'(4096 * i));
    line_addrs.push_back(line_base + PaW'(128 * i));
  end
  stride_reference(page_addrs, Distance, Degree, Threshold, PageShift, page_expected);
  stride_reference(line_addrs, Distance, Degree, Threshold, PageShift, line_expected);
  if (page_expected.size() != 0 || line_expected.size() != Degree ||
      line_expected[0] != line_addrs[2][PaW-1:LineOffW] + 2)
    test_fail($sformatf("repetition %0d: the reference gives %0d and %0d candidates", repeat_index,
                        page_expected.size(), line_expected.size()));

  for (int i = 0; i < 3; i++) begin
    direct_access(page_pc, page_addrs[i], 0);
    direct_access(line_pc, line_addrs[i], 0);
    if (i < 2) direct_gap(Spacing - 1);
  end

  while (!(train_addr[1] == line_addrs[2] && train_cycle[1] > start)) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("confirming access never seen on lane 1");
  end
  confirm = train_cycle[1];
  while (issue_rise_cycle <= confirm) begin
    @(negedge clk);
    if (cycle - confirm > 100) test_fail("no prefetch after the confirming cycle");
  end
  latency = issue_rise_cycle - confirm;
  wait_idle();

  // Stimulus as planned
  if (eng_accesses.size() - first_access != 6)
    test_fail($sformatf("repetition %0d: %0d accesses seen, 6 sent", repeat_index,
                        eng_accesses.size() - first_access));
  for (int i = 0; i < 3; i++) begin
    eng_access_t older = eng_accesses[first_access+2*i];
    eng_access_t newer = eng_accesses[first_access+2*i+1];
    longint planned = confirm - longint'(Spacing * (2 - i));
    if (older.lane != 0 || older.pc != page_pc || older.cycle != planned ||
        newer.lane != 1 || newer.pc != line_pc || newer.cycle != planned ||
        older.kind != AccMiss || newer.kind != AccMiss)
      test_fail($sformatf("repetition %0d: pair %0d not presented as planned", repeat_index, i));
  end

  // Lane 1's candidates only, the first taken as valid rose
  stride_issued_from(first_issue, seen_lines, seen_cycles);
  eng_compare_lines($sformatf("repetition %0d", repeat_index), seen_lines, line_expected);
  if (eng_issues.size() - first_issue != seen_lines.size())
    test_fail($sformatf("repetition %0d: a request from another engine", repeat_index));
  if (seen_cycles[0] != issue_rise_cycle)
    test_fail($sformatf("repetition %0d: first request taken at %0d, valid rose at %0d",
                        repeat_index, seen_cycles[0], issue_rise_cycle));
endtask

task automatic test_latency6_empty_burst();
  localparam int Repeats = 6;
  localparam int Limit = 6;
  longint latency[Repeats];
  string text = "";
  int late = 0;
  logic [31:0] drops;

  // global enable, region mode 2 MiB, stride engine alone, static
  reg_write(RegCtrl, 32'h013);
  set_exact(1);
  for (int i = 0; i < Repeats; i++) begin
    empty_burst_latency(i, latency[i]);
    text = {text, $sformatf(" %0d", latency[i])};
    if (latency[i] > Limit) late++;
  end
  reg_read(cnt_eng(EngStride, CntBurstDrop), drops);
  $display("figure: latency6_empty_burst first lane-1 prefetch after the confirming cycle, lane 0 with no candidate in its page:%s cycles, limit %0d, stride burst drops %0d",
           text, Limit, drops);
  if (late > 0)
    test_fail($sformatf("%0d of %0d repetitions above %0d cycles:%s", late, Repeats, Limit,
                        text));
  if (drops != 0) test_fail($sformatf("stride burst drops %0d", drops));
endtask
