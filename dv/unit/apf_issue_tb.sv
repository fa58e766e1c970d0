// Unit testbench of the issue queue.
module apf_issue_tb;
  import apf_pkg::*;

  localparam int unsigned Pending = DefaultCfg.PendingEntries;
  localparam int unsigned Recent = DefaultCfg.RecentEntries;
  localparam int unsigned Inflight = DefaultCfg.InflightEntries;

  typedef struct {
    logic [LineW-1:0] line;
    fill_e            fill;
    engine_e          source;
    logic [ConfW-1:0] conf;
    int               cycle;
  } issued_t;

  typedef struct {
    logic [LineW-1:0] line;
    int               due;
  } fill_t;

  // DUT
  logic clk;
  logic rst_n;
  logic [NumEngines-1:0] cand_valid;
  cand_t [NumEngines-1:0] cand;
  logic [NumEngines-1:0] cand_ready;
  settings_t settings;
  cmd_t cmd;
  logic issue_valid;
  logic issue_ready;
  issue_req_t issue;
  feedback_t feedback;
  logic tick;
  logic [OutstandW-1:0] outstanding;
  issue_events_t events;

  apf_issue #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cand_valid_i (cand_valid),
      .cand_i       (cand),
      .cand_ready_o (cand_ready),
      .settings_i   (settings),
      .cmd_i        (cmd),
      .issue_valid_o(issue_valid),
      .issue_ready_i(issue_ready),
      .issue_o      (issue),
      .feedback_i   (feedback),
      .tick_o       (tick),
      .outstanding_o(outstanding),
      .events_o     (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  cand_t cand_queue[NumEngines][$];
  int taken_cycle[$];  // cycles in which a candidate was taken
  issued_t issued[$];
  fill_t fills[$];  // responder queue
  logic [LineW-1:0] manual_fills[$];
  bit auto_fill;
  int fill_delay;
  bit ready_random;
  bit ready_level;
  bit flush_request;
  int first_valid_cycle;
  int timeout_cycles[$];

  // event totals
  int n_issued[NumEngines];
  int n_full_drop[NumEngines];
  int n_replace[NumEngines];
  int n_age_out;
  int n_spurious;
  int n_timeout;

  // lines the L2 holds, for the no-duplicate check
  int holds[logic [LineW-1:0]];

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic cand_t make_cand(input logic [LineW-1:0] line, input int conf,
                                      input int engine, input fill_e fill = FillL2);
    cand_t c;
    c.line         = line;
    c.trigger_line = line;
    c.region_2m    = 1'b0;
    c.no_limit     = 1'b0;
    c.conf         = ConfW'(conf);
    c.fill         = fill;
    c.source       = engine_e'(engine);
    return c;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int e = 0; e < NumEngines; e++) begin
        if (cand_valid[e] && cand_ready[e]) begin
          void'(cand_queue[e].pop_front());
          taken_cycle.push_back(cycle);
        end
      end
      if (issue_valid && first_valid_cycle < 0) begin
        first_valid_cycle = cycle;
      end
      if (issue_valid && issue_ready) begin
        issued.push_back('{issue.line, issue.fill, issue.source, issue.conf, cycle});
        check(!holds.exists(issue.line), $sformatf(
              "line %h issued while the L2 holds it", issue.line));
        holds[issue.line] = 1;
        if (auto_fill) begin
          fills.push_back('{issue.line, cycle + fill_delay});
        end
      end
      for (int e = 0; e < NumEngines; e++) begin
        n_issued[e] += int'(events.issued[e]);
        n_full_drop[e] += int'(events.queue_full_drop[e]);
        n_replace[e] += int'(events.queue_replace[e]);
      end
      n_age_out += int'(events.queue_age_out);
      n_spurious += int'(events.spurious);
      n_timeout += int'(events.timeout);
      if (events.timeout) begin
        timeout_cycles.push_back(cycle);
      end
      if (feedback.valid && feedback.kind == FbFillDone) begin
        holds.delete(feedback.line);
      end
    end
  end

  // DRIVER
  always @(negedge clk) begin
    cand_valid = '0;
    cand       = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (cand_queue[e].size() > 0) begin
        cand_valid[e] = 1'b1;
        cand[e]       = cand_queue[e][0];
      end
    end
    issue_ready = ready_random ? 1'($urandom_range(0, 1)) : ready_level;
    cmd.flush = flush_request;
    flush_request = 1'b0;
    feedback    = '0;
    if (manual_fills.size() > 0) begin
      feedback.valid = 1'b1;
      feedback.kind  = FbFillDone;
      feedback.line  = manual_fills.pop_front();
    end else if (fills.size() > 0 && fills[0].due <= cycle) begin
      feedback.valid = 1'b1;
      feedback.kind  = FbFillDone;
      feedback.line  = fills[0].line;
      void'(fills.pop_front());
    end
  end

  // HELPERS
  task automatic reset_dut();
    rst_n = 1'b0;
    settings = '0;
    settings.cap = OutstandW'(Inflight);
    settings.l2_fill_threshold = 2'd1;
    settings.llc_sample = '0;
    settings.age_limit = AgeW'(4095);
    settings.inflight_timeout = AgeW'(4095);
    cmd = '0;
    flush_request = 1'b0;
    for (int e = 0; e < NumEngines; e++) begin
      cand_queue[e].delete();
      n_issued[e] = 0;
      n_full_drop[e] = 0;
      n_replace[e] = 0;
    end
    taken_cycle.delete();
    issued.delete();
    fills.delete();
    manual_fills.delete();
    holds.delete();
    timeout_cycles.delete();
    n_age_out = 0;
    n_spurious = 0;
    n_timeout = 0;
    auto_fill = 1'b1;
    fill_delay = 20;
    ready_random = 1'b0;
    ready_level = 1'b1;
    first_valid_cycle = -1;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Push one candidate and wait until the issue queue has taken it.
  task automatic send(input cand_t c);
    int e;
    e = int'(c.source);
    cand_queue[e].push_back(c);
    while (cand_queue[e].size() > 0) @(negedge clk);
  endtask

  // The L2 is taken to drop what it holds, as a flush requires. The driver
  // applies the flush at its next edge together with any queued fill done.
  task automatic flush_pulse();
    holds.delete();
    flush_request = 1'b1;
    @(negedge clk);
    while (cmd.flush) @(negedge clk);
  endtask

  function automatic bit was_issued(input logic [LineW-1:0] line);
    foreach (issued[i]) if (issued[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // TESTS
  task automatic test_latency();
    cand_t c;
    reset_dut();
    c = make_cand(46'h1000, 2, 0);
    cand_queue[0].push_back(c);
    idle(6);
    check(taken_cycle.size() == 1, "latency: candidate taken");
    check(first_valid_cycle - taken_cycle[0] == 2, $sformatf(
          "latency: issue valid %0d cycles after cand_i, expected 2",
          first_valid_cycle - taken_cycle[0]
          ));
    check(
        issued.size() == 1 && issued[0].line == c.line && issued[0].conf == 2'd2 &&
          issued[0].source == EngStride && issued[0].fill == FillL2,
        "latency: request fields");
    check(n_issued[0] == 1, "latency: issued event");

    // A burst of four follows one a cycle.
    for (int k = 1; k <= 4; k++) cand_queue[0].push_back(make_cand(46'h1000 + 46'(k), 2, 0));
    idle(8);
    check(issued.size() == 5 && issued[4].cycle - issued[1].cycle == 3,
          "latency: burst issues one a cycle");
  endtask

  task automatic test_duplicates();
    reset_dut();
    auto_fill = 1'b0;
    send(make_cand(46'h2000, 1, 0));
    idle(4);
    send(make_cand(46'h2000, 3, 1));
    idle(4);
    check(issued.size() == 1, "duplicate: line in flight dropped");
    check(outstanding == 1, "duplicate: one token held");
    manual_fills.push_back(46'h2000);
    idle(4);
    check(outstanding == 0 && n_spurious == 0, "duplicate: fill done returns the token");
    send(make_cand(46'h2000, 3, 0));
    idle(4);
    check(issued.size() == 1, "duplicate: line in the recent-issue filter dropped");

    // After 64 other loads the line has left the filter.
    auto_fill  = 1'b1;
    fill_delay = 4;
    for (int k = 1; k < Recent; k++) cand_queue[0].push_back(make_cand(46'h3000 + 46'(k), 1, 0));
    idle(Recent + 20);
    send(make_cand(46'h2000, 1, 0));
    idle(4);
    check(issued.size() == Recent, "duplicate: still filtered after 63 loads");
    send(make_cand(46'h3fff, 1, 0));
    idle(4);
    send(make_cand(46'h2000, 1, 0));
    idle(4);
    check(issued.size() == Recent + 2 && issued[$].line == 46'h2000,
          "duplicate: issued again once 64 later loads replaced it");

    // A line still in flight after leaving the recent-issue filter.
    auto_fill = 1'b0;
    send(make_cand(46'h2100, 2, 0));
    idle(4);
    auto_fill = 1'b1;
    for (int k = 0; k < Recent; k++) cand_queue[0].push_back(make_cand(46'h3100 + 46'(k), 1, 0));
    idle(Recent + 20);
    check(issued.size() == 2 * Recent + 3 && outstanding == 1,
          "duplicate: 64 loads behind a line in flight");
    send(make_cand(46'h2100, 3, 1));
    idle(4);
    check(issued.size() == 2 * Recent + 3, "duplicate: line in flight dropped after the filter");

    // Back-to-back copies of one line, straight through and through the queue.
    for (int k = 0; k < 3; k++) cand_queue[k].push_back(make_cand(46'h2200, 1, k));
    idle(6);
    ready_level = 1'b0;
    send(make_cand(46'h2300, 1, 0));
    for (int k = 0; k < 4; k++) cand_queue[k].push_back(make_cand(46'h2301, 1, k));
    idle(3);
    ready_level = 1'b1;
    for (int k = 0; k < 4; k++) cand_queue[k].push_back(make_cand(46'h2301, 2, k));
    idle(8);
    check(issued.size() == 2 * Recent + 6, $sformatf(
          "duplicate: back-to-back copies issued once, %0d issued", issued.size()));
  endtask

  task automatic test_region();
    cand_t c;
    reset_dut();
    c = make_cand(46'h4040, 1, 0);
    c.trigger_line = 46'h403f;  // the next 4 KiB page
    send(c);
    idle(4);
    check(issued.size() == 0, "region: candidate past its 4 KiB page dropped");
    c.region_2m = 1'b1;
    send(c);
    idle(4);
    check(issued.size() == 1, "region: same 2 MiB region kept");
    c = make_cand(46'h8000 + 46'h8000, 1, 0);
    c.trigger_line = 46'h8000;
    c.region_2m = 1'b1;
    send(c);
    idle(4);
    check(issued.size() == 1, "region: candidate past its 2 MiB region dropped");
    c.no_limit = 1'b1;
    send(c);
    idle(4);
    check(issued.size() == 2, "region: recorded line without a limit kept");
  endtask

  task automatic test_merge();
    reset_dut();
    ready_level = 1'b0;
    send(make_cand(46'h5000, 0, 0));
    idle(3);
    check(issue_valid && issue.line == 46'h5000, "merge: output register loaded");
    send(make_cand(46'h5001, 1, 0));
    send(make_cand(46'h5001, 3, 1, FillLlc));
    send(make_cand(46'h5001, 2, 2));
    idle(3);
    ready_level = 1'b1;
    idle(5);
    check(issued.size() == 2, "merge: one request per line");
    if (issued.size() == 2) begin
      check(
          issued[1].line == 46'h5001 && issued[1].conf == 2'd3 &&
            issued[1].source == EngStream && issued[1].fill == FillLlc,
          "merge: entry takes the higher confidence with its source and fill");
    end
    check(n_full_drop[0] + n_full_drop[1] + n_full_drop[2] == 0, "merge: no drop counted");
  endtask

  task automatic test_full_queue();
    logic [LineW-1:0] expect_lines[$];
    reset_dut();
    ready_level = 1'b0;
    send(make_cand(46'h6000, 0, 0));
    for (int k = 0; k < Pending; k++) send(make_cand(46'h6100 + 46'(k), 1, k % 2));
    send(make_cand(46'h6200, 1, 3));
    idle(2);
    check(n_full_drop[3] == 1, "full: equal confidence dropped and counted by its engine");
    send(make_cand(46'h6201, 2, 2));
    idle(2);
    check(n_replace[0] == 1 && n_replace[1] == 0,
          "full: oldest lowest-confidence entry replaced, counted by its engine");
    send(make_cand(46'h6202, 0, 2));
    idle(2);
    check(n_full_drop[2] == 1, "full: lower confidence dropped");
    ready_level = 1'b1;
    idle(Pending + 6);
    expect_lines.push_back(46'h6000);
    expect_lines.push_back(46'h6201);
    for (int k = 1; k < Pending; k++) expect_lines.push_back(46'h6100 + 46'(k));
    check(issued.size() == expect_lines.size(), $sformatf(
          "full: %0d issued, expected %0d", issued.size(), expect_lines.size()));
    for (int i = 0; i < issued.size() && i < expect_lines.size(); i++) begin
      check(issued[i].line == expect_lines[i], $sformatf(
            "full: issue %0d is %h, expected %h", i, issued[i].line, expect_lines[i]));
    end
  endtask

  task automatic test_order();
    int seen  [NumEngines];
    int third;
    reset_dut();
    ready_level = 1'b0;
    send(make_cand(46'h7000, 0, 0));
    send(make_cand(46'h7001, 1, 0));
    send(make_cand(46'h7002, 2, 0));
    send(make_cand(46'h7003, 1, 0));
    send(make_cand(46'h7004, 3, 0));
    idle(2);
    ready_level = 1'b1;
    idle(8);
    check(
        issued.size() == 5 && issued[1].line == 46'h7004 && issued[2].line == 46'h7002 &&
          issued[3].line == 46'h7001 && issued[4].line == 46'h7003,
        "order: highest confidence first, oldest among equals");

    // Four engines at equal confidence share the pick in turn.
    reset_dut();
    for (int e = 0; e < NumEngines; e++) begin
      for (int k = 0; k < 3; k++)
      cand_queue[e].push_back(make_cand(46'h7100 + 46'(16 * e + k), 1, e));
    end
    cand_queue[2].push_back(make_cand(46'h7200, 3, 2));
    idle(20);
    check(issued.size() == 13, "order: every engine's candidate issued");
    if (issued.size() == 13) begin
      for (int r = 0; r < 2; r++) begin
        foreach (seen[e]) seen[e] = 0;
        for (int i = 4 * r; i < 4 * r + 4; i++) seen[int'(issued[i].source)]++;
        check(seen[0] == 1 && seen[1] == 1 && seen[2] == 1 && seen[3] == 1, $sformatf(
              "order: round %0d of the round robin takes every engine once", r));
      end
      // Engine 2's confidence 3 candidate reaches its FIFO head after its
      // third and is picked ahead of the confidence 1 heads still waiting.
      third = -1;
      for (int i = 0; i < 13; i++) if (issued[i].line == 46'h7102 + 46'h20) third = i;
      check(third >= 0 && third < 12 && issued[third+1].line == 46'h7200,
            "order: confidence 3 candidate picked as soon as it is a head");
    end
    reset_dut();
    cand_queue[0].push_back(make_cand(46'h7300, 1, 0));
    cand_queue[3].push_back(make_cand(46'h7301, 3, 3));
    idle(6);
    check(issued.size() == 2 && issued[0].line == 46'h7301,
          "order: higher confidence picked first");
  endtask

  task automatic test_cap();
    int last;
    bit rose;
    reset_dut();
    auto_fill = 1'b0;
    settings.cap = OutstandW'(1);
    for (int k = 0; k < 3; k++) cand_queue[0].push_back(make_cand(46'h8100 + 46'(k), 1, 0));
    idle(10);
    check(issued.size() == 1 && outstanding == 1, "cap 1: one request in flight");
    manual_fills.push_back(46'h8100);
    idle(6);
    check(issued.size() == 2 && outstanding == 1, "cap 1: next request after the fill done");

    reset_dut();
    auto_fill = 1'b0;
    for (int k = 0; k < 60; k++) cand_queue[k%4].push_back(make_cand(46'h9000 + 46'(k), 1, k % 4));
    idle(80);
    check(issued.size() == Inflight && outstanding == OutstandW'(Inflight), $sformatf(
          "cap 48: %0d issued, %0d outstanding", issued.size(), outstanding));
    check(n_full_drop[0] + n_full_drop[1] + n_full_drop[2] + n_full_drop[3] == 0,
          "cap 48: the rest wait in the queue");

    // Lower the cap to 1: nothing loads until every fill is back.
    settings.cap = OutstandW'(1);
    for (int k = 0; k < 20; k++) manual_fills.push_back(issued[k].line);
    idle(25);
    check(issued.size() == Inflight && outstanding == OutstandW'(Inflight - 20),
          "cap 48 to 1: no load while above the cap");
    last = int'(outstanding);
    rose = 1'b0;
    for (int k = 20; k < Inflight; k++) manual_fills.push_back(issued[k].line);
    for (int t = 0; t < 40; t++) begin
      @(negedge clk);
      if (int'(outstanding) > last) rose = 1'b1;
      if (outstanding == 0) break;
      last = int'(outstanding);
    end
    check(!rose, "cap 48 to 1: count only falls until it is below the cap");
    idle(6);
    check(issued.size() == Inflight + 1 && outstanding == 1,
          "cap 48 to 1: one load once the count is below the cap");
  endtask

  task automatic test_spurious();
    reset_dut();
    auto_fill = 1'b0;
    manual_fills.push_back(46'ha000);
    idle(3);
    check(n_spurious == 1 && outstanding == 0, "spurious: unknown line counted");
    send(make_cand(46'ha001, 1, 0));
    idle(4);
    check(outstanding == 1, "spurious: one in flight");
    manual_fills.push_back(46'ha001);
    manual_fills.push_back(46'ha001);
    idle(4);
    check(n_spurious == 2 && outstanding == 0, "spurious: second fill done for a line counted");

    // The request still in the output register is not held by the L2.
    ready_level = 1'b0;
    send(make_cand(46'ha002, 1, 0));
    idle(3);
    manual_fills.push_back(46'ha002);
    idle(3);
    check(n_spurious == 3 && outstanding == 1,
          "spurious: fill done for the output register counted, token kept");
    ready_level = 1'b1;
    idle(2);
    manual_fills.push_back(46'ha002);
    idle(3);
    check(n_spurious == 3 && outstanding == 0, "spurious: fill done after the handshake frees");

    // A fill done in the handshake cycle is not for the request just taken.
    ready_level = 1'b0;
    send(make_cand(46'ha003, 1, 0));
    idle(3);
    ready_level = 1'b1;
    manual_fills.push_back(46'ha003);
    idle(4);
    check(n_spurious == 4 && outstanding == 1 && issued.size() == 3,
          "spurious: fill done in the handshake cycle counted, token kept");
    manual_fills.push_back(46'ha003);
    idle(3);
    check(n_spurious == 4 && outstanding == 0, "spurious: the next fill done frees");
  endtask

  task automatic test_timeout();
    int load_cycle;
    reset_dut();
    auto_fill = 1'b0;
    settings.inflight_timeout = AgeW'(2);

    // Two loads between the same two ticks time out on one tick.
    while (!tick) @(negedge clk);
    cand_queue[0].push_back(make_cand(46'hb000, 1, 0));
    cand_queue[0].push_back(make_cand(46'hb001, 1, 0));
    idle(4);
    load_cycle = issued[0].cycle;
    idle(60);
    check(n_timeout == 2, $sformatf("timeout: %0d counted, expected 2", n_timeout));
    if (timeout_cycles.size() == 2) begin
      check(timeout_cycles[1] == timeout_cycles[0] + 1, "timeout: reported on consecutive cycles");
      check(timeout_cycles[0] - load_cycle > 16 && timeout_cycles[0] - load_cycle <= 34, $sformatf(
            "timeout: reported %0d cycles after the load", timeout_cycles[0] - load_cycle));
    end
    check(outstanding == 2, "timeout: tokens kept");
    idle(100);
    check(n_timeout == 2, "timeout: each entry counted once");
    send(make_cand(46'hb000, 1, 0));
    idle(4);
    check(issued.size() == 2, "timeout: timed-out line not issued again");
    manual_fills.push_back(46'hb000);
    idle(4);
    check(outstanding == 1 && n_spurious == 0, "timeout: own fill done frees the entry");
  endtask

  task automatic test_age_out();
    reset_dut();
    ready_level = 1'b0;
    settings.age_limit = AgeW'(2);
    send(make_cand(46'hc000, 1, 0));
    send(make_cand(46'hc001, 1, 0));
    send(make_cand(46'hc002, 2, 1));
    idle(15);
    check(n_age_out == 0, "age out: not before 16 cycles");
    idle(20);
    check(n_age_out == 2, $sformatf("age out: %0d counted, expected 2", n_age_out));
    ready_level = 1'b1;
    idle(5);
    check(issued.size() == 1 && issued[0].line == 46'hc000, "age out: aged entries are not issued");
  endtask

  task automatic test_flush();
    reset_dut();
    auto_fill = 1'b0;
    settings.llc_sample = 3'd1;
    send(make_cand(46'hd000, 1, 0, FillLlc));
    send(make_cand(46'hd001, 1, 0, FillLlc));
    idle(4);
    check(outstanding == 2 && issued.size() == 2, "flush: two requests taken");
    ready_level = 1'b0;
    send(make_cand(46'hd002, 1, 0, FillLlc));
    send(make_cand(46'hd003, 1, 0));
    send(make_cand(46'hd004, 1, 0));
    idle(2);
    check(outstanding == 3 && issue_valid, "flush: output register loaded");
    manual_fills.push_back(46'hd001);
    flush_pulse();
    idle(1);
    check(outstanding == 1, "flush: taken entries freed, output register entry kept");
    check(issue_valid && issue.line == 46'hd002, "flush: output register keeps its request");
    ready_level = 1'b1;
    idle(6);
    check(issued.size() == 3 && !was_issued(46'hd003) && !was_issued(46'hd004),
          "flush: pending queue emptied");
    manual_fills.push_back(46'hd000);
    idle(3);
    check(n_spurious == 2 && outstanding == 1,
          "flush: fill done in the flush cycle and later ones for freed lines spurious");
    send(make_cand(46'hd001, 1, 0, FillLlc));
    idle(4);
    check(issued.size() == 4 && issued[3].line == 46'hd001, "flush: recent-issue filter emptied");
    // LLC loads d000 (count 0, sampled), d001 (1), d002 (2, sampled), then the
    // flush clears the count, so d001 is sampled again.
    check(
        issued[0].fill == FillL2 && issued[1].fill == FillLlc && issued[2].fill == FillL2 &&
          issued[3].fill == FillL2,
        "flush: LLC sample count cleared");
  endtask

  task automatic test_llc_sampling();
    int l2_fills;
    int n;
    reset_dut();
    fill_delay = 3;
    settings.llc_sample = 3'd2;
    for (int k = 0; k < 16; k++) begin
      cand_queue[0].push_back(make_cand(46'he000 + 46'(k), 1, 0, FillLlc));
      if (k % 5 == 2) cand_queue[0].push_back(make_cand(46'he100 + 46'(k), 1, 0, FillL2));
    end
    idle(40);
    check(issued.size() == 19, "llc: every request issued");
    l2_fills = 0;
    n = 0;
    for (int i = 0; i < issued.size(); i++) begin
      if (issued[i].line[8]) begin
        check(issued[i].fill == FillL2, "llc: L2 candidate stays an L2 fill");
      end else begin
        check(issued[i].fill == ((n % 4 == 0) ? FillL2 : FillLlc), $sformatf(
              "llc: LLC load %0d has the wrong fill", n));
        if (issued[i].fill == FillL2) l2_fills++;
        n++;
      end
    end
    check(l2_fills == 4, "llc: one in four LLC loads sent to the L2");
  endtask

  // Two engines of equal confidence alternate under round robin. Each one's
  // own count picks its samples, so both send every second LLC load as an L2 fill.
  task automatic test_llc_per_engine();
    int n[NumEngines];
    int l2_fills[NumEngines];
    int e;
    reset_dut();
    fill_delay = 3;
    settings.llc_sample = 3'd1;
    for (int k = 0; k < 8; k++) begin
      cand_queue[0].push_back(make_cand(46'he200 + 46'(k), 2, 0, FillLlc));
      cand_queue[1].push_back(make_cand(46'he300 + 46'(k), 2, 1, FillLlc));
    end
    idle(30);
    check(issued.size() == 16, "llc per engine: every request issued");
    for (int i = 1; i < issued.size(); i++) begin
      check(issued[i].source != issued[i-1].source, "llc per engine: the engines alternate");
    end
    n = '{default: 0};
    l2_fills = '{default: 0};
    for (int i = 0; i < issued.size(); i++) begin
      e = int'(issued[i].source);
      check(issued[i].fill == ((n[e] % 2 == 0) ? FillL2 : FillLlc), $sformatf(
            "llc per engine: LLC load %0d of engine %0d has the wrong fill", n[e], e));
      if (issued[i].fill == FillL2) l2_fills[e]++;
      n[e]++;
    end
    check(l2_fills[0] == 4 && l2_fills[1] == 4, $sformatf(
          "llc per engine: L2 fills %0d and %0d, expected 4 each", l2_fills[0], l2_fills[1]));
  endtask

  task automatic test_random(input int seed);
    int unsigned line_pick;
    int candidates;
    reset_dut();
    void'($urandom(seed));
    ready_random = 1'b1;
    fill_delay = 30;
    settings.cap = OutstandW'(12);
    settings.age_limit = AgeW'(3);
    settings.llc_sample = 3'd1;
    candidates = 0;
    for (int t = 0; t < 3000; t++) begin
      for (int e = 0; e < NumEngines; e++) begin
        if (cand_queue[e].size() < 4 && $urandom_range(0, 3) == 0) begin
          line_pick = $urandom_range(0, 95);
          cand_queue[e].push_back(
              make_cand(
              46'hf000 + 46'(line_pick), $urandom_range(0, 3), e, fill_e'($urandom_range(0, 1))));
          candidates++;
        end
      end
      if (t == 1500) settings.cap = OutstandW'(3);
      @(negedge clk);
      if (int'(outstanding) > 12) begin
        check(1'b0, "random: outstanding above the cap");
        break;
      end
    end
    ready_random = 1'b0;
    ready_level  = 1'b1;
    for (int e = 0; e < NumEngines; e++) cand_queue[e].delete();
    idle(1200);
    check(outstanding == 0, $sformatf("random: %0d still outstanding after the drain", outstanding
          ));
    check(issued.size() > 100, $sformatf(
          "random: %0d of %0d candidates issued", issued.size(), candidates));
    check(n_spurious == 0, "random: no spurious fill done");
    $display("apf_issue_tb: random run issued %0d of %0d candidates, %0d full drops, %0d age-outs",
             issued.size(), candidates, n_full_drop.sum(), n_age_out);
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("apf_issue_tb: seed %0d", seed);
    test_latency();
    test_duplicates();
    test_region();
    test_merge();
    test_full_queue();
    test_order();
    test_cap();
    test_spurious();
    test_timeout();
    test_age_out();
    test_flush();
    test_llc_sampling();
    test_llc_per_engine();
    test_random(seed);
    $display("apf_issue_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_issue_tb failed");
    $finish;
  end

endmodule
