// Three interleaved streams, one access every eighth cycle, while a row is rewritten at random
// times. An access takes the row in force when it leaves the intake FIFO, which the model
// follows, so exact mode holds. One access every eighth cycle keeps even degree 8 from
// overflowing the burst FIFO, and the short memory latency keeps the count below the cap.
task automatic stream_dist_deg_phase(input int unsigned row_addr,
                                     input logic [LineW-1:0] region);
  for (int i = 0; i < 240; i++) begin
    direct_access(64'h8002_5000, addr_of(region + 46'h100 + LineW'(i / 3) +
                                         LineW'(i % 3) * 46'h2000), 1);
    direct_gap(7);
  end
  for (int i = 0; i < 8; i++) begin
    wait_cycles(rng.range(40, 250));
    reg_write(row_addr, row(rng.range(1, 64), rng.range(1, 8), rng.range(0, 1)));
  end
  wait_traffic_done();
  wait_idle();
endtask

task automatic test_stream_dist_deg_write();
  longint issued_before;

  l2.memory_latency = 30;
  set_exact(1);

  // static row
  stream_alone(0);
  stream_dist_deg_phase(reg_eng_static(EngStream), line_of(52'h0_3400_0000));
  if (stream_issued_by[EngStream] == 0) test_fail("no prefetch with the static row");

  // row of the current level
  issued_before = stream_issued_by[EngStream];
  stream_alone(1);
  stream_dist_deg_phase(reg_eng_level(EngStream, ResetLevel), line_of(52'h0_3440_0000));
  if (stream_issued_by[EngStream] == issued_before)
    test_fail("no prefetch with the level row");
endtask
