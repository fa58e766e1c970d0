// Stream s runs upwards from line 0x100 of its own 2 MiB region.
function automatic logic [LineW-1:0] stream_trackers_line(input int stream, input int index);
  return line_of(52'h0_4000_0000) + LineW'(stream) * 46'h8000 + 46'h100 + LineW'(index);
endfunction

task automatic stream_trackers_touch(input int stream, input int index);
  direct_access(64'h8002_4000, addr_of(stream_trackers_line(stream, index)), 1);
  direct_gap(5);
endtask

task automatic test_stream_trackers();
  localparam int Trackers = 32;
  int after[3];

  // the short memory latency keeps the L2's prefetch MSHRs from stalling the port
  l2.memory_latency = 30;
  stream_alone();
  set_exact(1);

  // 32 confirmed streams fill every tracker, then streams 1 to 31 are touched again, which
  // leaves stream 0 least recently used
  for (int n = 0; n < Trackers; n++)
    for (int i = 0; i < 3; i++) stream_trackers_touch(n, i);
  for (int n = 1; n < Trackers; n++) stream_trackers_touch(n, 3);
  wait_idle();
  for (int n = 0; n < Trackers; n++)
    if (stream_issued_between(stream_trackers_line(n, 3), stream_trackers_line(n, 40)) == 0)
      test_fail($sformatf("stream %0d never issued", n));

  // A new stream replaces stream 0 and stream 2 goes on. Stream 0 comes back and replaces
  // stream 1, the least recently used at that point, and stream 1 then replaces stream 3.
  // Reset rows leave the heads of streams 0, 1 and 2 at lines 6, 10 and 14.
  stream_trackers_touch(Trackers, 0);
  stream_trackers_touch(2, 4);
  stream_trackers_touch(0, 3);
  stream_trackers_touch(1, 4);
  wait_idle();

  after[0] = stream_issued_between(stream_trackers_line(0, 7), stream_trackers_line(0, 40));
  after[1] = stream_issued_between(stream_trackers_line(1, 11), stream_trackers_line(1, 40));
  after[2] = stream_issued_between(stream_trackers_line(2, 11), stream_trackers_line(2, 40));
  $display("lines proposed past the earlier head: stream 0 %0d, stream 1 %0d, stream 2 %0d",
           after[0], after[1], after[2]);
  if (after[0] != 0) test_fail("stream 0 proposed after its tracker was replaced");
  if (after[1] != 0) test_fail("stream 1 proposed after its tracker was replaced");
  if (after[2] == 0) test_fail("stream 2 lost its tracker");
endtask
