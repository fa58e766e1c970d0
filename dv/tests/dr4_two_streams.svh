// A copy loop b[i] = a[i] over 8-byte elements, with a and b in one 2 MiB region 1 MiB apart.
// The window keeps a tracker for each, so both streams are prefetched.
task automatic test_dr4_two_streams();
  localparam int Lines = 256;
  logic [PaW-1:0] a = 52'h0_5400_0000;
  logic [PaW-1:0] b = 52'h0_5410_0000;
  logic [LineW-1:0] lines_a[$];
  logic [LineW-1:0] lines_b[$];
  real coverage_a, coverage_b;

  stream_alone();
  set_exact(1);
  for (int i = 0; i < 8 * Lines; i++) begin
    direct_access(64'h8002_8000, a + PaW'(8 * i), 1);
    direct_access(64'h8002_8104, b + PaW'(8 * i), 1);
    direct_gap(0);
  end
  wait_idle();

  // the first three lines of each stream confirm its tracker
  for (int i = 3; i < Lines; i++) begin
    lines_a.push_back(line_of(a) + LineW'(i));
    lines_b.push_back(line_of(b) + LineW'(i));
  end
  coverage_a = stream_coverage(lines_a);
  coverage_b = stream_coverage(lines_b);
  $display("figure: dr4_two_streams coverage of a %0.3f, of b %0.3f over %0d lines each after the first three, %0d requests",
           coverage_a, coverage_b, Lines - 3, stream_issued_by[EngStream]);
  if (coverage_a < PerfCoverageTarget)
    test_fail($sformatf("stream a coverage %0.3f below %0.2f", coverage_a, PerfCoverageTarget));
  if (coverage_b < PerfCoverageTarget)
    test_fail($sformatf("stream b coverage %0.3f below %0.2f", coverage_b, PerfCoverageTarget));
endtask
