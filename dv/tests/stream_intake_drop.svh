// Two streams on the two lanes, one new line each per cycle for the given number of cycles.
// With lane1_only set, every third cycle carries lane 1 alone.
task automatic stream_intake_burst(input logic [LineW-1:0] first_a, input logic [LineW-1:0] first_b,
                                   input int cycles, input bit lane1_only);
  for (int i = 0; i < cycles; i++) begin
    if (lane1_only && i % 3 == 2) direct_lane1();
    else direct_access(64'h8002_2000, addr_of(first_a + LineW'(i)), 1);
    direct_access(64'h8002_2104, addr_of(first_b - LineW'(i)), 1);
    direct_gap(0);
  end
endtask

task automatic test_stream_intake_drop();
  int unsigned bursts[4] = '{6, 12, 20, 40};
  logic [31:0] drops;
  logic [LineW-1:0] first_a, first_b;
  longint unsigned expected;
  string lane1_text;
  longint start;

  // Distance 4 and degree 1 make one candidate per access taken from the FIFO, which the
  // issue queue keeps up with. The short memory latency keeps the in-flight count below the cap.
  l2.memory_latency = 30;
  l2.demand_mshrs = 1 << 20;
  stream_alone(0);
  reg_write(reg_eng_static(EngStream), row(4, 1, 1));
  set_exact(1);

  foreach (bursts[i]) begin
    first_a = line_of(52'h0_2600_0000) + LineW'(i) * 46'h8000 + 46'h100;
    first_b = line_of(52'h0_2700_0000) + LineW'(i) * 46'h8000 + 46'h4000;
    lane1_text = i == 3 ? " with lane 1 alone in every third" : "";
    stream_intake_burst(first_a, first_b, bursts[i], i == 3);
    wait_idle();
    reg_read(cnt_eng(EngStream, CntIntakeDrop), drops);
    $display("burst of %0d cycles%s: intake drops %0d in all", bursts[i], lane1_text, drops);
  end

  // An access takes the row in force when it leaves the FIFO, so with a backlog some accesses
  // presented before the write use the new, LLC-only row.
  first_a = line_of(52'h0_2600_0000) + 46'h20000 + 46'h100;
  first_b = line_of(52'h0_2700_0000) + 46'h20000 + 46'h4000;
  stream_intake_burst(first_a, first_b, 16, 0);
  start = cycle;
  while (!stream_first_kind.exists(first_a + 46'd5)) begin
    @(negedge clk);
    if (cycle - start > 200) test_fail("the burst never reached the port");
  end
  reg_write(reg_eng_static(EngStream), row(4, 1, 0));
  wait_idle();
  reg_write(reg_eng_static(EngStream), row(4, 1, 1));

  reg_read(cnt_eng(EngStream, CntIntakeDrop), drops);
  expected = apf_model_counter(cnt_eng(EngStream, CntIntakeDrop));
  if (drops != expected)
    test_fail($sformatf("stream intake drops %0d, model %0d", drops, expected));
  if (drops == 0) test_fail("no access was dropped at the intake FIFO");
  if (stream_issued_by[EngStream] == 0) test_fail("nothing issued by the stream engine");
endtask
