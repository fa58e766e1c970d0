// Unit testbench of the L2 bank's prefetch queue.
module apf_l2_pfq_tb;
  import apf_pkg::*;
  import apf_l2_pkg::*;

  localparam l2_cfg_t Cfg = L2DefaultCfg;
  localparam int unsigned Depth = Cfg.PrefetchEntries;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // DUT
  logic clk;
  logic rst_n;
  logic tick;
  logic [AgeW-1:0] age_limit;
  logic flush;
  logic discard;
  logic push;
  issue_req_t push_prefetch;
  logic space;
  logic head_valid;
  issue_req_t head;
  logic head_aged;
  logic pop;
  logic [CountW-1:0] removed;
  logic empty;

  apf_l2_pfq #(
      .Cfg      (Cfg),
      .PrefetchT(issue_req_t)
  ) u_pfq (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .age_limit_i    (age_limit),
      .flush_i        (flush),
      .discard_i      (discard),
      .push_i         (push),
      .push_prefetch_i(push_prefetch),
      .space_o        (space),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_aged_o    (head_aged),
      .pop_i          (pop),
      .removed_o      (removed),
      .empty_o        (empty)
  );

  initial clk = 1'b0;
  always #50 clk = ~clk;

  // REFERENCE
  // An entry keeps the tick count after the edge that wrote it, so its age is the ticks since.
  typedef struct {
    issue_req_t prefetch;
    int         ticks_at_write;
    int         written;         // cycle of the write
  } entry_t;

  entry_t queue[$];
  int ticks;
  int phase;  // cycle within the tick period

  // Results
  int passed;
  int failed;
  int cycle;
  int serial;
  int count_pushed;
  int count_popped;
  int count_aged;
  int count_removed;
  int count_full;
  bit seen_aged;
  int seen_head_serial;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic issue_req_t make_prefetch();
    issue_req_t p;
    p.line   = LineW'(serial);  // names the prefetch
    p.fill   = fill_e'($urandom_range(1));
    p.source = engine_e'($urandom_range(NumEngines - 1));
    p.conf   = ConfW'($urandom());
    serial++;
    return p;
  endfunction

  // One cycle from a falling edge to the next. The test sets push, pop, flush, discard and the
  // limit before the step, and the step drops a push without space and a pop without a head.
  task automatic step();
    int expected_removed;
    bit pushed;
    bit popped;

    tick = phase == TickCycles - 1;
    if (!space || discard) push = 1'b0;
    if (queue.size() == 0) pop = 1'b0;
    #1;

    check(space == (queue.size() < Depth), "space");
    check(empty == (queue.size() == 0), "empty");
    check(head_valid == (queue.size() != 0), "head valid");
    if (queue.size() != 0) begin
      int age;
      age = ticks - queue[0].ticks_at_write;
      check(head == queue[0].prefetch, $sformatf("head is prefetch %0d", queue[0].prefetch.line));
      check(head_aged == (flush || age >= int'(age_limit)), $sformatf(
            "head aged %0b at age %0d, limit %0d, flush %0b", head_aged, age, age_limit, flush));
      seen_aged = head_aged;
      seen_head_serial = int'(head.line);
    end else begin
      check(!head_aged, "no aged head without a head");
      seen_aged = 1'b0;
    end
    expected_removed = discard ? queue.size() - int'(pop) : 0;
    check(int'(removed) == expected_removed, $sformatf(
          "%0d removed, expected %0d", removed, expected_removed));
    if (queue.size() == Depth) count_full++;

    pushed = push;
    popped = pop;
    @(posedge clk);
    cycle++;
    if (tick) ticks++;
    phase = (phase + 1) % TickCycles;
    if (popped) begin
      void'(queue.pop_front());
      count_popped++;
      if (seen_aged) count_aged++;
    end
    if (discard) begin
      count_removed += queue.size();
      queue.delete();
    end
    if (pushed) begin
      queue.push_back('{prefetch: push_prefetch, ticks_at_write: ticks, written: cycle - 1});
      count_pushed++;
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    flush = 1'b0;
    discard = 1'b0;
    tick = 1'b0;
    push_prefetch = '0;
    queue.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DIRECTED TESTS
  // A limit of N ticks drops a waiting head after 16(N - 1) + 1 to 16N cycles in the queue
  task automatic test_age_bounds();
    for (int limit = 1; limit <= 3; limit++) begin
      for (int start = 0; start < TickCycles; start++) begin
        int waited;
        age_limit = AgeW'(limit);
        while (phase != start) step();
        push = 1'b1;
        push_prefetch = make_prefetch();
        step();
        // Count the cycles after the write in which the head is not yet aged
        waited = 0;
        do begin
          step();
          if (!seen_aged) waited++;
        end while (!seen_aged && waited < TickCycles * (limit + 1));
        check(waited >= TickCycles * (limit - 1) + 1 && waited <= TickCycles * limit, $sformatf(
              "limit %0d acts after %0d cycles in the queue, written at phase %0d",
              limit,
              waited,
              start
              ));
        pop = 1'b1;
        step();
      end
    end
  endtask

  // First in, first out at one push and one pop a cycle. A full queue has no space even when its
  // head leaves, because the port's ready does not wait for the pop.
  task automatic test_order_and_rate();
    int first;
    age_limit = AgeW'(PrefetchAgeReset);
    first = serial;
    for (int n = 0; n < Depth; n++) begin
      push = 1'b1;
      push_prefetch = make_prefetch();
      step();
    end
    check(!space, "no space with every entry taken");
    pop = 1'b1;
    step();
    check(seen_head_serial == first, "the first prefetch leaves first");
    for (int n = 1; n < 20; n++) begin
      check(space, "space at one push and one pop a cycle");
      pop = 1'b1;
      push = 1'b1;
      push_prefetch = make_prefetch();
      step();
      check(seen_head_serial == first + n, "heads leave in order");
    end
    while (queue.size() != 0) begin
      pop = 1'b1;
      step();
    end
  endtask

  // A raised limit turns an aged head back into a queued prefetch until it reaches the new
  // limit. Every step checks the head against the limit it sees.
  task automatic test_limit_raise();
    int limits[5] = '{2, 3, 4, 16, 4095};
    int entries = Depth < 3 ? Depth : 3;
    foreach (limits[n]) begin
      int waited = $urandom_range(36, 17);
      age_limit = AgeW'(1);
      for (int e = 0; e < entries; e++) begin
        push = 1'b1;
        push_prefetch = make_prefetch();
        step();
      end
      for (int c = entries; c < waited; c++) step();
      check(seen_aged, $sformatf("head aged at limit 1 after %0d cycles", waited));
      age_limit = AgeW'(limits[n]);
      step();
      if (limits[n] > 3) check(!seen_aged, $sformatf("head below a raised limit of %0d", limits[n]));
      for (int c = 0; c < 3 * TickCycles; c++) step();
      if (limits[n] <= 3) check(seen_aged, $sformatf("head aged again at a limit of %0d", limits[n]));
      while (queue.size() != 0) begin
        pop = 1'b1;
        step();
      end
    end
  endtask

  // A flush makes every head a drop at any age
  task automatic test_flush();
    age_limit = AgeW'(4095);
    for (int n = 0; n < Depth; n++) begin
      push = 1'b1;
      push_prefetch = make_prefetch();
      step();
    end
    flush = 1'b1;
    for (int n = 0; n < Depth; n++) begin
      pop = 1'b1;
      step();
      check(seen_aged, "a queued prefetch leaves as a drop during a flush");
    end
    flush = 1'b0;
    step();
    check(empty, "queue empty after the flush drops");
  endtask

  // An engine reset removes every entry, less one issued in the same cycle
  task automatic test_discard();
    for (int popping = 0; popping < 2; popping++) begin
      for (int n = 0; n < Depth; n++) begin
        push = 1'b1;
        push_prefetch = make_prefetch();
        step();
      end
      discard = 1'b1;
      pop = 1'(popping);
      step();
      step();
      discard = 1'b0;
      step();
      check(empty, "queue empty after an engine reset");
      push = 1'b1;
      push_prefetch = make_prefetch();
      step();
      check(!empty, "a prefetch is taken in the first cycle after the reset");
      pop = 1'b1;
      step();
    end
  endtask

  task automatic run_random(input int cycles, input int push_percent, input int pop_percent);
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(999) < 5) age_limit = AgeW'($urandom_range(4, 1));
      if ($urandom_range(999) < 10) flush = !flush;
      if (discard) discard = $urandom_range(99) < 60;
      else discard = $urandom_range(999) < 5;
      push = $urandom_range(99) < push_percent;
      push_prefetch = make_prefetch();
      pop = $urandom_range(99) < pop_percent;
      step();
    end
    flush   = 1'b0;
    discard = 1'b0;
  endtask

  // STIMULUS
  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    serial = 1;
    ticks = 0;
    phase = 0;
    count_pushed = 0;
    count_popped = 0;
    count_aged = 0;
    count_removed = 0;
    count_full = 0;
    age_limit = AgeW'(PrefetchAgeReset);
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_all();
    test_order_and_rate();
    test_age_bounds();
    test_limit_raise();
    test_flush();
    test_discard();
    run_random(3000, 60, 30);
    reset_all();
    run_random(3000, 40, 60);
    run_random(2000, 90, 90);
    while (queue.size() != 0) begin
      pop = 1'b1;
      step();
    end
    check(count_aged > 0 && count_removed > 0 && count_full > 0, "drops, removals and full");
    $display("apf_l2_pfq_tb: %0d pushed, %0d issued, %0d as drops, %0d removed, %0d cycles full",
             count_pushed, count_popped, count_aged, count_removed, count_full);
    $display("apf_l2_pfq_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_l2_pfq_tb failed");
    $finish;
  end

endmodule
