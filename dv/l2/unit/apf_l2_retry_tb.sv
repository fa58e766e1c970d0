// Unit testbench of the L2 bank's retry queue.
module apf_l2_retry_tb;
  import apf_pkg::*;
  import apf_l2_pkg::*;

  localparam l2_cfg_t Cfg = L2DefaultCfg;
  localparam int unsigned Entries = Cfg.RetryWaiting + PipeStages;
  localparam int unsigned RetryW = $clog2(Entries);
  localparam int unsigned SetW = $clog2(Cfg.SetsPerBank);
  localparam int unsigned BankW = $clog2(Cfg.Banks);
  localparam int unsigned MshrW = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1;
  localparam int unsigned WbW = (Cfg.WbEntries > 1) ? $clog2(Cfg.WbEntries) : 1;
  localparam int unsigned BlockerW = (MshrW > WbW) ? ((MshrW > RetryW) ? MshrW : RetryW) :
                                     ((WbW > RetryW) ? WbW : RetryW);
  localparam int unsigned NumMshrs = Cfg.Mshrs;
  localparam int unsigned NumWb = Cfg.WbEntries;
  localparam int unsigned StageR = 1;
  localparam int unsigned StageC = 2;
  localparam int unsigned StageD = 3;
  localparam int unsigned StageF = 5;
  localparam int unsigned NumTags = 4;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumLines = NumTags * NumSets;

  // DUT
  logic clk;
  logic rst_n;

  logic reserve;
  logic room;
  logic [1:0] busy_set_valid;
  logic [1:0][SetW-1:0] busy_set;
  logic issue_valid;
  logic [RetryW-1:0] issue_index;
  op_e issue_op;
  logic [PortW-1:0] issue_port;
  l2_req_t issue_req;
  logic issue;
  logic [LineW-1:0] compare_line;
  logic compare_match;
  logic compare_install;
  logic [RetryW-1:0] compare_install_index;
  logic update_valid;
  retry_update_e update_op;
  logic [RetryW-1:0] update_index;
  logic [LineW-1:0] update_line;
  blocker_e update_blocker;
  logic [BlockerW-1:0] update_blocker_index;
  op_e write_op;
  logic [PortW-1:0] write_port;
  l2_req_t write_req;
  logic [NumMshrs-1:0] mshr_valid;
  logic [NumMshrs-1:0][LineW-1:0] mshr_line;
  logic mshr_any_free;
  logic [NumWb-1:0] wb_valid;
  logic [NumWb-1:0][LineW-1:0] wb_line;
  logic wb_room;
  logic empty;

  apf_l2_retry #(
      .Cfg (Cfg),
      .ReqT(l2_req_t)
  ) u_retry (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .reserve_i              (reserve),
      .room_o                 (room),
      .busy_set_valid_i       (busy_set_valid),
      .busy_set_i             (busy_set),
      .issue_valid_o          (issue_valid),
      .issue_index_o          (issue_index),
      .issue_op_o             (issue_op),
      .issue_port_o           (issue_port),
      .issue_req_o            (issue_req),
      .issue_i                (issue),
      .compare_line_i         (compare_line),
      .compare_match_o        (compare_match),
      .compare_install_o      (compare_install),
      .compare_install_index_o(compare_install_index),
      .update_valid_i         (update_valid),
      .update_op_i            (update_op),
      .update_index_i         (update_index),
      .update_line_i          (update_line),
      .update_blocker_i       (update_blocker),
      .update_blocker_index_i (update_blocker_index),
      .write_op_i             (write_op),
      .write_port_i           (write_port),
      .write_req_i            (write_req),
      .mshr_valid_i           (mshr_valid),
      .mshr_line_i            (mshr_line),
      .mshr_any_free_i        (mshr_any_free),
      .wb_valid_i             (wb_valid),
      .wb_line_i              (wb_line),
      .wb_room_i              (wb_room),
      .empty_o                (empty)
  );

  initial clk = 1'b0;
  always #50 clk = ~clk;

  // REFERENCE
  // Entries oldest first. The entry number that the queue uses is learned when it offers the
  // entry, and an install blocker is named by that number.
  typedef struct {
    int               serial;
    l2_req_t          req;
    logic [PortW-1:0] port;
    logic [LineW-1:0] line;
    op_e              op;
    blocker_e         blocker;
    int               blocker_index;
    bit               in_pipe;
    int               slot;           // -1 until seen
  } entry_t;

  // Op in a pipeline stage
  typedef struct {
    bit               valid;
    bit               from_queue;
    bit               decided;
    int               serial;
    int               slot;
    l2_req_t          req;
    logic [PortW-1:0] port;
    op_e              op;
    logic [LineW-1:0] line;
    retry_update_e    update;
    blocker_e         blocker;
    int               blocker_index;
  } stage_t;

  typedef struct {
    retry_update_e update;
    blocker_e      blocker;
    int            blocker_index;
  } decision_t;

  typedef enum {
    No,
    Yes,
    Maybe
  } verdict_e;

  typedef enum {
    ActAuto,
    ActNone,
    ActQueue,
    ActPort
  } action_e;

  entry_t entries[$];
  int reserved;
  stage_t pipe[PipeStages];
  logic [LineW-1:0] lines[NumLines];

  // Test controls
  bit random_mode;
  action_e action;
  logic [LineW-1:0] action_line;
  req_op_e action_op;
  decision_t decision[int];  // by request serial
  int queue_percent;
  int port_percent;
  int write_percent;
  int rewrite_percent;

  // Results
  int passed;
  int failed;
  int cycle;
  int serial;
  int last_port_serial;
  int issued_serials[$];
  int count_issued;
  int count_written;
  int count_room_low;
  int count_maybe;
  int count_compare_match;
  int count_install_match;
  int count_wake[8];  // issues by the blocker they waited on

  // Outputs seen in the last cycle that step ran
  bit seen_issue_valid;
  int seen_issue_serial;
  op_e seen_issue_op;
  bit seen_match;
  bit seen_install;
  int seen_install_index;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [SetW-1:0] set_of(input logic [LineW-1:0] line);
    return SetW'(line >> BankW);
  endfunction

  function automatic logic [LineW-1:0] pick_line();
    return lines[$urandom_range(NumLines-1)];
  endfunction

  // A read keeps its kind. A write-back issues again as an install once it has missed, which is
  // when it waits on nothing, and an install stays an install.
  function automatic op_e queued_op(input op_e op, input blocker_e blocker);
    if (op == OpRead) return OpRead;
    if (op == OpInstall || blocker == BlockNone) return OpInstall;
    return OpWriteBack;
  endfunction

  function automatic int find_entry(input int entry_serial);
    foreach (entries[k]) begin
      if (entries[k].serial == entry_serial) return k;
    end
    return -1;
  endfunction

  function automatic bit set_busy(input logic [LineW-1:0] line);
    for (int k = 0; k < 2; k++) begin
      if (busy_set_valid[k] && busy_set[k] == set_of(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit blocker_gone(input int k, output bit unsure);
    entry_t e;
    e = entries[k];
    unsure = 1'b0;
    case (e.blocker)
      BlockNone: return 1'b1;
      BlockMshr: return !mshr_valid[e.blocker_index] || mshr_line[e.blocker_index] != e.line;
      BlockWbEntry: return !wb_valid[e.blocker_index] || wb_line[e.blocker_index] != e.line;
      BlockNoMshr: return !(&mshr_valid);
      BlockNoWb: return wb_room;
      BlockInstall: begin
        // The entry named is valid with the line, and it is not this one
        foreach (entries[j]) begin
          if (j != k && entries[j].slot == e.blocker_index) return entries[j].line != e.line;
        end
        if (e.slot == e.blocker_index) return 1'b1;
        foreach (entries[j]) begin
          if (j != k && entries[j].slot < 0 && entries[j].line == e.line) unsure = 1'b1;
        end
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic verdict_e eligibility(input int k);
    bit gone;
    bit unsure;
    if (entries[k].in_pipe) return No;
    if (entries[k].op == OpInstall && set_busy(entries[k].line)) return No;
    gone = blocker_gone(k, unsure);
    if (!gone) return No;
    return unsure ? Maybe : Yes;
  endfunction

  function automatic l2_req_t make_req(input req_op_e op, input logic [LineW-1:0] line);
    l2_req_t req;
    req.op = op;
    req.addr = {line, LineOffW'($urandom())};
    req.id = ReqIdW'($urandom());
    req.pc = PcW'(serial);  // unique, names the request
    req.large_page = 1'($urandom_range(1));
    for (int w = 0; w < DataW / 32; w++) req.data[w*32+:32] = $urandom();
    serial++;
    return req;
  endfunction

  // ENVIRONMENT
  task automatic evolve_env();
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_valid[m] && $urandom_range(99) < 8) begin
        mshr_valid[m] = 1'b0;
      end else if (!mshr_valid[m] && $urandom_range(99) < 15) begin
        mshr_valid[m] = 1'b1;
        mshr_line[m]  = pick_line();
      end else if (mshr_valid[m] && $urandom_range(99) < 2) begin
        mshr_line[m] = pick_line();
      end
    end
    for (int w = 0; w < NumWb; w++) begin
      if (wb_valid[w] && $urandom_range(99) < 8) begin
        wb_valid[w] = 1'b0;
      end else if (!wb_valid[w] && $urandom_range(99) < 10) begin
        wb_valid[w] = 1'b1;
        wb_line[w]  = pick_line();
      end
    end
    if ($urandom_range(99) < 10) wb_room = !wb_room;
  endtask

  // Installs in R and C hold their set, and a fill in the pipeline may hold another
  task automatic drive_busy_sets(input bit extra);
    for (int k = 0; k < 2; k++) begin
      stage_t s;
      s = pipe[StageR+k];
      busy_set_valid[k] = s.valid && s.op == OpInstall;
      busy_set[k] = set_of(s.line);
      if (!busy_set_valid[k] && extra && $urandom_range(99) < 15) begin
        busy_set_valid[k] = 1'b1;
        busy_set[k] = set_of(pick_line());
      end
    end
  endtask

  // DECISION IN D
  function automatic int install_of(input logic [LineW-1:0] line, input int own);
    foreach (entries[k]) begin
      if (entries[k].in_pipe && entries[k].op == OpInstall && entries[k].line == line
          && entries[k].serial != own) begin
        return entries[k].slot;
      end
    end
    return -1;
  endfunction

  task automatic pick_blocker(inout stage_t s);
    int choice;
    int index;
    blocker_e kinds[4];
    if (s.op == OpRead) kinds = '{BlockMshr, BlockWbEntry, BlockInstall, BlockNoMshr};
    else if (s.op == OpWriteBack) kinds = '{BlockNone, BlockMshr, BlockWbEntry, BlockInstall};
    else kinds = '{BlockMshr, BlockWbEntry, BlockInstall, BlockNoWb};
    choice = $urandom_range(3);
    s.blocker = kinds[choice];
    s.blocker_index = 0;
    case (s.blocker)
      BlockMshr: begin
        index = -1;
        for (int m = 0; m < NumMshrs; m++) begin
          if (mshr_valid[m] && mshr_line[m] == s.line) index = m;
        end
        if (index < 0 || $urandom_range(99) < 30) index = $urandom_range(NumMshrs - 1);
        s.blocker_index = index;
      end
      BlockWbEntry: begin
        index = -1;
        for (int w = 0; w < NumWb; w++) begin
          if (wb_valid[w] && wb_line[w] == s.line) index = w;
        end
        if (index < 0 || $urandom_range(99) < 30) index = $urandom_range(NumWb - 1);
        s.blocker_index = index;
      end
      BlockInstall: begin
        index = install_of(s.line, s.from_queue ? s.serial : -1);
        if (index < 0) begin
          s.blocker = BlockMshr;
          index = $urandom_range(NumMshrs - 1);
        end
        s.blocker_index = index;
      end
      default: ;
    endcase
  endtask

  task automatic decide(inout stage_t s);
    if (decision.exists(s.serial)) begin
      s.update = decision[s.serial].update;
      s.blocker = decision[s.serial].blocker;
      s.blocker_index = decision[s.serial].blocker_index;
      decision.delete(s.serial);
    end else if (!random_mode) begin
      s.update = s.from_queue ? RetryFree : RetryRelease;
      s.blocker = BlockNone;
      s.blocker_index = 0;
    end else begin
      if (s.from_queue) begin
        s.update = ($urandom_range(99) < rewrite_percent) ? RetryRewrite : RetryFree;
      end else begin
        s.update = ($urandom_range(99) < write_percent) ? RetryWrite : RetryRelease;
      end
      if (s.update == RetryWrite || s.update == RetryRewrite) pick_blocker(s);
      else s.blocker = BlockNone;
    end
    s.decided = 1'b1;
  endtask

  // CHECKS
  task automatic check_outputs();
    bit expect_match;
    int install_slot;
    int installs;
    bit any_yes;

    check(room == (entries.size() + reserved < Entries), $sformatf(
          "room %0b with %0d entries and %0d reserved", room, entries.size(), reserved));
    check(empty == (entries.size() == 0 && reserved == 0), "empty");
    if (entries.size() + reserved >= Entries) count_room_low++;

    // Line compare: entries, and new entries from the ops in D, E and F
    expect_match = 1'b0;
    installs = 0;
    install_slot = 0;
    foreach (entries[k]) begin
      if (entries[k].line == compare_line) begin
        expect_match = 1'b1;
        if (entries[k].in_pipe && entries[k].op == OpInstall) begin
          installs++;
          install_slot = entries[k].slot;
        end
      end
    end
    for (int st = StageD; st <= StageF; st++) begin
      if (pipe[st].valid && pipe[st].update == RetryWrite && pipe[st].line == compare_line) begin
        expect_match = 1'b1;
      end
    end
    check(compare_match == expect_match, $sformatf(
          "compare of line %0h gives %0b, expected %0b", compare_line, compare_match, expect_match
          ));
    // Two installs of a line overlap only in the empty slot of the first, where no op is in C
    if (pipe[StageC].valid) check(installs <= 1, "at most one install of a line in the pipeline");
    check(compare_install == (installs != 0), "install in the pipeline");
    if (installs == 1) begin
      check(int'(compare_install_index) == install_slot, "install entry named");
      count_install_match++;
    end
    if (expect_match) count_compare_match++;

    // Offer: an entry that may be eligible, with no older entry that surely is
    any_yes = 1'b0;
    foreach (entries[k]) begin
      verdict_e v;
      v = eligibility(k);
      if (v == Yes) any_yes = 1'b1;
      if (v == Maybe) count_maybe++;
    end
    if (!issue_valid) begin
      check(!any_yes, "an eligible entry is offered");
    end else begin
      int k;
      k = find_entry(int'(issue_req.pc));
      check(k >= 0, $sformatf("offered request %0d is queued", issue_req.pc));
      if (k >= 0) begin
        check(eligibility(k) != No, $sformatf("offered entry %0d is eligible", entries[k].serial));
        for (int j = 0; j < k; j++) begin
          check(eligibility(j) != Yes, $sformatf(
                "entry %0d offered ahead of older eligible entry %0d",
                entries[k].serial,
                entries[j].serial
                ));
        end
        check(
            issue_op == entries[k].op, $sformatf(
            "entry %0d offered as op %0d, expected %0d", entries[k].serial, issue_op, entries[k].op
            ));
        check(issue_port == entries[k].port, "offered port");
        check(issue_req == entries[k].req, "offered request");
        if (entries[k].slot < 0) begin
          foreach (entries[j]) begin
            check(j == k || entries[j].slot != int'(issue_index), "entry numbers unique");
          end
          entries[k].slot = int'(issue_index);
        end else begin
          check(entries[k].slot == int'(issue_index), "entry keeps its number");
        end
      end
    end
  endtask

  function automatic stage_t idle_stage();
    stage_t s;
    s.valid = 1'b0;
    s.from_queue = 1'b0;
    s.decided = 1'b0;
    s.serial = 0;
    s.slot = 0;
    s.req = '0;
    s.port = '0;
    s.op = OpRead;
    s.line = '0;
    s.update = RetryNone;
    s.blocker = BlockNone;
    s.blocker_index = 0;
    return s;
  endfunction

  // ONE CYCLE
  // A step starts at a falling edge and ends at the next one. No rising edge passes outside a
  // step, so a test may look at the outputs between steps.
  task automatic step();
    stage_t a_op;

    if (random_mode) evolve_env();
    mshr_any_free = !(&mshr_valid);
    drive_busy_sets(random_mode);

    // D decides, F writes
    if (pipe[StageD].valid && !pipe[StageD].decided) decide(pipe[StageD]);
    update_valid = pipe[StageD].valid;
    update_op = pipe[StageD].valid ? pipe[StageD].update : RetryNone;
    update_index = RetryW'(pipe[StageD].slot);
    update_line = pipe[StageD].line;
    update_blocker = pipe[StageD].blocker;
    update_blocker_index = BlockerW'(pipe[StageD].blocker_index);
    write_op = pipe[StageF].op;
    write_port = pipe[StageF].port;
    write_req = pipe[StageF].req;
    if (random_mode) begin
      compare_line = ($urandom_range(99) < 50 && pipe[StageC].valid) ? pipe[StageC].line :
          pick_line();
    end

    #1;
    check_outputs();
    seen_issue_valid = issue_valid;
    seen_issue_serial = int'(issue_req.pc);
    seen_issue_op = issue_op;
    seen_match = compare_match;
    seen_install = compare_install;
    seen_install_index = int'(compare_install_index);

    // A, left empty in the second slot of an install
    a_op = idle_stage();
    reserve = 1'b0;
    issue = 1'b0;
    if (pipe[StageD].valid && pipe[StageD].op == OpInstall) action = ActNone;
    case (action)
      ActQueue: issue = issue_valid;
      ActPort:  reserve = 1'b1;
      ActAuto: begin
        if (issue_valid && $urandom_range(99) < queue_percent) issue = 1'b1;
        else if (room && $urandom_range(99) < port_percent) reserve = 1'b1;
      end
      default:  ;
    endcase
    if (issue) begin
      a_op.valid = 1'b1;
      a_op.from_queue = 1'b1;
      a_op.serial = int'(issue_req.pc);
      a_op.slot = int'(issue_index);
      a_op.req = issue_req;
      a_op.port = issue_port;
      a_op.op = issue_op;
      a_op.line = issue_req.addr[PaW-1:LineOffW];
      issued_serials.push_back(a_op.serial);
      count_issued++;
    end else if (reserve) begin
      req_op_e op;
      logic [LineW-1:0] line;
      op = (action == ActPort) ? action_op : req_op_e'($urandom_range(1));
      line = (action == ActPort) ? action_line : pick_line();
      a_op.valid = 1'b1;
      a_op.req = make_req(op, line);
      a_op.serial = int'(a_op.req.pc);
      a_op.port = PortW'($urandom_range(1));
      a_op.op = (op == ReqRead) ? OpRead : OpWriteBack;
      a_op.line = line;
      last_port_serial = a_op.serial;
    end
    action = random_mode ? ActAuto : ActNone;

    @(posedge clk);
    cycle++;

    // F takes effect
    if (pipe[StageF].valid) begin
      stage_t f;
      int k;
      f = pipe[StageF];
      k = find_entry(f.serial);
      case (f.update)
        RetryRelease: reserved--;
        RetryWrite: begin
          entry_t e;
          reserved--;
          e.serial = f.serial;
          e.req = f.req;
          e.port = f.port;
          e.line = f.line;
          e.op = queued_op(f.op, f.blocker);
          e.blocker = f.blocker;
          e.blocker_index = f.blocker_index;
          e.in_pipe = 1'b0;
          e.slot = -1;
          entries.push_back(e);
          count_written++;
        end
        RetryRewrite: begin
          entries[k].in_pipe = 1'b0;
          entries[k].blocker = f.blocker;
          entries[k].blocker_index = f.blocker_index;
          entries[k].op = queued_op(f.op, f.blocker);
        end
        RetryFree: entries.delete(k);
        default: ;
      endcase
    end

    // A takes effect
    if (issue) begin
      int k;
      k = find_entry(a_op.serial);
      count_wake[int'(entries[k].blocker)]++;
      entries[k].in_pipe = 1'b1;
    end
    if (reserve) reserved++;

    // Index s holds the op in stage s, and the op in A is a_op
    for (int st = PipeStages - 1; st > 1; st--) pipe[st] = pipe[st-1];
    pipe[1] = a_op;
    pipe[0] = idle_stage();
    @(negedge clk);
  endtask

  task automatic clear_inputs();
    reserve = 1'b0;
    issue = 1'b0;
    busy_set_valid = '0;
    busy_set = '0;
    compare_line = '0;
    update_valid = 1'b0;
    update_op = RetryNone;
    update_index = '0;
    update_line = '0;
    update_blocker = BlockNone;
    update_blocker_index = '0;
    write_op = OpRead;
    write_port = '0;
    write_req = '0;
    mshr_valid = '0;
    mshr_line = '0;
    mshr_any_free = 1'b1;
    wb_valid = '0;
    wb_line = '0;
    wb_room = 1'b1;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    clear_inputs();
    entries.delete();
    reserved = 0;
    foreach (pipe[st]) pipe[st] = idle_stage();
    decision.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Runs the pipeline empty with nothing new issued
  task automatic drain_pipe();
    for (int n = 0; n < PipeStages; n++) begin
      action = ActNone;
      step();
    end
  endtask

  task automatic run_random(input int cycles);
    random_mode = 1'b1;
    action = ActAuto;
    repeat (cycles) step();
    random_mode = 1'b0;
    action = ActNone;
  endtask

  // Empties the queue: every blocker gone, every entry issued and freed
  task automatic empty_queue();
    random_mode = 1'b0;
    mshr_valid = '0;
    wb_valid = '0;
    wb_room = 1'b1;
    drain_pipe();
    for (int n = 0; n < 4 * Entries && entries.size() != 0; n++) begin
      action = ActQueue;
      step();
    end
    drain_pipe();
    check(entries.size() == 0 && reserved == 0, "queue empties");
  endtask

  // A port op of the line, with its decision in D
  task automatic port_op(input req_op_e op, input logic [LineW-1:0] line,
                         input retry_update_e update, input blocker_e blocker,
                         input int blocker_index);
    action = ActPort;
    action_op = op;
    action_line = line;
    decision[serial] = '{update: update, blocker: blocker, blocker_index: blocker_index};
    step();
  endtask

  // DIRECTED TESTS
  // A blocker that goes away before, while or after its entry is written still wakes it
  task automatic test_wake_before_write();
    logic [LineW-1:0] line;
    line = lines[1];
    for (int offset = 0; offset < PipeStages; offset++) begin
      int entry_serial;
      empty_queue();
      mshr_valid[0] = 1'b1;
      mshr_line[0]  = line;
      entry_serial  = serial;
      port_op(ReqRead, line, RetryWrite, BlockMshr, 0);
      // The read is in A in the step above and in stage n + 1 in step n. The MSHR is free from
      // step offset on, the last of them the first cycle after the write.
      for (int n = 0; n < PipeStages; n++) begin
        if (n == offset) mshr_valid[0] = 1'b0;
        action = ActNone;
        step();
        if (n == PipeStages - 1) begin
          check(seen_issue_valid && seen_issue_serial == entry_serial, $sformatf(
                "entry eligible in the first cycle after its write, MSHR free from stage %0d",
                offset + 1
                ));
        end
      end
    end
    empty_queue();
  endtask

  // Entries eligible together issue oldest first, and one that waits again keeps its age
  task automatic test_oldest_first();
    int first [$];
    int order [$];
    int start;
    empty_queue();
    mshr_valid = '1;
    for (int m = 0; m < NumMshrs; m++) mshr_line[m] = lines[0];
    for (int n = 0; n < Cfg.RetryWaiting; n++) begin
      first.push_back(serial);
      port_op(ReqRead, lines[1+n%(NumLines-1)], RetryWrite, BlockNoMshr, 0);
    end
    drain_pipe();
    check(!issue_valid, "no entry offered while every MSHR is taken");

    // The oldest goes back to waiting and keeps its place
    mshr_valid[0] = 1'b0;
    decision[first[0]] = '{update: RetryRewrite, blocker: BlockNoMshr, blocker_index: 0};
    start = issued_serials.size();
    for (int n = 0; n < PipeStages + Cfg.RetryWaiting + 2; n++) begin
      action = ActQueue;
      step();
    end
    for (int n = start; n < issued_serials.size(); n++) order.push_back(issued_serials[n]);
    check(order.size() == Cfg.RetryWaiting + 1, $sformatf(
          "%0d issues, expected %0d", order.size(), Cfg.RetryWaiting + 1));
    for (int n = 0; n < Cfg.RetryWaiting && n < order.size(); n++) begin
      check(order[n] == first[n], $sformatf("issue %0d is entry %0d", n, first[n]));
    end
    if (order.size() > Cfg.RetryWaiting) begin
      check(order[Cfg.RetryWaiting] == first[0], "the entry that waited again issues again");
    end
    empty_queue();
  endtask

  // With the waiting entries held, port ops still issue one a cycle
  task automatic test_full_throughput();
    int low;
    empty_queue();
    mshr_valid[0] = 1'b1;
    mshr_line[0]  = lines[2];
    for (int n = 0; n < Cfg.RetryWaiting; n++) begin
      port_op(ReqRead, lines[2], RetryWrite, BlockMshr, 0);
    end
    drain_pipe();
    low = 0;
    for (int n = 0; n < 40; n++) begin
      if (room) begin
        port_op(ReqRead, lines[3], RetryRelease, BlockNone, 0);
      end else begin
        low++;
        action = ActNone;
        step();
      end
    end
    check(low == 0, $sformatf("room low in %0d cycles with the waiting entries held", low));

    // Every op that retries fills the queue, and room falls when every entry is taken
    low = 0;
    for (int n = 0; n < 3 * PipeStages; n++) begin
      if (room) begin
        port_op(ReqRead, lines[2], RetryWrite, BlockMshr, 0);
      end else begin
        low++;
        action = ActNone;
        step();
      end
    end
    check(low > 0 && entries.size() == Entries, "room falls with every entry taken");
    check(!room, "no room in a full queue");
    empty_queue();
  endtask

  // An install waits while an install of its set is in R or C, and a younger read goes ahead
  task automatic test_install_spacing();
    int install_serial;
    int read_serial;
    empty_queue();
    install_serial = serial;
    port_op(ReqWriteBack, lines[0], RetryWrite, BlockNone, 0);
    read_serial = serial;
    port_op(ReqRead, lines[NumSets], RetryWrite, BlockNoMshr, 0);  // the same set
    drain_pipe();
    busy_set_valid = 2'b01;
    busy_set[0] = set_of(lines[0]);
    #1;
    check(issue_valid && int'(issue_req.pc) == read_serial,
          "a read passes an install whose set has an install in R");
    busy_set_valid = 2'b10;
    busy_set[1] = set_of(lines[0]);
    #1;
    check(issue_valid && int'(issue_req.pc) == read_serial,
          "a read passes an install whose set has an install in C");
    busy_set_valid = 2'b01;
    busy_set[0] = set_of(lines[1]);
    #1;
    check(set_of(lines[1]) == set_of(lines[0]
          ) || (issue_valid && int'(issue_req.pc) == install_serial && issue_op == OpInstall),
          "an install of another set does not hold it");
    busy_set_valid = '0;
    #1;
    check(issue_valid && int'(issue_req.pc) == install_serial && issue_op == OpInstall,
          "a write-back that missed issues as an install, oldest first");
    empty_queue();
  endtask

  // A write-back that waits on an MSHR issues again as a write-back, and becomes an install
  // once it misses
  task automatic test_write_back_kinds();
    int wb_serial;
    empty_queue();
    mshr_valid[1] = 1'b1;
    mshr_line[1] = lines[4];
    wb_serial = serial;
    port_op(ReqWriteBack, lines[4], RetryWrite, BlockMshr, 1);
    drain_pipe();
    check(!issue_valid, "write-back waits on its MSHR");
    mshr_valid[1] = 1'b0;
    decision[wb_serial] = '{update: RetryRewrite, blocker: BlockNone, blocker_index: 0};
    #1;
    check(issue_valid && issue_op == OpWriteBack, "write-back issues again as a write-back");
    action = ActQueue;
    step();
    drain_pipe();
    check(issue_valid && issue_op == OpInstall, "the missed write-back issues as an install");
    decision[wb_serial] = '{update: RetryRewrite, blocker: BlockNoWb, blocker_index: 0};
    action = ActQueue;
    step();
    wb_room = 1'b0;
    drain_pipe();
    check(!issue_valid, "install waits for a write-back entry and a data slot");
    wb_room = 1'b1;
    #1;
    check(issue_valid && issue_op == OpInstall, "install stays an install");
    empty_queue();
  endtask

  // Each blocker is gone when its table says so
  task automatic test_blockers();
    empty_queue();

    // MSHR taken by another line
    mshr_valid[0] = 1'b1;
    mshr_line[0]  = lines[0];
    port_op(ReqRead, lines[0], RetryWrite, BlockMshr, 0);
    drain_pipe();
    check(!issue_valid, "held by the MSHR of its line");
    mshr_line[0] = lines[5];
    #1;
    check(issue_valid, "MSHR now holds another line");
    empty_queue();

    // Write-back entry
    wb_valid[NumWb-1] = 1'b1;
    wb_line[NumWb-1]  = lines[6];
    port_op(ReqRead, lines[6], RetryWrite, BlockWbEntry, NumWb - 1);
    drain_pipe();
    check(!issue_valid, "held by the write-back entry of its line");
    wb_valid[NumWb-1] = 1'b0;
    #1;
    check(issue_valid, "write-back entry freed");
    empty_queue();

    // No free MSHR
    mshr_valid = '1;
    port_op(ReqRead, lines[7], RetryWrite, BlockNoMshr, 0);
    drain_pipe();
    check(!issue_valid, "held while every MSHR is taken");
    mshr_valid[NumMshrs-1] = 1'b0;
    mshr_any_free = 1'b1;
    #1;
    check(issue_valid, "an MSHR is free");
    empty_queue();
  endtask

  // A read that meets an install in the pipeline waits on the install's entry, also when it
  // takes that entry after the install has freed it
  task automatic test_install_blocker();
    int install_serial;
    int read_serial;
    int other_serial;
    int install_slot;
    empty_queue();
    install_serial = serial;
    port_op(ReqWriteBack, lines[3], RetryWrite, BlockNone, 0);
    drain_pipe();
    check(issue_valid && issue_op == OpInstall, "install offered");
    install_slot = int'(issue_index);

    // The read issues one slot after the install and is in C when the install is in D. The
    // install frees its entry at the end of its F, and the read may take it one cycle later.
    action = ActQueue;
    step();
    read_serial = serial;
    port_op(ReqRead, lines[3], RetryWrite, BlockInstall, install_slot);
    compare_line = lines[3];
    action = ActNone;
    step();
    step();
    check(seen_install && seen_install_index == install_slot,
          "the install is seen in the pipeline");
    drain_pipe();
    check(issue_valid && int'(issue_req.pc) == read_serial, "read wakes when the install ends");
    empty_queue();

    // An install entry that waits again still holds the read
    install_serial = serial;
    port_op(ReqWriteBack, lines[3], RetryWrite, BlockNone, 0);
    drain_pipe();
    install_slot = int'(issue_index);
    decision[install_serial] = '{update: RetryRewrite, blocker: BlockNoWb, blocker_index: 0};
    action = ActQueue;
    step();
    read_serial = serial;
    port_op(ReqRead, lines[3], RetryWrite, BlockInstall, install_slot);
    wb_room = 1'b0;
    drain_pipe();
    check(!issue_valid, "read held by an install that waits again");
    other_serial = serial;
    port_op(ReqRead, lines[1], RetryWrite, BlockNoMshr, 0);
    drain_pipe();
    check(issue_valid && int'(issue_req.pc) == other_serial, "a younger read passes");
    empty_queue();
  endtask

  // A new entry is forwarded to the compare from D, a free is not
  task automatic test_compare_forwarding();
    int read_serial;
    empty_queue();
    compare_line = lines[5];
    mshr_valid   = '1;
    read_serial  = serial;
    port_op(ReqRead, lines[5], RetryWrite, BlockNoMshr, 0);
    check(!seen_match, "no match with the op in A");
    for (int n = 1; n <= PipeStages; n++) begin
      action = ActNone;
      step();
      check(seen_match == (n >= StageD), $sformatf("match with the retrying op in stage %0d", n));
    end
    mshr_valid = '0;
    action = ActQueue;
    step();
    check(seen_issue_valid && seen_issue_serial == read_serial, "read issued again");
    check(seen_match, "match with the entry in A");
    for (int n = 1; n <= PipeStages; n++) begin
      action = ActNone;
      step();
      check(seen_match == (n < PipeStages), $sformatf("match with the finishing op in stage %0d", n
            ));
    end
    empty_queue();
  endtask

  // STIMULUS
  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    serial = 1;
    count_issued = 0;
    count_written = 0;
    count_room_low = 0;
    count_maybe = 0;
    count_compare_match = 0;
    count_install_match = 0;
    count_wake = '{default: 0};
    random_mode = 1'b0;
    action = ActNone;
    queue_percent = 70;
    port_percent = 80;
    write_percent = 40;
    rewrite_percent = 40;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int t = 0; t < NumTags; t++) begin
      for (int s = 0; s < NumSets; s++) begin
        lines[t*NumSets+s] = l2_line(LineW'(t + 1), LineW'(s), '0, BankW, SetW);
      end
    end

    rst_n = 1'b0;
    clear_inputs();
    reset_all();
    test_wake_before_write();
    test_oldest_first();
    test_full_throughput();
    test_install_spacing();
    test_write_back_kinds();
    test_blockers();
    test_install_blocker();
    test_compare_forwarding();

    // Random traffic, with a reset in the middle of it
    run_random(4000);
    reset_all();
    run_random(10);
    reset_all();
    write_percent   = 70;
    rewrite_percent = 60;
    run_random(4000);
    write_percent   = 20;
    rewrite_percent = 20;
    run_random(3000);
    empty_queue();

    check(count_issued > 1000, "entries issued");
    check(count_room_low > 0, "queue filled");
    for (int b = 0; b <= int'(BlockInstall); b++) begin
      blocker_e kind;
      kind = blocker_e'(b);
      $display("apf_l2_retry_tb: %0d issues after blocker %s", count_wake[b], kind.name());
    end
    $display("apf_l2_retry_tb: %0d written, %0d issued, %0d cycles full, %0d unsure verdicts",
             count_written, count_issued, count_room_low, count_maybe);
    $display("apf_l2_retry_tb: %0d line matches, %0d install matches", count_compare_match,
             count_install_match);
    $display("apf_l2_retry_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_l2_retry_tb failed");
    $finish;
  end

endmodule
