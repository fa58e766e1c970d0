// An access in the first cycle after each reset ends: requests and a prefetch presented in
// sweep cycle 0 are taken in cycle SetsPerBank, an APB transfer is served at once, and after an
// engine reset with nothing in flight a prefetch and requests are taken in its first cycle.
task automatic test_l2_first_cycle();
  logic [31:0] value;
  logic err;
  longint taken;
  line_t line = line_at(1, 17, 'hA00);

  wait_sweep();
  upstream[0].read(line);
  wait_done();

  // L2 reset: items queued during the reset go out in its first cycle
  @(posedge clk);
  #2;
  rst_ni = 0;
  pf_rst_ni = 0;
  wait_cycles(2);
  upstream[0].read(line);
  upstream[1].read(line + 1);
  prefetcher.prefetch(line + 2, FillL2, EngStream);
  release_next = 1;
  @(negedge clk);
  rst_ni = 1;
  pf_rst_ni = 1;
  release_next = 0;
  apb_transfer(0, ApbAddrW'(RegStatus), 0, 4'h0, 3'b000, value, err, 0);
  if (err) test_fail("PSLVERR on the first transfer after reset");
  if (!(value & StatusSweepBusy)) test_fail($sformatf("STATUS 0x%08h during the sweep", value));
  if (cycle != sweep_start + 1) test_fail("APB transfer in the first cycle took a wait state");
  wait_done();
  for (int port = 0; port < NumPorts; port++)
    expect_count($sformatf("port %0d transfer cycle after the sweep start", port),
                 req_taken_cycle[port] - sweep_start, Cfg.SetsPerBank);
  expect_count("prefetch transfer cycle after the sweep start",
               prefetch_taken_cycle - sweep_start, Cfg.SetsPerBank);

  // engine reset with nothing in flight
  wait_idle();
  @(negedge clk);
  pf_rst_ni = 0;
  wait_cycles(2);
  prefetcher.prefetch(line + 3, FillLlc, EngSpatial);
  upstream[0].read(line + 4);
  upstream[1].read(line + 5);
  engine_release_next = 1;
  @(negedge clk);
  pf_rst_ni = 1;
  engine_release_next = 0;
  wait_done();
  expect_count("prefetch transfer cycle after the engine reset",
               prefetch_taken_cycle - engine_reset_end, 0);
  for (int port = 0; port < NumPorts; port++)
    expect_count($sformatf("port %0d transfer cycle after the engine reset", port),
                 req_taken_cycle[port] - engine_reset_end, 0);
endtask
