// A unit-stride sweep under a static row, with the lead of every prefetch over the newest
// demand line. An access every twelfth cycle gives each trigger time to issue before the next.
task automatic stream_ranges_lead(input int distance, input int degree,
                                  input logic [LineW-1:0] first);
  reg_write(reg_eng_static(EngStream), row(distance, degree, 1));
  max_lead = -1;
  stream_sweep(first, 1, 160, 1, 12);
  wait_idle();
  $display("distance %0d degree %0d: lead %0d lines", distance, degree, max_lead);
  if (max_lead != distance)
    test_fail($sformatf("lead of %0d lines with distance %0d", max_lead, distance));
endtask

// Short streams with confirmations C. A stream of C accesses has C - 1 confirmations and never
// issues, one of C + 1 accesses becomes active on its last access and issues.
task automatic stream_ranges_confirm(input int confirmations, input logic [LineW-1:0] region);
  int short_issued = 0;
  int long_issued = 0;

  reg_write(RegStream, stream_value(8, confirmations));
  for (int n = 0; n < 8; n++) begin
    stream_sweep(region + LineW'(n) * 46'h100, 1, confirmations, 1, 4);
    stream_sweep(region + 46'h4000 + LineW'(n) * 46'h100, 1, confirmations + 1, 1, 4);
  end
  wait_idle();
  for (int n = 0; n < 8; n++) begin
    short_issued += stream_issued_between(region + LineW'(n) * 46'h100,
                                          region + LineW'(n) * 46'h100 + 46'hFF);
    long_issued += stream_was_issued(region + 46'h4000 + LineW'(n) * 46'h100 +
                                     LineW'(confirmations + 1));
  end
  $display("confirmations %0d: %0d lines issued for streams of %0d accesses, %0d of 8 streams of %0d accesses issued the next line",
           confirmations, short_issued, confirmations, long_issued, confirmations + 1);
  if (short_issued != 0)
    test_fail($sformatf("confirmations %0d: a stream of %0d accesses issued", confirmations,
                        confirmations));
  if (long_issued != 8)
    test_fail($sformatf("confirmations %0d: %0d of 8 streams of %0d accesses issued",
                        confirmations, long_issued, confirmations + 1));
endtask

// With an L2-fill threshold of 3 and LLC sampling off, the candidates of confirmation count 2
// fill the LLC only and those of count 3 the L2.
task automatic stream_ranges_fill(input logic [LineW-1:0] first);
  int llc_before = 0;
  int llc_fills = 0;

  foreach (issued_fills[i]) if (issued_fills[i] == FillLlc) llc_before++;
  reg_write(RegIssue, issue_value(48, 3, 0));
  stream_sweep(first, 1, 40, 1, 8);
  wait_idle();
  foreach (issued_fills[i]) if (issued_fills[i] == FillLlc) llc_fills++;
  llc_fills -= llc_before;
  $display("L2-fill threshold 3: %0d LLC-only requests, the first trigger's four expected", llc_fills);
  if (llc_fills != 4)
    test_fail($sformatf("%0d LLC-only requests at an L2-fill threshold of 3", llc_fills));
  reg_write(RegIssue, IssueReset);
endtask

task automatic test_stream_ranges();
  stream_alone(0);
  set_exact(1);
  stream_ranges_lead(64, 8, line_of(52'h0_3200_0000));
  stream_ranges_lead(1, 1, line_of(52'h0_3220_0000));
  reg_write(reg_eng_static(EngStream), row(16, 4, 1));
  stream_ranges_confirm(1, line_of(52'h0_3240_0000));
  stream_ranges_confirm(3, line_of(52'h0_3280_0000));
  reg_write(RegStream, StreamReset);
  stream_ranges_fill(line_of(52'h0_32C0_0000));
endtask
