// Unit testbench of the L2's memory arbiter.
module apf_l2_mem_arbiter_tb;
  import apf_pkg::*;
  import apf_l2_pkg::*;

  localparam l2_cfg_t Cfg = L2DefaultCfg;
  localparam int unsigned NumBanks = Cfg.Banks;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned EntryW = $clog2((Cfg.Mshrs > Cfg.WbEntries) ? Cfg.Mshrs : Cfg.WbEntries);
  localparam int unsigned MaxWait = 64;  // cycles a bank may wait with the memory always ready
  localparam int unsigned Slots = Cfg.LandingEntries;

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
  mem_read_data_t [NumBanks-1:0] bank_data;
  logic [NumBanks-1:0] bank_data_ready;
  logic data_hold;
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
      .data_hold_i       (data_hold),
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
  mem_read_data_t landed[$];  // read data taken and not yet at its bank, oldest first
  int landed_most;
  int data_of_bank[NumBanks];
  int data_held;  // cycles with read data valid and not ready

  // chances in percent
  int bank_rate;
  int mem_ready_rate;
  int response_rate;
  int bank_ready_rate;
  int stopped_bank;  // a bank whose fill buffer stays full, or -1
  int data_bank_pick;  // the bank of the next read data, -1 for any, -2 for any but the stopped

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

  // An ID has at most one read outstanding, so read data never carries an ID that waits here
  function automatic bit id_waiting(input logic [MemIdW-1:0] id);
    foreach (landed[i]) if (landed[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit id_left();
    int used = 0;
    foreach (landed[i]) begin
      if (data_bank_pick < 0 || int'(landed[i].id >> EntryW) % NumBanks == data_bank_pick) used++;
    end
    return used < ((data_bank_pick < 0) ? (1 << MemIdW) / 2 : (1 << EntryW));
  endfunction

  function automatic logic [MemIdW-1:0] new_data_id();
    logic [MemIdW-1:0] id;
    bit retake;
    do begin
      id = MemIdW'($urandom());
      if (data_bank_pick >= 0) id = l2_mem_id(LineW'(data_bank_pick), id, EntryW);
      retake = id_waiting(id) ||
          (data_bank_pick == -2 && int'(id >> EntryW) % NumBanks == stopped_bank);
    end while (retake);
    return id;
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
    if (stopped_bank >= 0) bank_data_ready[stopped_bank] = 1'b0;
    if (!mem_data_valid && $urandom_range(99) < response_rate && id_left()) begin
      mem_data_valid = 1'b1;
      mem_data.id = new_data_id();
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
    logic bypassed;
    #1;

    // write acks by ID
    ack_bank = int'(mem_ack.id >> EntryW) % NumBanks;
    for (int b = 0; b < NumBanks; b++) begin
      check(bank_ack_valid[b] == (mem_ack_valid && b == ack_bank), $sformatf(
            "write ack valid at bank %0d", b));
    end
    check(bank_ack == mem_ack, "write ack passed whole");

    // read data: ready while a landing slot is free, then to its own bank, oldest first
    check(mem_data_ready == (!data_hold && landed.size() < Slots), $sformatf(
          "read data ready with %0d slots taken, hold %0b", landed.size(), data_hold));
    data_done = mem_data_valid && mem_data_ready;
    data_bank = int'(mem_data.id >> EntryW) % NumBanks;
    bypassed  = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      int first = -1;
      foreach (landed[i]) begin
        if (first < 0 && int'(landed[i].id >> EntryW) % NumBanks == b) first = i;
      end
      if (bank_data_ready[b] && first >= 0) begin
        check(bank_data_valid[b], $sformatf("landed read data goes to bank %0d with room", b));
        check(bank_data[b] == landed[first], $sformatf(
              "bank %0d takes its oldest landed read data whole", b));
        landed.delete(first);
        data_of_bank[b]++;
      end else if (bank_data_ready[b] && data_done && data_bank == b) begin
        check(bank_data_valid[b], $sformatf("read data passes to bank %0d with room", b));
        check(bank_data[b] == mem_data, $sformatf("read data passed whole to bank %0d", b));
        bypassed = 1'b1;
        data_of_bank[b]++;
      end else begin
        check(!bank_data_valid[b], $sformatf("no read data for bank %0d", b));
      end
    end
    if (data_done && !bypassed) landed.push_back(mem_data);
    if (mem_data_valid && !mem_data_ready) data_held++;
    if (landed.size() > landed_most) landed_most = landed.size();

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
    data_hold = 1'b0;
    mem_read_ready = 1'b0;
    mem_write_ready = 1'b0;
    mem_data_valid = 1'b0;
    mem_data = '0;
    mem_ack_valid = 1'b0;
    mem_ack = '0;
    read_taken.delete();
    write_taken.delete();
    landed.delete();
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

  // until every landed read data has reached its bank
  task automatic settle();
    int keep_rate = response_rate;
    int keep_ready = bank_ready_rate;
    response_rate   = 0;
    bank_ready_rate = 100;
    for (int n = 0; n < 100 && (landed.size() > 0 || mem_data_valid); n++) run(1);
    check(landed.size() == 0 && !mem_data_valid, "landed read data reaches banks with room");
    response_rate   = keep_rate;
    bank_ready_rate = keep_ready;
  endtask

  initial begin
    int seed;
    int data_before [NumBanks];
    int before_data;
    int other;
    bit full;
    passed = 0;
    failed = 0;
    cycle = 0;
    serial = 1;
    reads_out = 0;
    writes_out = 0;
    data_in = 0;
    acks_in = 0;
    worst_wait = 0;
    landed_most = 0;
    stopped_bank = -1;
    data_bank_pick = -1;
    data_held = 0;
    foreach (data_of_bank[b]) data_of_bank[b] = 0;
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

    // One bank's fill buffer stays full. Its read data lands, and the other banks' read data
    // flows past it while a slot is free.
    settle();
    stopped_bank = 0;
    bank_ready_rate = 100;
    response_rate = 100;
    data_bank_pick = 0;
    for (int n = 0; n < 100 && landed.size() < Slots - 1; n++) run(1);
    data_bank_pick = -2;
    data_held = 0;
    data_before = data_of_bank;
    run(400);
    other = 0;
    for (int b = 1; b < NumBanks; b++) other += data_of_bank[b] - data_before[b];
    check(data_held == 0, $sformatf("read data held back %0d cycles past a full bank", data_held));
    check(other >= 390, $sformatf("other banks take read data (%0d in 400 cycles)", other));
    check(landed.size() == Slots - 1, "the stopped bank's read data stays landed");

    // its read data fills the last slot, and the channel stops
    data_bank_pick = 0;
    data_held = 0;
    run(100);
    full = landed.size() == Slots;
    check(full && (data_held > 0 || Slots >= (1 << EntryW)), $sformatf(
          "the stopped bank's read data in every slot stops the channel (%0d cycles)", data_held));

    // the bank drains its landed read data in order
    stopped_bank  = -1;
    response_rate = 0;
    run(Slots + 2);
    check(landed.size() == 0, $sformatf("%0d landed read data left", landed.size()));

    // the sweep holds read data back
    data_bank_pick = -1;
    response_rate = 100;
    data_hold = 1'b1;
    before_data = data_in;
    run(50);
    check(data_in == before_data, "no read data taken during the hold");
    data_hold = 1'b0;
    run(50);

    // reset with requests held in the registers and read data landed, then traffic again
    stopped_bank = 1;
    bank_ready_rate = 50;
    run(200);
    reset_all();
    check(!mem_read_valid && !mem_write_valid, "reset empties the request registers");
    check(mem_data_ready, "reset empties the landing slots");
    stopped_bank = -1;
    run(2000);

    $display("apf_l2_mem_arbiter_tb: %0d reads, %0d writes, %0d read data, %0d acks", reads_out,
             writes_out, data_in, acks_in);
    $display("apf_l2_mem_arbiter_tb: at most %0d of %0d landing slots taken", landed_most, Slots);
    $display("apf_l2_mem_arbiter_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_l2_mem_arbiter_tb failed");
    $finish;
  end

endmodule
