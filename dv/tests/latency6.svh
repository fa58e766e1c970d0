// Confirms a stride on the given lane after two training accesses and returns the cycles from
// the confirming access to issue valid.
task automatic measure_latency(input int lane, input bit older_access, input logic [PcW-1:0] pc,
                               input logic [PaW-1:0] base, output longint latency);
  logic [PaW-1:0] confirm = base + 512;
  longint start = cycle;
  longint seen;

  direct_access(pc, base, 0);
  direct_gap(12);
  direct_access(pc, base + 256, 0);
  direct_gap(12);
  if (lane == 1) begin
    if (older_access) direct_access(pc + 64'h1000, base + 52'h8_0000, 0);
    else direct_lane1();
  end
  direct_access(pc, confirm, 0);

  while (!(train_addr[lane] == confirm && train_cycle[lane] > start)) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail($sformatf("confirming access never seen on lane %0d", lane));
  end
  seen = train_cycle[lane];
  while (issue_rise_cycle <= seen) begin
    @(negedge clk);
    if (cycle - seen > 100) test_fail($sformatf("no prefetch after the access on lane %0d", lane));
  end
  latency = issue_rise_cycle - seen;
  wait_idle();
endtask

task automatic test_latency6();
  longint latency[3];
  string labels[3] = '{"lane 0", "lane 1 alone", "lane 1 behind lane 0"};

  set_exact(1);
  measure_latency(0, 0, 64'h8000_5000, 52'h0_0510_0000, latency[0]);
  measure_latency(1, 0, 64'h8000_5104, 52'h0_0520_0000, latency[1]);
  measure_latency(1, 1, 64'h8000_5208, 52'h0_0530_0000, latency[2]);
  foreach (latency[i]) $display("latency %s: %0d cycles", labels[i], latency[i]);
  foreach (latency[i])
    if (latency[i] > 6) test_fail($sformatf("latency %s is %0d cycles, limit 6", labels[i],
                                            latency[i]));
endtask
