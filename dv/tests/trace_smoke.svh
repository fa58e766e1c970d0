task automatic test_trace_smoke();
  // 4 KiB pages on scattered frames, then 2 MiB pages
  run_trace("struct_stride_160", 0);
  wait_traffic_done();
  wait_idle();
  if (issued_count == 0) test_fail("no prefetch on struct_stride_160");
  run_trace("list_walk_2048", 1);
  wait_traffic_done();
endtask
