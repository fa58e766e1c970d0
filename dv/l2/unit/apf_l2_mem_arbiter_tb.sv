// Unit testbench of the L2's memory arbiter.
module apf_l2_mem_arbiter_tb;
  import apf_pkg::*;
  import apf_l2_pkg::*;

  localparam l2_cfg_t Cfg = L2DefaultCfg;
  localparam int unsigned NumBanks = Cfg.Banks;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned EntryW = $clog2((Cfg.Mshrs > Cfg.WbEntries) ? Cfg.Mshrs : Cfg.WbEntries);
  localparam int unsigned MaxWait = 64;  // cycles a bank may wait with the memory always ready

  // DUT
  logic clk;
  logic rst_n;

  logic [NumBanks-1:0] bank_read_valid;
  mem_read_req_t [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0] bank_read_ready;
  logic [NumBanks-1:0] bank_write_valid;
  mem_write_req_t [NumBanks-1:0] bank_write;
  logic [NumBanks-1:0] bank_write_ready;
  logic [NumBanks-1:0] bank_data_valid;
  mem_read_data_t bank_data;
  logic [NumBanks-1:0] bank_data_ready;
  logic [NumBanks-1:0] bank_ack_valid;
  mem_write_ack_t bank_ack;

  logic mem_read_valid;
  mem_read_req_t mem_read;
  logic mem_read_ready;
  logic mem_write_valid;
  mem_write_req_t mem_write;
  logic mem_write_ready;
  logic mem_data_valid;
  mem_read_data_t mem_data;
  logic mem_data_ready;
  logic mem_ack_valid;
  mem_write_ack_t mem_ack;

  apf_l2_mem_arbiter #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bank_read_valid_i (bank_read_valid),
      .bank_read_i       (bank_read),
      .bank_read_ready_o (bank_read_ready),
      .bank_write_valid_i(bank_write_valid),
      .bank_write_i      (bank_write),
      .bank_write_ready_o(bank_write_ready),
      .bank_data_valid_o (bank_data_valid),
      .bank_data_o       (bank_data),
      .bank_data_ready_i (bank_data_ready),
      .bank_ack_valid_o  (bank_ack_valid),
      .bank_ack_o        (bank_ack),
      .mem_read_valid_o  (mem_read_valid),
      .mem_read_o        (mem_read),
      .mem_read_ready_i  (mem_read_ready),
      .mem_write_valid_o (mem_write_valid),
      .mem_write_o       (mem_write),
      .mem_write_ready_i (mem_write_ready),
      .mem_data_valid_i  (mem_data_valid),
      .mem_data_i        (mem_data),
      .mem_data_ready_o  (mem_data_ready),
      .mem_ack_valid_i   (mem_ack_valid),
      .mem_ack_i         (mem_ack)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  int serial;

  mem_read_req_t read_taken[$];  // taken from a bank, not yet by the memory
  mem_write_req_t write_taken[$];
  int reads_out;
  int writes_out;
  int data_in;
  int acks_in;
  int read_wait[NumBanks];
  int write_wait[NumBanks];
  int worst_wait;

  // chances in percent
  int bank_rate;
  int mem_ready_rate;
  int response_rate;
  int bank_ready_rate;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [MemIdW-1:0] make_id(input int bank);
    return l2_mem_id(LineW'(bank), MemIdW'($urandom_range((1 << EntryW) - 1)), EntryW);
  endfunction

  function automatic logic [DataW-1:0] random_line();
    logic [DataW-1:0] data;
    for (int i = 0; i < DataW; i += 32) data[i+:32] = $urandom();
    return data;
  endfunction

  // The line carries a serial number, so that order and duplicates are seen exactly
  function automatic mem_read_req_t make_read(input int bank);
    mem_read_req_t request;
    request.line = LineW'(serial) << 8 | LineW'(bank);
    request.kind = mem_kind_e'($urandom_range(2));
    request.id   = (request.kind == MemLlcHint) ? '0 : make_id(bank);
    serial++;
    return request;
  endfunction

  function automatic mem_write_req_t make_write(input int bank);
    mem_write_req_t request;
    request.line = LineW'(serial) << 8 | LineW'(bank);
    request.id   = make_id(bank);
    request.data = random_line();
    serial++;
    return request;
  endfunction

  // STIMULUS
  // A bank holds a request until it is taken, as the valid/ready rules ask, and the memory holds
  // its read data likewise.
  task automatic drive();
    for (int b = 0; b < NumBanks; b++) begin
      if (!bank_read_valid[b] && $urandom_range(99) < bank_rate) begin
        bank_read_valid[b] = 1'b1;
        bank_read[b] = make_read(b);
      end
      if (!bank_write_valid[b] && $urandom_range(99) < bank_rate) begin
        bank_write_valid[b] = 1'b1;
        bank_write[b] = make_write(b);
      end
      bank_data_ready[b] = $urandom_range(99) < bank_ready_rate;
    end
    mem_read_ready  = $urandom_range(99) < mem_ready_rate;
    mem_write_ready = $urandom_range(99) < mem_ready_rate;
    if (!mem_data_valid && $urandom_range(99) < response_rate) begin
      mem_data_valid = 1'b1;
      mem_data.id = MemIdW'($urandom());
      mem_data.data = random_line();
      mem_data.error = 1'($urandom_range(1));
    end
    mem_ack_valid = $urandom_range(99) < response_rate;
    mem_ack.id = MemIdW'($urandom());
  endtask

  // CHECK AND ADVANCE
  task automatic step();
    int data_bank;
    int ack_bank;
    logic [NumBanks-1:0] read_done;
    logic [NumBanks-1:0] write_done;
    logic data_done;
    #1;

    // responses by ID, broadcast data
    data_bank = int'(mem_data.id >> EntryW) % NumBanks;
    ack_bank  = int'(mem_ack.id >> EntryW) % NumBanks;
    for (int b = 0; b < NumBanks; b++) begin
      check(bank_data_valid[b] == (mem_data_valid && mem_data_ready && b == data_bank), $sformatf(
            "read data valid at bank %0d", b));
      check(bank_ack_valid[b] == (mem_ack_valid && b == ack_bank), $sformatf(
            "write ack valid at bank %0d", b));
    end
    check(bank_data == mem_data, "read data passed whole");
    check(bank_ack == mem_ack, "write ack passed whole");
    check(mem_data_ready == &bank_data_ready, "read data ready while every bank has room");

    // memory handshakes take what the banks handed over, in order
    check(mem_read_valid == (read_taken.size() > 0), "read register holds what was taken");
    check(mem_write_valid == (write_taken.size() > 0), "write register holds what was taken");
    if (mem_read_valid && mem_read_ready) begin
      check(read_taken.size() > 0, "a read request left that no bank sent");
      if (read_taken.size() > 0) begin
        check(mem_read == read_taken.pop_front(), "read requests leave in the order taken");
      end
      reads_out++;
    end
    if (mem_write_valid && mem_write_ready) begin
      check(write_taken.size() > 0, "a write request left that no bank sent");
      if (write_taken.size() > 0) begin
        check(mem_write == write_taken.pop_front(), "write requests leave in the order taken");
      end
      writes_out++;
    end

    // bank handshakes
    check($onehot0(bank_read_ready & bank_read_valid), "one read request taken a cycle");
    check($onehot0(bank_write_ready & bank_write_valid), "one write request taken a cycle");
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_read_valid[b] && bank_read_ready[b]) begin
        read_taken.push_back(bank_read[b]);
        read_wait[b] = 0;
      end else if (bank_read_valid[b]) begin
        read_wait[b]++;
      end
      if (bank_write_valid[b] && bank_write_ready[b]) begin
        write_taken.push_back(bank_write[b]);
        write_wait[b] = 0;
      end else if (bank_write_valid[b]) begin
        write_wait[b]++;
      end
      if (read_wait[b] > worst_wait) worst_wait = read_wait[b];
      if (write_wait[b] > worst_wait) worst_wait = write_wait[b];
    end

    read_done  = bank_read_ready;
    write_done = bank_write_ready;
    data_done  = mem_data_valid && mem_data_ready;
    @(negedge clk);
    bank_read_valid  = bank_read_valid & ~read_done;
    bank_write_valid = bank_write_valid & ~write_done;
    if (data_done) begin
      mem_data_valid = 1'b0;
      data_in++;
    end
    if (mem_ack_valid) acks_in++;
    cycle++;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    bank_read_valid = '0;
    bank_read = '0;
    bank_write_valid = '0;
    bank_write = '0;
    bank_data_ready = '0;
    mem_read_ready = 1'b0;
    mem_write_ready = 1'b0;
    mem_data_valid = 1'b0;
    mem_data = '0;
    mem_ack_valid = 1'b0;
    mem_ack = '0;
    read_taken.delete();
    write_taken.delete();
    for (int b = 0; b < NumBanks; b++) begin
      read_wait[b]  = 0;
      write_wait[b] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      drive();
      step();
    end
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    serial = 1;
    reads_out = 0;
    writes_out = 0;
    data_in = 0;
    acks_in = 0;
    worst_wait = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_all();

    // every bank busy, memory always ready: one request a cycle and a bounded wait
    bank_rate = 100;
    mem_ready_rate = 100;
    response_rate = 100;
    bank_ready_rate = 100;
    run(400);
    check(reads_out >= 390 && writes_out >= 390, $sformatf(
          "one request a cycle on each channel (%0d reads, %0d writes)", reads_out, writes_out));
    check(worst_wait < NumBanks, $sformatf(
          "a waiting bank is taken within %0d cycles (worst %0d)", NumBanks, worst_wait));

    // backpressure on every channel
    bank_rate = 60;
    mem_ready_rate = 40;
    response_rate = 50;
    bank_ready_rate = 50;
    run(5000);
    check(worst_wait < MaxWait, $sformatf("no bank starves (worst wait %0d)", worst_wait));

    // reset with requests held in the registers, then traffic again
    reset_all();
    check(!mem_read_valid && !mem_write_valid, "reset empties the request registers");
    run(2000);

    $display("apf_l2_mem_arbiter_tb: %0d reads, %0d writes, %0d read data, %0d acks", reads_out,
             writes_out, data_in, acks_in);
    $display("apf_l2_mem_arbiter_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_l2_mem_arbiter_tb failed");
    $finish;
  end

endmodule
