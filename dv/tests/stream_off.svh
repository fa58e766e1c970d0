// Line index of stream s, each stream in its own 2 MiB region
function automatic logic [LineW-1:0] stream_off_line(input int stream, input int index);
  return line_of(52'h0_3800_0000) + LineW'(stream) * 46'h8000 + 46'h100 + LineW'(index);
endfunction

task automatic test_stream_off();
  localparam int Streams = 4;
  localparam int QueueHeld = 16 + 2;  // pending queue, candidate being checked, output register
  int unsigned stream_on = (CtrlReset | ctrl_enable(EngStream)) & ~ctrl_enable(EngStride) & ~ctrl_adaptive(EngStream);
  longint issued_before_write;
  longint issued_after_write;
  int burst_issued = 0;
  int reissued = 0;
  longint enabled;
  longint start;
  logic [31:0] drops, age_outs;

  // the short memory latency keeps the L2's prefetch MSHRs from stalling the port
  l2.memory_latency = 30;
  reg_write(RegCtrl, stream_on);
  reg_write(reg_eng_static(EngStream), row(64, 8, 1));
  set_exact(1);

  // two accesses per stream leave each tracker one confirmation short
  for (int n = 0; n < Streams; n++) stream_sweep(stream_off_line(n, 0), 1, 2, 1, 3);
  wait_idle();
  if (stream_issued_by[EngStream] != 0) test_fail("unconfirmed streams issued");

  // Four triggers of eight lines in consecutive cycles fill the burst FIFO. The engine is
  // disabled once the first request is out, while most candidates still wait in the FIFO.
  for (int n = 0; n < Streams; n++) direct_access(64'h8002_7000, addr_of(stream_off_line(n, 2)), 1);
  start = cycle;
  while (stream_issued_by[EngStream] == 0) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("the triggers never issued");
  end
  issued_before_write = stream_issued_by[EngStream];
  reg_write(RegCtrl, stream_on & ~ctrl_enable(EngStream));
  issued_after_write = stream_issued_by[EngStream];
  wait_idle();

  for (int n = 0; n < Streams; n++) burst_issued += stream_issued_between(stream_off_line(n, 3),
                                                                         stream_off_line(n, 10));
  reg_read(cnt_eng(EngStream, CntBurstDrop), drops);
  reg_read(cnt_eng(EngStream, CntBurstAgeOut), age_outs);
  $display("%0d of %0d burst lines issued, %0d before the disable write, %0d during it, %0d after it; burst drops %0d, age-outs %0d",
           burst_issued, 8 * Streams, issued_before_write, issued_after_write - issued_before_write,
           burst_issued - issued_after_write, drops, age_outs);
  if (burst_issued - issued_after_write > QueueHeld)
    test_fail($sformatf("%0d requests of the disabled engine after its disable",
                        burst_issued - issued_after_write));
  if (burst_issued == 8 * Streams) test_fail("every burst line issued despite the disable");
  if (drops != 0 || age_outs != 0) test_fail("the emptied burst FIFO was counted");

  // The trackers kept their heads, so the discarded lines are never proposed again
  reg_write(RegCtrl, stream_on);
  enabled = cycle;
  for (int n = 0; n < Streams; n++) stream_sweep(stream_off_line(n, 3), 1, 4, 1, 10);
  wait_idle();
  for (int n = 0; n < Streams; n++)
    for (int k = 3; k <= 10; k++)
      if (stream_was_issued(stream_off_line(n, k)) &&
          stream_issue_cycle[stream_off_line(n, k)] > enabled)
        reissued++;
  if (reissued != 0) test_fail($sformatf("%0d discarded lines proposed again", reissued));
  for (int n = 0; n < Streams; n++)
    if (stream_issued_between(stream_off_line(n, 11), stream_off_line(n, 80)) == 0)
      test_fail($sformatf("stream %0d did not resume after the enable", n));
endtask
