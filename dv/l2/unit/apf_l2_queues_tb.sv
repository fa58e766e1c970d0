// Unit testbench of the L2's observation queue and event merge.
module apf_l2_queues_tb;
  import apf_pkg::*;
  import apf_l2_pkg::*;

  localparam l2_cfg_t Cfg = L2DefaultCfg;
  localparam int unsigned NumBanks = Cfg.Banks;
  localparam int unsigned ObsDepth = Cfg.ObsEntries;
  localparam int unsigned EventDepth = Cfg.EventEntries;
  localparam int unsigned EventPush = MaxEventsPerOp;
  localparam int unsigned Margin = Cfg.EventMargin;
  localparam int unsigned DropW = $clog2(NumBanks + 1);
  localparam int unsigned CountW = $clog2(EventDepth + 1);

  // DUTS
  logic clk;
  logic rst_n;

  logic [NumBanks-1:0] obs_valid;
  train_lane_t [NumBanks-1:0] obs;
  train_lane_t [NumLanes-1:0] train;
  logic [DropW-1:0] obs_drop;

  logic [NumBanks-1:0][EventPush-1:0] event_valid;
  feedback_t [NumBanks-1:0][EventPush-1:0] events;
  logic [NumBanks-1:0][CountW-1:0] event_reserved;
  logic [NumBanks-1:0][CountW-1:0] event_open;
  logic [NumBanks-1:0] prefetch_room;
  logic prefetch_room_all;
  feedback_t feedback;

  apf_l2_obs_queue #(
      .Cfg   (Cfg),
      .lane_t(train_lane_t)
  ) u_obs (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .obs_valid_i(obs_valid),
      .obs_i      (obs),
      .train_o    (train),
      .drop_o     (obs_drop)
  );

  apf_l2_event_merge #(
      .Cfg    (Cfg),
      .event_t(feedback_t)
  ) u_events (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .event_valid_i      (event_valid),
      .event_i            (events),
      .reserved_i         (event_reserved),
      .open_o             (event_open),
      .prefetch_room_o    (prefetch_room),
      .prefetch_room_all_o(prefetch_room_all),
      .feedback_o         (feedback)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  int serial;

  train_lane_t obs_model[$];
  int obs_dropped;
  int obs_taken;

  feedback_t event_model[NumBanks][$];
  int last_bank;
  feedback_t feedback_expect;
  int events_out;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Each stimulus carries a serial number in its address or line, so order is checked exactly
  function automatic train_lane_t make_obs(input int bank);
    train_lane_t lane;
    lane.valid = 1'b1;
    lane.pc = {$urandom(), $urandom()};
    lane.addr = PaW'(serial) << 8 | PaW'(bank);
    lane.kind = access_e'($urandom_range(2));
    lane.large_page = 1'(($urandom_range(1)));
    serial++;
    return lane;
  endfunction

  function automatic feedback_t make_event(input int bank);
    feedback_t event_word;
    event_word.valid = 1'b1;
    event_word.kind = fb_kind_e'($urandom_range(3));
    event_word.line = LineW'(serial) << 4 | LineW'(bank);
    event_word.source = engine_e'($urandom_range(3));
    event_word.victim_valid = 1'($urandom_range(1));
    event_word.victim_line = LineW'({$urandom(), $urandom()});
    serial++;
    return event_word;
  endfunction

  task automatic drive_idle();
    obs_valid = '0;
    obs = '0;
    event_valid = '0;
    events = '0;
    event_reserved = '0;
  endtask

  // A bank pushes only into space it reserved, and reserves some more for ops behind
  task automatic drive_events(input int bank, input int percent);
    int room;
    int pushes;
    room   = EventDepth - event_model[bank].size();
    pushes = 0;
    for (int k = 0; k < EventPush; k++) begin
      if (room > k && $urandom_range(99) < percent) begin
        event_valid[bank][k] = 1'b1;
        events[bank][k] = make_event(bank);
        pushes++;
      end
    end
    event_reserved[bank] = CountW'(pushes + $urandom_range(room - pushes));
  endtask

  // One cycle: the outputs shown before the edge are checked against the models, which are then
  // advanced by the pops and pushes of this cycle.
  task automatic step();
    int free_slots;
    int popped;

    // settle the stimulus driven since the falling edge
    #1;

    // observation queue: the port takes what it shows, then pushes fill in bank order
    popped = 0;
    for (int k = 0; k < NumLanes; k++) begin
      if (k < obs_model.size()) begin
        check(train[k].valid, $sformatf("lane %0d valid", k));
        check(train[k] == obs_model[k], $sformatf("lane %0d carries the oldest observation", k));
        popped++;
      end else begin
        check(!train[k].valid, $sformatf("lane %0d idle", k));
      end
    end
    free_slots = ObsDepth - obs_model.size() + popped;
    begin
      int expected_drops;
      expected_drops = 0;
      for (int b = 0; b < NumBanks; b++) begin
        if (obs_valid[b]) begin
          if (free_slots > 0) begin
            free_slots--;
          end else begin
            expected_drops++;
          end
        end
      end
      check(int'(obs_drop) == expected_drops, $sformatf(
            "%0d observations dropped, expected %0d", obs_drop, expected_drops));
      obs_dropped += expected_drops;
    end

    // event merge: open space and the prefetch margin before the edge
    begin
      bit all_room;
      all_room = 1'b1;
      for (int b = 0; b < NumBanks; b++) begin
        int open;
        open = EventDepth - event_model[b].size() - int'(event_reserved[b]);
        check(int'(event_open[b]) == open, $sformatf(
              "bank %0d open %0d, expected %0d", b, event_open[b], open));
        check(prefetch_room[b] == (open >= Margin), $sformatf("bank %0d prefetch room", b));
        if (open < Margin) all_room = 1'b0;
      end
      check(prefetch_room_all == all_room, "prefetch room in every bank");
    end
    check(feedback == feedback_expect, $sformatf(
          "feedback line %0h valid %0b, expected line %0h valid %0b",
          feedback.line,
          feedback.valid,
          feedback_expect.line,
          feedback_expect.valid
          ));

    @(posedge clk);
    for (int k = 0; k < popped; k++) begin
      void'(obs_model.pop_front());
      obs_taken++;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (obs_valid[b] && obs_model.size() < ObsDepth) obs_model.push_back(obs[b]);
    end

    // round robin from the bank after the last one served, then this cycle's pushes
    feedback_expect = '0;
    for (int step = 1; step <= NumBanks; step++) begin
      int b;
      b = (last_bank + step) % NumBanks;
      if (event_model[b].size() > 0) begin
        feedback_expect = event_model[b].pop_front();
        last_bank = b;
        events_out++;
        break;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < EventPush; k++) begin
        if (event_valid[b][k]) event_model[b].push_back(events[b][k]);
      end
    end

    @(negedge clk);
    cycle++;
    drive_idle();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    drive_idle();
    obs_model.delete();
    for (int b = 0; b < NumBanks; b++) event_model[b].delete();
    last_bank = NumBanks - 1;
    feedback_expect = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Banks push observations with the given chance in percent
  task automatic run_observations(input int cycles, input int percent);
    for (int n = 0; n < cycles; n++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if ($urandom_range(99) < percent) begin
          obs_valid[b] = 1'b1;
          obs[b] = make_obs(b);
        end
      end
      step();
    end
  endtask

  task automatic run_events(input int cycles, input int percent);
    for (int n = 0; n < cycles; n++) begin
      for (int b = 0; b < NumBanks; b++) drive_events(b, percent);
      step();
    end
  endtask

  task automatic test_obs_order();
    int start;
    start = obs_taken;
    for (int b = 0; b < NumBanks; b++) begin
      obs_valid[b] = 1'b1;
      obs[b] = make_obs(b);
    end
    step();
    repeat (4) step();
    check(obs_taken - start == NumBanks, "four observations of one cycle leave in two cycles");
  endtask

  // With no more banks than lanes the queue never fills
  task automatic test_obs_overflow();
    int start;
    start = obs_dropped;
    run_observations(40, 100);
    if (NumBanks > NumLanes) begin
      check(obs_dropped - start > 0, "a queue fed by every bank every cycle drops");
      check(obs_model.size() == ObsDepth, "the queue stays full under overload");
    end else begin
      check(obs_dropped == start, "a queue fed by every bank every cycle keeps up");
    end
    run_observations(10, 0);
    check(obs_model.size() == 0, "the queue drains");
  endtask

  task automatic test_event_fill();
    run_events(200, 80);
    check(event_model[0].size() > EventDepth - Margin, "events back up under load");
    run_events(100, 0);
    check(events_out > 0, "events leave");
  endtask

  task automatic test_reset_mid_traffic();
    run_observations(3, 100);
    run_events(20, 90);
    reset_all();
    run_observations(1, 100);
    run_events(1, 100);
    run_observations(10, 0);
    run_events(40, 0);
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    serial = 1;
    obs_dropped = 0;
    obs_taken = 0;
    events_out = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_all();
    test_obs_order();
    test_obs_overflow();
    test_event_fill();
    run_observations(2000, 40);
    run_events(2000, 30);
    test_reset_mid_traffic();
    for (int n = 0; n < 2000; n++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if ($urandom_range(99) < 50) begin
          obs_valid[b] = 1'b1;
          obs[b] = make_obs(b);
        end
        drive_events(b, 25);
      end
      step();
    end
    $display("apf_l2_queues_tb: %0d observations out, %0d dropped, %0d events out", obs_taken,
             obs_dropped, events_out);
    $display("apf_l2_queues_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_l2_queues_tb failed");
    $finish;
  end

endmodule
