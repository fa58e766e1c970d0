task automatic test_stall_long();
  logic [31:0] value;
  logic [PcW-1:0] pcs[4] = '{64'h8000_3000, 64'h8000_3104, 64'h8000_3208, 64'h8000_330C};

  l2.ready_mode = 2;
  l2.ready_high_min = 20;
  l2.ready_high_max = 200;
  l2.ready_low_min = 200;
  l2.ready_low_max = 900;

  // four interleaved sweeps, two accesses a cycle at times
  for (int i = 0; i < 600; i++) begin
    for (int stream = 0; stream < 4; stream++)
      direct_access(pcs[stream], 52'h0_1000_0000 + PaW'(stream) * 52'h10_0000 +
                    PaW'(i) * PaW'(64 * (stream + 1)), stream[0]);
    direct_gap(rng.range(0, 6));
  end
  while (core.direct.size() > 0) begin
    wait_cycles(97);
    read_status(value);
  end

  wait_traffic_done();

  // Deep bursts two a cycle against a queue age limit of one tick, so that bursts wait at
  // the head of the burst FIFO longer than the limit.
  reg_write(RegCtrl, CtrlReset & ~(1 << 8));
  reg_write(reg_eng_static(0), row(64, 8, 1));
  reg_write(RegAge, age_value(1, 256));
  for (int stream = 0; stream < 4; stream++)
    direct_sweep(pcs[stream] + 64'h10, 52'h0_1E00_0000 + PaW'(stream) * 52'h20_0000, 64, 300, 1,
                 0);
  while (core.direct.size() > 0) begin
    wait_cycles(41);
    read_status(value);
  end

  reg_read(cnt_eng(0, CntBurstAgeOut), value);
  $display("burst age-outs %0d", value);
  if (value == 0) test_fail("no burst aged out with a queue age limit of one tick");
  reg_read(CntQueueAgeOut, value);
  $display("queue age-outs %0d", value);
  reg_read(cnt_eng(0, CntQueueFullDrop), value);
  $display("queue-full drops %0d", value);
  if (issued_count == 0) test_fail("no prefetch issued");
endtask
