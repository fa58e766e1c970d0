// A large-page stream leaves a 2 MiB tracker at line 43 of a 4 KiB page with its head at line
// 59. Small-page accesses from line 50 on are inside its window but have the other region
// size, so they allocate a 4 KiB tracker, which never proposes past line 63 of the page.
task automatic test_rev3_region_size();
  logic [LineW-1:0] page = line_of(52'h0_5800_0000) + 46'h1C0;
  int beyond;

  stream_alone();
  set_exact(1);
  stream_sweep(page + 46'd30, 1, 14, 1, 6, 64'h8002_A000);
  wait_idle();
  if (!stream_was_issued(page + 46'd59) || stream_was_issued(page + 46'd60))
    test_fail("the 2 MiB tracker's head is not at line 59");

  stream_sweep(page + 46'd50, 1, 14, 0, 6, 64'h8002_A104);
  wait_idle();
  beyond = stream_issued_between(page + 46'd64, page + 46'd200);
  $display("4 KiB accesses next to a 2 MiB tracker: line 63 issued %0d, %0d lines past the page",
           stream_was_issued(page + 46'd63), beyond);
  if (beyond != 0) test_fail($sformatf("%0d lines issued past the 4 KiB page", beyond));
  if (!stream_was_issued(page + 46'd63)) test_fail("the 4 KiB tracker did not reach the page end");
endtask
