// Streams trained in 4 KiB mode keep 4 KiB trackers after the switch to 2 MiB mode. A
// large-page access then has the other region size, misses them and needs a new tracker of its
// own, while a small-page access still extends its old tracker within the page.
task automatic test_stream_region_switch();
  logic [LineW-1:0] large_first = line_of(52'h0_3600_0000) + 46'h20;  // large-page accesses
  logic [LineW-1:0] small_first = line_of(52'h0_3680_0000) + 46'h20;  // small-page accesses
  longint switched;
  int early;

  reg_write(RegCtrl, (CtrlReset | ctrl_enable(EngStream)) & ~ctrl_enable(EngStride) & ~32'h2);
  set_exact(1);
  stream_sweep(large_first, 1, 8, 1, 6, 64'h8002_6000);
  stream_sweep(small_first, 1, 8, 0, 6, 64'h8002_6104);
  wait_idle();
  if (stream_issued_between(large_first + 46'd8, large_first + 46'd31) == 0)
    test_fail("no prefetch on the large-page stream in 4 KiB mode");
  if (stream_issued_between(large_first + 46'd32, large_first + 46'd80) != 0)
    test_fail("a 4 KiB tracker proposed past its page");

  reg_write(RegCtrl, (CtrlReset | ctrl_enable(EngStream)) & ~ctrl_enable(EngStride));
  switched = cycle;

  // Large page: the first two accesses only allocate and confirm, the third triggers
  stream_sweep(large_first + 46'd8, 1, 20, 1, 8, 64'h8002_6000);
  // Small page: the next access matches the kept tracker and triggers at once
  stream_sweep(small_first + 46'd8, 1, 20, 0, 8, 64'h8002_6104);
  wait_idle();

  early = 0;
  foreach (stream_issue_cycle[line])
    if (line >= large_first && line <= large_first + 46'd80 && stream_issue_cycle[line] > switched &&
        stream_issue_cycle[line] <= stream_first_cycle[large_first + 46'd10])
      early++;
  $display("after the switch: %0d large-page lines issued before the third access, %0d past the old page in all; small-page lines past the page %0d",
           early, stream_issued_between(large_first + 46'd32, large_first + 46'd80),
           stream_issued_between(small_first + 46'd32, small_first + 46'd80));
  if (early != 0) test_fail("a large-page access extended a 4 KiB tracker after the switch");
  if (stream_issued_between(large_first + 46'd32, large_first + 46'd80) == 0)
    test_fail("no 2 MiB tracker formed after the switch");
  if (stream_issued_between(small_first + 46'd32, small_first + 46'd80) != 0)
    test_fail("the kept 4 KiB tracker proposed past its page");
  if (!stream_was_issued(small_first + 46'd31)) test_fail("the kept 4 KiB tracker stopped proposing");
endtask
