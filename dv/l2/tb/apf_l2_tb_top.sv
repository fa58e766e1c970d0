module apf_l2_tb_top;
  import apf_pkg::*;
  import apf_l2_pkg::*;
  import apf_l2_tb_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                            rst_ni;
  logic                            pf_rst_ni;
  logic           [NumPorts-1:0]   req_valid;
  logic           [NumPorts-1:0]   req_ready;
  l2_req_t        [NumPorts-1:0]   req;
  logic           [NumPorts-1:0]   rsp_valid;
  logic           [NumPorts-1:0]   rsp_ready;
  l2_rsp_t        [NumPorts-1:0]   rsp;
  logic                            prefetch_valid;
  logic                            prefetch_ready;
  issue_req_t                      prefetch;
  train_lane_t    [NumLanes-1:0]   train;
  feedback_t                       feedback;
  logic                            mem_read_req_valid;
  logic                            mem_read_req_ready;
  mem_read_req_t                   mem_read_req;
  logic                            mem_write_req_valid;
  logic                            mem_write_req_ready;
  mem_write_req_t                  mem_write_req;
  logic                            mem_read_data_valid;
  logic                            mem_read_data_ready;
  mem_read_data_t                  mem_read_data;
  logic                            mem_write_ack_valid;
  mem_write_ack_t                  mem_write_ack;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic           [ApbAddrW-1:0]   paddr;
  logic           [ApbDataW-1:0]   pwdata;
  logic           [ApbStrbW-1:0]   pstrb;
  logic           [2:0]            pprot;
  logic           [ApbDataW-1:0]   prdata;
  logic                            pready;
  logic                            pslverr;

  apf_l2_top #(
      .Cfg         (Cfg),
      .ReqT        (l2_req_t),
      .RspT        (l2_rsp_t),
      .PrefetchT   (issue_req_t),
      .TrainT      (train_lane_t),
      .FeedbackT   (feedback_t),
      .MemReadReqT (mem_read_req_t),
      .MemWriteReqT(mem_write_req_t),
      .MemReadDataT(mem_read_data_t),
      .MemWriteAckT(mem_write_ack_t)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .pf_rst_ni            (pf_rst_ni),
      .req_valid_i          (req_valid),
      .req_ready_o          (req_ready),
      .req_i                (req),
      .rsp_valid_o          (rsp_valid),
      .rsp_ready_i          (rsp_ready),
      .rsp_o                (rsp),
      .prefetch_valid_i     (prefetch_valid),
      .prefetch_ready_o     (prefetch_ready),
      .prefetch_i           (prefetch),
      .train_o              (train),
      .feedback_o           (feedback),
      .mem_read_req_valid_o (mem_read_req_valid),
      .mem_read_req_ready_i (mem_read_req_ready),
      .mem_read_req_o       (mem_read_req),
      .mem_write_req_valid_o(mem_write_req_valid),
      .mem_write_req_ready_i(mem_write_req_ready),
      .mem_write_req_o      (mem_write_req),
      .mem_read_data_valid_i(mem_read_data_valid),
      .mem_read_data_ready_o(mem_read_data_ready),
      .mem_read_data_i      (mem_read_data),
      .mem_write_ack_valid_i(mem_write_ack_valid),
      .mem_write_ack_i      (mem_write_ack),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .paddr_i              (paddr),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .prdata_o             (prdata),
      .pready_o             (pready),
      .pslverr_o            (pslverr)
  );

  // ENVIRONMENT
  l2_rng             rng;
  l2_upstream        upstream        [NumPorts];
  l2_memory          memory;
  l2_prefetcher      prefetcher;
  string             test_name;
  longint unsigned   seed = 1;
  longint            cycle;  // rising edges so far
  longint            watchdog_cycles = 2_000_000;
  longint            stall_cycles = 20_000;  // longest time without a transfer while work is out
  bit                failed;
  bit                model_started;  // the first reset has been seen
  bit                port_log;
  bit                release_next;  // rst_ni rises before the next edge
  bit                engine_release_next;  // pf_rst_ni rises before the next edge

  // MONITORS
  typedef struct {
    longint cycle;
    fb_kind_e kind;
    line_t line;
    engine_e source;
    bit victim_valid;
    line_t victim_line;
  } event_t;

  typedef struct {
    longint cycle;
    int lane;
    logic [PaW-1:0] addr;
    access_e kind;
  } observation_t;

  int                apb_completed;
  logic [31:0]       apb_rdata;
  logic              apb_err;
  longint            sweep_start = -1;  // cycle 0 of the last sweep
  longint            engine_reset_end = -1;  // first cycle after the last engine reset
  longint            last_transfer;
  longint            events_of[fb_kind_e];
  longint            observations_of[access_e];
  longint            event_cycles;  // cycles with feedback valid
  event_t            events[$];  // kept while keep_log is set
  observation_t      observations[$];
  bit                keep_log = 1;
  longint            req_taken_of[NumPorts];
  longint            req_taken_cycle[NumPorts];  // last transfer of each port
  longint            prefetch_taken_cycle = -1;
  longint            prefetch_taken_at[line_t];  // last transfer of each prefetched line
  bit                prefetch_ready_seen;  // prefetch ready high since the last check
  int                event_budget = Cfg.EventCredits;  // credits of the current cycle

  // FAILURE
  function automatic void test_fail(string reason);
    if (failed) return;
    failed = 1;
    $display("TEST FAILED %s: %s", test_name, reason);
    $display("seed %0d, cycle %0d, time %0t", seed, cycle, $time);
    $fatal(1, "test failed");
  endfunction

  function automatic void check_model(int result, string what);
    if (result != 0) test_fail($sformatf("%s: %s", what, apf_l2_model_last_error()));
  endfunction

  // PORT LOG
  function automatic void log_ports();
    if (!pf_rst_ni) $display("%0d engine reset", cycle);
    for (int port = 0; port < NumPorts; port++) begin
      if (req_valid[port] && req_ready[port])
        $display("%0d req %0d %s id %02h addr %h", cycle, port, req[port].op.name(), req[port].id,
                 req[port].addr);
      if (rsp_valid[port] && rsp_ready[port])
        $display("%0d rsp %0d %s id %02h error %b", cycle, port, rsp[port].op.name(),
                 rsp[port].id, rsp[port].error);
    end
    if (prefetch_valid && prefetch_ready)
      $display("%0d prefetch line %h fill %0d source %0d", cycle, prefetch.line, prefetch.fill,
               prefetch.source);
    if (mem_read_req_valid && mem_read_req_ready)
      $display("%0d mem read line %h id %02h kind %0d", cycle, mem_read_req.line, mem_read_req.id,
               mem_read_req.kind);
    if (mem_write_req_valid && mem_write_req_ready)
      $display("%0d mem write line %h id %02h", cycle, mem_write_req.line, mem_write_req.id);
    if (mem_read_data_valid && mem_read_data_ready)
      $display("%0d mem data id %02h error %b", cycle, mem_read_data.id, mem_read_data.error);
    if (mem_write_ack_valid) $display("%0d mem ack id %02h", cycle, mem_write_ack.id);
    if (feedback.valid)
      $display("%0d event %s line %h source %0d victim %0d %h", cycle, feedback.kind.name(),
               feedback.line, feedback.source, feedback.victim_valid, feedback.victim_line);
    for (int lane = 0; lane < NumLanes; lane++)
      if (train[lane].valid)
        $display("%0d train %0d addr %h kind %s", cycle, lane, train[lane].addr,
                 train[lane].kind.name());
    if (psel && penable && pready)
      $display("%0d apb %s 0x%03h data 0x%08h err %b", cycle, pwrite ? "write" : "read", paddr,
               pwrite ? pwdata : prdata, pslverr);
  endfunction

  // EVENT BUDGET
  // Credits of the prefetch port, tracked from its transfers only. Engine resets, flushes and
  // prefetch enable leave them, and a credit is gained in every cycle.
  function automatic void budget_cycle();
    if (prefetch_ready && event_budget < 2)
      test_fail($sformatf("prefetch ready high with %0d event credits", event_budget));
    event_budget = event_budget_next(event_budget, prefetch_valid && prefetch_ready, prefetch.fill);
  endfunction

  // SCOREBOARD
  // The handshakes of the cycle that ends at this edge go to the model in the order of its header.
  function automatic void scoreboard_cycle();
    if (port_log) log_ports();

    if (!pf_rst_ni) apf_l2_model_engine_reset();

    if (psel && penable && pready) begin
      if (pwrite)
        check_model(apf_l2_model_apb_write(32'(paddr), pwdata, 32'(pstrb), int'(pslverr)),
                    $sformatf("APB write 0x%03h data 0x%08h", paddr, pwdata));
      else
        check_model(apf_l2_model_apb_read(32'(paddr), prdata, int'(pslverr)),
                    $sformatf("APB read 0x%03h data 0x%08h", paddr, prdata));
      apb_rdata = prdata;
      apb_err = pslverr;
      apb_completed++;
    end

    for (int port = 0; port < NumPorts; port++)
      if (rsp_valid[port] && rsp_ready[port])
        check_model(apf_l2_model_response(port, int'(rsp[port].op), 32'(rsp[port].id),
                                          rsp[port].data, int'(rsp[port].error)),
                    $sformatf("response port %0d ID 0x%02h", port, rsp[port].id));

    if (mem_write_ack_valid)
      check_model(apf_l2_model_write_ack(32'(mem_write_ack.id)),
                  $sformatf("write ack ID 0x%02h", mem_write_ack.id));

    if (mem_read_data_valid && mem_read_data_ready)
      check_model(apf_l2_model_read_data(32'(mem_read_data.id), mem_read_data.data,
                                         int'(mem_read_data.error)),
                  $sformatf("read data ID 0x%02h", mem_read_data.id));

    if (mem_read_req_valid && mem_read_req_ready)
      check_model(apf_l2_model_memory_read(64'(mem_read_req.line), 32'(mem_read_req.id),
                                           int'(mem_read_req.kind)),
                  $sformatf("memory read line %h ID 0x%02h", mem_read_req.line,
                            mem_read_req.id));
    if (mem_write_req_valid && mem_write_req_ready)
      check_model(apf_l2_model_memory_write(64'(mem_write_req.line), 32'(mem_write_req.id),
                                            mem_write_req.data),
                  $sformatf("memory write line %h ID 0x%02h", mem_write_req.line,
                            mem_write_req.id));

    if (feedback.valid) begin
      check_model(apf_l2_model_feedback(int'(feedback.kind), 64'(feedback.line),
                                        int'(feedback.source), int'(feedback.victim_valid),
                                        64'(feedback.victim_line)),
                  $sformatf("event %s line %h", feedback.kind.name(), feedback.line));
      events_of[feedback.kind]++;
      event_cycles++;
      if (feedback.kind == FbFillDone) prefetcher.fill_done_seen(feedback.line);
      if (keep_log)
        events.push_back('{cycle, feedback.kind, feedback.line, feedback.source,
                           feedback.victim_valid, feedback.victim_line});
    end

    for (int lane = 0; lane < NumLanes; lane++)
      if (train[lane].valid) begin
        check_model(apf_l2_model_train(lane, 64'(train[lane].pc), 64'(train[lane].addr),
                                       int'(train[lane].kind), int'(train[lane].large_page)),
                    $sformatf("training lane %0d addr %h", lane, train[lane].addr));
        observations_of[train[lane].kind]++;
        if (keep_log)
          observations.push_back('{cycle, lane, train[lane].addr, train[lane].kind});
      end

    for (int port = 0; port < NumPorts; port++)
      if (req_valid[port] && req_ready[port]) begin
        // upstream rules that the stimulus keeps
        a_unique_id :
        assert (!upstream[port].outstanding.exists(int'(req[port].id)))
        else test_fail($sformatf("port %0d: ID 0x%02h sent while outstanding", port, req[port].id));
        a_writeback_order :
        assert (!upstream[port].line_blocked(
            req[port].op == ReqWriteBack ? ItemWriteBack : ItemRead, req[port].addr[PaW-1:LineOffW]
        ))
        else
          test_fail($sformatf("port %0d: request of line %h breaks the write-back rule", port,
                              req[port].addr[PaW-1:LineOffW]));
        check_model(apf_l2_model_request(port, int'(req[port].op), 32'(req[port].id),
                                         64'(req[port].addr), req[port].pc,
                                         int'(req[port].large_page), req[port].data),
                    $sformatf("request port %0d ID 0x%02h addr %h", port, req[port].id,
                              req[port].addr));
        req_taken_of[port]++;
        req_taken_cycle[port] = cycle;
      end

    if (prefetch_valid && prefetch_ready) begin
      check_model(apf_l2_model_prefetch(64'(prefetch.line), int'(prefetch.fill),
                                        int'(prefetch.source), int'(prefetch.conf)),
                  $sformatf("prefetch line %h", prefetch.line));
      prefetch_taken_cycle = cycle;
      prefetch_taken_at[prefetch.line] = cycle;
    end

    check_model(apf_l2_model_prefetch_ready(int'(prefetch_ready)), "prefetch ready");
    if (prefetch_ready) prefetch_ready_seen = 1;
    check_model(apf_l2_model_end_cycle(), "end of cycle");
  endfunction

  function automatic bit any_transfer();
    return |(req_valid & req_ready) || |(rsp_valid & rsp_ready) ||
        (prefetch_valid && prefetch_ready) || (mem_read_req_valid && mem_read_req_ready) ||
        (mem_write_req_valid && mem_write_req_ready) ||
        (mem_read_data_valid && mem_read_data_ready) || mem_write_ack_valid || feedback.valid;
  endfunction

  function automatic bit work_out();
    return upstream[0].outstanding.size() > 0 || upstream[1].outstanding.size() > 0 ||
        !memory.idle() || prefetcher.held > 0;
  endfunction

  // EVERY CYCLE
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) test_fail($sformatf("cycle watchdog at %0d cycles", cycle));

    if (upstream[0] != null) begin
      if (!rst_ni) begin
        // Every valid and ready is low while the L2 is in reset
        if (req_ready !== '0 || rsp_valid !== '0 || prefetch_ready !== 1'b0 ||
            mem_read_req_valid !== 1'b0 || mem_write_req_valid !== 1'b0 ||
            mem_read_data_ready !== 1'b0 || pready !== 1'b0 || train[0].valid !== 1'b0 ||
            train[1].valid !== 1'b0 || feedback.valid !== 1'b0)
          test_fail("a valid or ready output is not low during reset");
        if (model_started) begin
          if (port_log) $display("%0d reset", cycle);
          apf_l2_model_l2_reset();
        end else begin
          apf_l2_model_reset(seed);
        end
        void'(apf_l2_model_end_cycle());
        model_started = 1;
        event_budget = int'(Cfg.EventCredits);
        sweep_start = cycle + 1;
        last_transfer = cycle;
        for (int port = 0; port < NumPorts; port++) begin
          upstream[port].reset();
          if (release_next) upstream[port].tick(cycle, 0, 0, 0, '0);
        end
        memory.reset();
        prefetcher.tick(0, 1);
        if (release_next) prefetcher.tick(0, 0);
      end else if (model_started) begin
        if ($isunknown(
                {req_ready, rsp_valid, prefetch_ready, mem_read_req_valid, mem_write_req_valid,
                 mem_read_data_ready, pready, train[0].valid, train[1].valid, feedback.valid}
            ))
          test_fail("X on a valid or ready output");
        if ((psel && $isunknown(pslverr)) || (mem_read_req_valid && $isunknown(mem_read_req)) ||
            (mem_write_req_valid && $isunknown(mem_write_req)) ||
            (rsp_valid[0] && $isunknown(rsp[0])) || (rsp_valid[1] && $isunknown(rsp[1])) ||
            (feedback.valid && $isunknown(feedback)))
          test_fail("X on the payload of a valid output");
        scoreboard_cycle();
        budget_cycle();
        if (any_transfer()) last_transfer = cycle;
        else if (work_out() && cycle - last_transfer > stall_cycles)
          test_fail($sformatf(
              "no transfer for %0d cycles with %0d and %0d requests, %0d memory reads, %0d write acks and %0d prefetches outstanding",
              stall_cycles, upstream[0].outstanding.size(), upstream[1].outstanding.size(),
              memory.reads_out, memory.acks.size(), prefetcher.held));

        for (int port = 0; port < NumPorts; port++) begin
          upstream[port].tick(cycle, req_valid[port] && req_ready[port], rsp_valid[port],
                              rsp_valid[port] && rsp_ready[port], rsp[port]);
          if (upstream[port].error != "") test_fail(upstream[port].error);
        end
        memory.tick(cycle, mem_read_req_valid && mem_read_req_ready, mem_read_req,
                    mem_write_req_valid && mem_write_req_ready, mem_write_req,
                    mem_read_data_valid && mem_read_data_ready);
        if (!pf_rst_ni) begin
          engine_reset_end = cycle + 1;
          prefetcher.tick(0, 1);
          if (engine_release_next) prefetcher.tick(0, 0);
        end else begin
          prefetcher.tick(prefetch_valid && prefetch_ready, 0);
        end
      end

      for (int port = 0; port < NumPorts; port++) begin
        req_valid[port] <= upstream[port].valid_next;
        req[port] <= upstream[port].valid_next ? upstream[port].req_next : l2_req_t'(rng.next());
        rsp_ready[port] <= upstream[port].rsp_ready_next;
      end
      mem_read_req_ready <= memory.read_req_ready_next;
      mem_write_req_ready <= memory.write_req_ready_next;
      mem_read_data_valid <= memory.data_valid_next;
      mem_read_data <= memory.data_next;
      mem_write_ack_valid <= memory.ack_valid_next;
      mem_write_ack <= memory.ack_next;
      prefetch_valid <= prefetcher.valid_next;
      prefetch <= prefetcher.req_next;
    end
  end

  // CONTRACT ASSERTIONS
  // The stimulus keeps every valid and payload until its transfer, and so must the L2.
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                     req_valid[port] && !req_ready[port] |=> req_valid[port] && $stable(req[port]))
    else test_fail($sformatf("port %0d: request dropped or changed before its transfer", port));

    assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                     rsp_valid[port] && !rsp_ready[port] |=> rsp_valid[port] && $stable(rsp[port]))
    else test_fail($sformatf("port %0d: response dropped or changed before its transfer", port));
  end

  assert property (@(posedge clk) disable iff (!rst_ni || !pf_rst_ni || !model_started)
                   prefetch_valid && !prefetch_ready |=> prefetch_valid && $stable(prefetch))
  else test_fail("prefetch dropped or changed before its transfer");

  // A read's kind is the one its MSHR has when the request is taken, so a late merge may turn a
  // waiting prefetch read into a demand read. Nothing else may change.
  assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                   mem_read_req_valid && !mem_read_req_ready |=>
                   mem_read_req_valid && $stable(mem_read_req.line) && $stable(mem_read_req.id) &&
                   ($stable(mem_read_req.kind) ||
                    $past(mem_read_req.kind) == MemPrefetch && mem_read_req.kind == MemDemand))
  else test_fail("memory read request dropped or changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                   mem_write_req_valid && !mem_write_req_ready |=>
                   mem_write_req_valid && $stable(mem_write_req))
  else test_fail("memory write request dropped or changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                   mem_read_data_valid && !mem_read_data_ready |=>
                   mem_read_data_valid && $stable(mem_read_data))
  else test_fail("memory read data dropped or changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_ni || !model_started)
                   train[1].valid |-> train[0].valid)
  else test_fail("training lane 1 valid without lane 0");

  // APB DRIVER
  // The engine testbench's driver. Signals change at the falling edge, and the scoreboard
  // reports the completed transfer.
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

  // RESETS
  // The L2 is reset with the L1 side, the memory side and the engine, asserted between edges.
  task automatic reset_l2(input int cycles = 4);
    @(posedge clk);
    #(rng.range(1, 4));
    rst_ni = 0;
    pf_rst_ni = 0;
    psel = 0;
    penable = 0;
    repeat (cycles) @(negedge clk);
    release_next = 1;
    @(negedge clk);
    rst_ni = 1;
    pf_rst_ni = 1;
    release_next = 0;
  endtask

  // The engine alone
  task automatic reset_engine(input int cycles = 4);
    @(negedge clk);
    pf_rst_ni = 0;
    repeat (cycles - 1) @(negedge clk);
    engine_release_next = 1;
    @(negedge clk);
    pf_rst_ni = 1;
    engine_release_next = 0;
  endtask

  // TEST API
  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_sweep();
    while (cycle < sweep_start + longint'(Cfg.SetsPerBank)) @(negedge clk);
  endtask

  function automatic bit stimulus_idle();
    return upstream[0].idle() && upstream[1].idle() && memory.idle() && prefetcher.idle() &&
        prefetcher.held == 0;
  endfunction

  // Until every request has its response and memory has nothing in flight
  task automatic wait_done(input longint timeout = 1_000_000);
    longint start = cycle;
    while (!stimulus_idle()) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail("the stimulus did not finish");
    end
  endtask

  // Until both ports have every response, whatever memory still holds
  task automatic wait_responses(input longint timeout = 1_000_000);
    longint start = cycle;
    while (!upstream[0].idle() || !upstream[1].idle()) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail("the requests were not all answered");
    end
  endtask

  task automatic wait_read_sent(input line_t line, input longint timeout = 100_000);
    longint start = cycle;
    while (!memory.read_waiting(line)) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail($sformatf("no memory read of line %h", line));
    end
  endtask

  task automatic wait_taken(input int port, input longint after, output longint taken,
                            input longint timeout = 100_000);
    longint start = cycle;
    while (req_taken_cycle[port] <= after) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail($sformatf("port %0d took no request", port));
    end
    taken = req_taken_cycle[port];
  endtask

  task automatic wait_prefetches_held(input int count, input longint timeout = 100_000);
    longint start = cycle;
    while (prefetcher.held < count) begin
      @(negedge clk);
      if (cycle - start > timeout) test_fail($sformatf("fewer than %0d prefetches in flight", count));
    end
  endtask

  // Until every port has been quiet for settle cycles
  task automatic wait_idle(input longint timeout = 1_000_000, input int settle = 64);
    longint start = cycle;
    int quiet = 0;
    while (quiet < settle) begin
      @(negedge clk);
      if (stimulus_idle() && last_transfer < cycle) quiet++;
      else quiet = 0;
      if (cycle - start > timeout) test_fail("the L2 did not become idle");
    end
  endtask

  task automatic stop_random();
    upstream[0].random_on = 0;
    upstream[1].random_on = 0;
    prefetcher.random_on = 0;
  endtask

  task automatic flush(input bit wait_end = 1);
    logic [31:0] value;
    reg_write(RegCmd, CmdFlush);
    if (!wait_end) return;
    do reg_read(RegStatus, value); while (value & StatusFlushBusy);
  endtask

  task automatic read_all_counters();
    logic [31:0] value;
    logic err;
    for (int index = 0; index < NumCounters; index++)
      apb_read(RegCounters + 4 * index, value, err);
  endtask

  // Line i of a set, counting only lines of the given bank
  function automatic line_t set_line(int unsigned bank, int unsigned set, int index);
    return line_at(bank, set, 64'h100 + 64'(index));
  endfunction

  // Misses that fill the lines of one set, one at a time, so that line i takes way i
  task automatic fill_set(input int unsigned bank, input int unsigned set, input int count,
                          input int port = 0, input int first = 0);
    for (int index = first; index < count; index++) begin
      upstream[port].read(set_line(bank, set, index));
      wait_responses();
    end
  endtask

  // Reads of every way but one so that the tree points at the way left out. Its sibling is
  // touched first and the far half of the set last, so that every node on its path was last
  // turned away from the other side.
  task automatic make_victim(input int unsigned bank, input int unsigned set, input int way,
                             input int port = 0);
    for (int level = 0; level < $clog2(Cfg.Ways); level++)
      for (int other = 0; other < Cfg.Ways; other++)
        if (other != way && (other ^ way) >> level == 1) begin
          upstream[port].read(set_line(bank, set, other));
          wait_responses();
        end
  endtask

  function automatic int count_events(fb_kind_e kind, line_t line, longint since = 0);
    int count = 0;
    foreach (events[i])
      if (events[i].cycle >= since && events[i].kind == kind && events[i].line == line) count++;
    return count;
  endfunction

  function automatic int count_observations(access_e kind, line_t line, longint since = 0);
    int count = 0;
    foreach (observations[i])
      if (observations[i].cycle >= since && observations[i].kind == kind &&
          observations[i].addr[PaW-1:LineOffW] == line)
        count++;
    return count;
  endfunction

  function automatic int reads_of(line_t line);
    return memory.reads_of.exists(line) ? memory.reads_of[line] : 0;
  endfunction

  function automatic int writes_of(line_t line);
    return memory.writes_of.exists(line) ? memory.writes_of[line] : 0;
  endfunction

  function automatic void expect_count(string what, longint seen, longint expected);
    if (seen != expected)
      test_fail($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  function automatic void expect_data(int port, line_t line, line_data_t value, string what);
    if (!upstream[port].last_data.exists(line))
      test_fail($sformatf("%s: no read data of line %h on port %0d", what, line, port));
    else if (upstream[port].last_data[line] != value)
      test_fail($sformatf("%s: port %0d read other data for line %h", what, port, line));
  endfunction

  function automatic void figure(string text);
    $display("figure: %s", text);
  endfunction

  // Every port quiet, then every counter read against the model and its final check
  task automatic finish_test();
    logic [31:0] value;
    stop_random();
    for (int port = 0; port < NumPorts; port++) upstream[port].rsp_throttle.set(0);
    memory.hold_read.delete();
    memory.hold_ack.delete();
    wait_idle();
    reg_read(RegStatus, value);
    if (value != 0) test_fail($sformatf("STATUS 0x%08h at the end", value));
    read_all_counters();
    check_model(apf_l2_model_final_check(), "final check");
    if (apf_l2_model_errors() != 0)
      test_fail($sformatf("%0d model errors", apf_l2_model_errors()));
    $display("requests %0d and %0d, prefetches %0d, memory reads %0d, writes %0d, cycles %0d",
             req_taken_of[0], req_taken_of[1], prefetcher.taken_count, memory.read_count,
             memory.write_count, cycle);
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  // TESTS
`include "tests.svh"

  // MAIN
  initial begin
    // a falling edge on rst_ni before the first clock edge resets the asynchronous flops
    rst_ni = 1;
    pf_rst_ni = 1;
    #1 rst_ni = 0;
    pf_rst_ni = 0;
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
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("stall=%d", stall_cycles));
    port_log = $test$plusargs("port_log");
    $display("test %s, seed %0d", test_name, seed);

    rng = new(seed);
    for (int port = 0; port < NumPorts; port++) upstream[port] = new(port, rng);
    memory = new(rng);
    prefetcher = new(rng);

    repeat (3) @(negedge clk);
    release_next = 1;
    @(negedge clk);
    rst_ni = 1;
    pf_rst_ni = 1;
    release_next = 0;
    run_test(test_name);
    finish_test();
  end

endmodule
