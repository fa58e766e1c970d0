module apf_tb_top;
  import apf_pkg::*;
  import apf_tb_pkg::*;
  import apf_l2_pkg::*;
  import apf_core_pkg::*;

`include "apf_model_dpi.svh"

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                       rst_ni;
  train_lane_t [NumLanes-1:0] train;
  logic                       issue_valid;
  logic                       issue_ready;
  issue_req_t                 issue;
  feedback_t                  feedback;
  logic [MeshW-1:0]           mesh_load;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [ApbAddrW-1:0]        paddr;
  logic [ApbDataW-1:0]        pwdata;
  logic [ApbStrbW-1:0]        pstrb;
  logic [2:0]                 pprot;
  logic [ApbDataW-1:0]        prdata;
  logic                       pready;
  logic                       pslverr;

  apf_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .train_i      (train),
      .issue_valid_o(issue_valid),
      .issue_ready_i(issue_ready),
      .issue_o      (issue),
      .feedback_i   (feedback),
      .mesh_load_i  (mesh_load),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr)
  );

  // ENVIRONMENT STATE
  apf_rng            rng;
  apf_l2_model       l2;
  apf_core_model     core;
  string             test_name;
  string             trace_dir = "dv/tests/cases/traces";
  longint unsigned   seed = 1;
  longint            cycle;  // rising edges so far
  longint            watchdog_cycles = 3_000_000;
  bit                exact_mode;
  bit                failed;
  bit                checks_armed;  // set by the first reset
  int                mesh_value;
  int                mesh_change_per_mille;  // random mesh load changes, per cycle
  bit                port_log;  // +port_log prints every port event
  logic [MeshW-1:0]  mesh_logged;

  // MONITORS
  int                apb_completed;
  logic [31:0]       apb_rdata;
  logic              apb_err;
  longint            issued_count;
  longint            issue_rise_cycle = -1;  // last cycle whose edge saw issue valid rise
  bit                issue_valid_seen;
  longint            train_cycle[NumLanes];
  logic [PaW-1:0]    train_addr[NumLanes];
  bit                after_reset;  // the cycle that ends now is the first after a reset
  logic              pready_first_cycle;  // PREADY in the first cycle after the last reset
  longint            max_status_inflight;
  longint            max_train_line = -1;  // highest line trained so far
  longint            max_lead = -1;  // most lines an issued line was ahead of max_train_line
  logic [LineW-1:0]  issued_lines[$];  // the first million lines taken
  fill_e             issued_fills[$];  // and their fill levels
  int                cap_check;  // when set, the L2 may hold fewer than this at a handshake

  // FAILURE
  function automatic void test_fail(string reason);
    if (failed) return;
    failed = 1;
    $display("TEST FAILED %s: %s", test_name, reason);
    $display("seed %0d, cycle %0d, time %0t", seed, cycle, $time);
    $fatal(1, "test failed");
  endfunction

  // PORT LOG
  function automatic void log_ports();
    for (int lane = 0; lane < NumLanes; lane++)
      if (train[lane].valid)
        $display("%0d train %0d pc %h addr %h kind %0d large %0d", cycle, lane, train[lane].pc,
                 train[lane].addr, train[lane].kind, train[lane].large_page);
    if (issue_valid)
      $display("%0d issue line %h fill %0d source %0d conf %0d%s", cycle, issue.line, issue.fill,
               issue.source, issue.conf, issue_ready ? " taken" : "");
    if (feedback.valid)
      $display("%0d feedback %0d line %h source %0d victim %0d %h", cycle, feedback.kind,
               feedback.line, feedback.source, feedback.victim_valid, feedback.victim_line);
    if (mesh_load !== mesh_logged) begin
      $display("%0d mesh %0d", cycle, mesh_load);
      mesh_logged = mesh_load;
    end
    if (psel && penable && pready)
      $display("%0d apb %s 0x%03h data 0x%08h err %b", cycle, pwrite ? "write" : "read", paddr,
               pwrite ? pwdata : prdata, pslverr);
  endfunction

  // SCOREBOARD
  // Port events of the cycle that ends at this edge go to the model in the order of apf_model.h.
  function automatic void scoreboard_cycle(output bit handshake);
    int expected;
    int unsigned data;

    if (port_log) log_ports();

    if (psel && penable && pready) begin
      if (pwrite) begin
        expected = apf_model_apb_write(32'(paddr), pwdata, 32'(pstrb));
        if (pslverr !== (expected == 1))
          test_fail($sformatf("APB write 0x%03h data 0x%08h strb %b: PSLVERR %b, model %0d",
                              paddr, pwdata, pstrb, pslverr, expected));
      end else begin
        // The model answers 2 for a read whose data it cannot predict at this cycle.
        expected = apf_model_apb_read(32'(paddr), data);
        if (pslverr !== (expected == 1))
          test_fail($sformatf("APB read 0x%03h: PSLVERR %b, model %0d", paddr, pslverr,
                              expected));
        if (expected != 2 && prdata !== data)
          test_fail($sformatf("APB read 0x%03h: data 0x%08h, model 0x%08h", paddr, prdata,
                              data));
      end
      apb_rdata = prdata;
      apb_err = pslverr;
      apb_completed++;
    end

    for (int lane = 0; lane < NumLanes; lane++) begin
      if (train[lane].valid) begin
        apf_model_train(lane, 64'(train[lane].pc), 64'(train[lane].addr), int'(train[lane].kind),
                        int'(train[lane].large_page));
        train_cycle[lane] = cycle;
        train_addr[lane] = train[lane].addr;
        if (longint'(train[lane].addr[PaW-1:LineOffW]) > max_train_line)
          max_train_line = longint'(train[lane].addr[PaW-1:LineOffW]);
      end
    end

    handshake = issue_valid && issue_ready;
    if (handshake) begin
      if (apf_model_issue(64'(issue.line), int'(issue.fill), int'(issue.source),
                          int'(issue.conf)) != 0)
        test_fail($sformatf("issue line %h fill %0d source %0d conf %0d: %s", issue.line,
                            issue.fill, issue.source, issue.conf, apf_model_last_error()));
      issued_count++;
      if (issued_lines.size() < 1_000_000) begin
        issued_lines.push_back(issue.line);
        issued_fills.push_back(issue.fill);
      end
      if (max_train_line >= 0 && longint'(issue.line) - max_train_line > max_lead)
        max_lead = longint'(issue.line) - max_train_line;
    end

    if (feedback.valid)
      apf_model_feedback(int'(feedback.kind), 64'(feedback.line), int'(feedback.source),
                         int'(feedback.victim_valid), 64'(feedback.victim_line));
    apf_model_mesh(int'(mesh_load));
    apf_model_end_cycle();
  endfunction

  // EVERY CYCLE
  always @(posedge clk) begin
    bit handshake;
    cycle++;
    handshake = 0;
    if (cycle > watchdog_cycles) test_fail($sformatf("cycle watchdog at %0d cycles", cycle));

    if (l2 != null) begin
      if (!rst_ni) begin
        checks_armed = 1;
        after_reset = 1;
        if (issue_valid !== 1'b0) test_fail("issue valid high during reset");
        if (pready !== 1'b0) test_fail("PREADY high during reset");
        if (port_log && !after_reset) $display("%0d reset", cycle);
        apf_model_reset();
        l2.block_reset();
      end else if (checks_armed) begin
        if ($isunknown({issue_valid, pready}) || (issue_valid && $isunknown(issue)) ||
            (psel && $isunknown(pslverr)))
          test_fail("X on a control output");
        // PREADY in the first cycle after reset is checked by reset_mid_traffic only
        if (after_reset) pready_first_cycle = pready;
        else if (pready !== 1'b1) test_fail("PREADY low outside reset");
        if (psel && penable && pready !== 1'b1) test_fail("APB wait state");
        after_reset = 0;
        scoreboard_cycle(handshake);
        if (issue_valid && !issue_valid_seen) issue_rise_cycle = cycle;
        issue_valid_seen = issue_valid;
      end

      // No line may be taken again while the L2 still holds it.
      if (handshake && l2.is_held(issue.line))
        test_fail($sformatf("line %h issued while the L2 still holds it", issue.line));
      if (handshake && cap_check > 0 && l2.held_total - l2.stale_pending >= cap_check)
        test_fail($sformatf("request taken with %0d held, cap %0d",
                            l2.held_total - l2.stale_pending, cap_check));

      l2.tick_begin(handshake, issue);
      core.tick();
      l2.tick_end();
      if (l2.error != "") test_fail(l2.error);
      if (core.error != "") test_fail(core.error);

      train <= l2.train_next;
      feedback <= l2.feedback_next;
      issue_ready <= l2.ready_next;
      if (mesh_change_per_mille > 0 && rng.chance(mesh_change_per_mille))
        mesh_value = rng.range(0, 3);
      mesh_load <= MeshW'(mesh_value);
    end
  end

  // PORT ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_ni || !checks_armed)
                   issue_valid && !issue_ready |=> issue_valid && $stable(issue))
  else test_fail("issue request dropped or changed while ready was low");

  // APB DRIVER
  // Signals change at the falling edge and the scoreboard reports the completed transfer.
  task automatic apb_transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                              input logic [31:0] data, input logic [3:0] strb,
                              input logic [2:0] prot, output logic [31:0] rdata,
                              output logic err, input bit align = 1);
    int done;
    if (align) @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = prot;
    done = apb_completed;
    @(negedge clk);
    penable = 1;
    do @(negedge clk); while (apb_completed == done);
    rdata = apb_rdata;
    err = apb_err;
    psel = 0;
    penable = 0;
    paddr = ApbAddrW'(rng.next());
    pwdata = 32'(rng.next());
  endtask

  task automatic apb_write(input int unsigned addr, input int unsigned data, output logic err,
                           input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
    logic [31:0] unused;
    apb_transfer(1, ApbAddrW'(addr), data, strb, prot, unused, err);
  endtask

  task automatic apb_read(input int unsigned addr, output logic [31:0] data, output logic err,
                          input logic [3:0] strb = 4'h0, input logic [2:0] prot = 3'b000);
    apb_transfer(0, ApbAddrW'(addr), 32'h0, strb, prot, data, err);
  endtask

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    logic err;
    apb_write(addr, data, err);
    if (err) test_fail($sformatf("write 0x%08h to 0x%03h got PSLVERR", data, addr));
  endtask

  task automatic reg_read(input int unsigned addr, output logic [31:0] data);
    logic err;
    apb_read(addr, data, err);
    if (err) test_fail($sformatf("read of 0x%03h got PSLVERR", addr));
  endtask

  // RESET
  task automatic reset_dut(input int cycles = 5);
    @(negedge clk);
    rst_ni = 0;
    psel = 0;
    penable = 0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1;
  endtask

  // TRAFFIC
  task automatic direct_access(input logic [PcW-1:0] pc, input logic [PaW-1:0] addr,
                               input bit large_page = 0);
    core.queue_access(pc, addr, large_page);
  endtask

  task automatic direct_gap(input int cycles);
    core.queue_gap(cycles);
  endtask

  task automatic direct_lane1();
    core.queue_lane1();
  endtask

  // count accesses from base, gap empty cycles after each
  task automatic direct_sweep(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                              input longint stride, input int count, input bit large_page = 0,
                              input int gap = 0);
    for (int i = 0; i < count; i++) begin
      core.queue_access(pc, base + PaW'(stride * i), large_page);
      if (gap > 0) core.queue_gap(gap - 1);
    end
  endtask

  task automatic run_trace(input string name, input bit large_page);
    string reason = core.start_trace({trace_dir, "/", name, ".trace.gz"}, large_page);
    if (reason != "") test_fail(reason);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_traffic_done(input longint timeout = 2_000_000);
    longint start = cycle;
    while (!core.idle()) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail("traffic did not finish");
    end
  endtask

  // Waits until the core, the L2 and the issue port have been quiet for settle cycles.
  task automatic wait_idle(input longint timeout = 1_000_000, input int settle = 64);
    longint start = cycle;
    int quiet = 0;
    while (quiet < settle) begin
      @(negedge clk);
      if (core.idle() && l2.idle() && !issue_valid && !train[0].valid && !train[1].valid)
        quiet++;
      else quiet = 0;
      if (cycle - start > timeout) test_fail("the environment did not become idle");
    end
  endtask

  task automatic set_exact(input bit on);
    exact_mode = on;
    apf_model_set_exact(int'(on));
  endtask

  // COMMON CHECKS
  task automatic read_all_counters();
    logic [31:0] value;
    logic err;
    for (int engine = 0; engine < NumEngines; engine++)
      for (int index = 0; index < NumEngCounters; index++)
        apb_read(cnt_eng(engine, 4 * index), value, err);
    for (int index = 0; index < NumGlobalCounters; index++)
      apb_read(CntDemand + 4 * index, value, err);
  endtask

  // Exact mode holds only without stalls, drops, replacements and age-outs.
  task automatic check_exact_clean();
    int unsigned zero_counters[$] = '{CntQueueAgeOut};
    logic [31:0] value;
    for (int engine = 0; engine < NumEngines; engine++)
      if (engine_built(engine))
        zero_counters = {zero_counters, cnt_eng(engine, CntBurstDrop),
                         cnt_eng(engine, CntBurstAgeOut), cnt_eng(engine, CntQueueFullDrop),
                         cnt_eng(engine, CntQueueReplace)};
    foreach (zero_counters[i]) begin
      reg_read(zero_counters[i], value);
      if (value != 0)
        test_fail($sformatf("exact mode: counter 0x%03h is %0d", zero_counters[i], value));
    end
    if (apf_model_outstanding_candidates() != 0)
      test_fail($sformatf("exact mode: %0d candidates never issued",
                          apf_model_outstanding_candidates()));
  endtask

  // Sum of one counter over the engines present
  task automatic read_engine_sum(input int unsigned offset, output longint unsigned sum);
    logic [31:0] value;
    sum = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!engine_built(engine)) continue;
      reg_read(cnt_eng(engine, offset), value);
      sum += value;
    end
  endtask

  function automatic longint unsigned model_engine_sum(input int unsigned offset);
    longint unsigned sum = 0;
    for (int engine = 0; engine < NumEngines; engine++)
      if (engine_built(engine)) sum += apf_model_counter(cnt_eng(engine, offset));
    return sum;
  endfunction

  task automatic read_status(output logic [31:0] value);
    reg_read(RegStatus, value);
    if (value[5:0] > max_status_inflight) max_status_inflight = value[5:0];
    if (value[5:0] > DefaultCfg.InflightEntries)
      test_fail($sformatf("STATUS shows %0d in flight", value[5:0]));
  endtask

  task automatic finish_test();
    logic [31:0] value;
    string reason;
    l2.ready_mode = 0;
    l2.spurious_per_mille = 0;
    l2.duplicate_per_mille = 0;
    wait_idle();
    read_status(value);
    if (value[5:0] != 0) test_fail($sformatf("%0d in-flight entries left at the end", value[5:0]));
    read_all_counters();
    if (exact_mode) check_exact_clean();
    reason = l2.final_check();
    if (reason != "") test_fail(reason);
    l2.report();
    core.report();
    $display("issued %0d, cycles %0d", issued_count, cycle);
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  // TESTS
`include "tests.svh"

  // MAIN
  initial begin
    string reason;
    int value;

    // a falling edge on rst_ni before the first clock edge resets the asynchronous flops
    rst_ni = 1;
    #1 rst_ni = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      test_fail("no +TEST given");
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace_dir=%s", trace_dir));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    port_log = $test$plusargs("port_log");
    $display("test %s, seed %0d", test_name, seed);

    reason = regs_mirror_check();
    if (reason != "") test_fail(reason);
    reason = model_size_check();
    if (reason != "") test_fail(reason);

    rng = new(seed);
    l2 = new(rng);
    core = new(l2);
    if ($value$plusargs("l2_latency=%d", value)) l2.memory_latency = value;
    if ($value$plusargs("l2_ready_mode=%d", value)) l2.ready_mode = value;
    if ($value$plusargs("mesh_change=%d", value)) mesh_change_per_mille = value;

    reset_dut(5);
    run_test(test_name);
    finish_test();
  end

endmodule
