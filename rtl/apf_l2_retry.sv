// Retry queue of one L2 bank, each entry waiting on its recorded blocker.
module apf_l2_retry
  import apf_pkg::LineW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type ReqT = l2_req_t,
    localparam int unsigned Entries = Cfg.RetryWaiting + PipeStages,
    localparam int unsigned RetryW = $clog2(Entries),
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned MshrW = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1,
    localparam int unsigned WbW = (Cfg.WbEntries > 1) ? $clog2(Cfg.WbEntries) : 1,
    localparam int unsigned BlockerW = (MshrW > WbW) ? ((MshrW > RetryW) ? MshrW : RetryW) :
                                       ((WbW > RetryW) ? WbW : RetryW)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // RESERVE
    // An op from a port reserves an entry at A and holds it to the end of its F.
    input  logic reserve_i,
    output logic room_o,     // an entry neither valid nor reserved

    // ISSUE
    // Oldest eligible entry. An install is passed over while an install of its set is in R or C.
    input  logic [       1:0]           busy_set_valid_i,
    input  logic [       1:0][SetW-1:0] busy_set_i,
    output logic                        issue_valid_o,
    output logic [RetryW-1:0]           issue_index_o,
    output op_e                         issue_op_o,        // read, write-back or install
    output logic [ PortW-1:0]           issue_port_o,
    output ReqT                         issue_req_o,
    input  logic                        issue_i,           // marked in the pipeline at A

    // COMPARE
    // Line of the op in C. The result covers the writes of the ops in D, E and F, the one in D in
    // the same cycle.
    input  logic [ LineW-1:0] compare_line_i,
    output logic              compare_match_o,         // waiting or in the pipeline
    output logic              compare_install_o,       // a write-back install in the pipeline
    output logic [RetryW-1:0] compare_install_index_o,

    // UPDATE
    // Decided by the op in D, made at the end of its F with the request carried to F
    input logic                         update_valid_i,
    input retry_update_e                update_op_i,
    input logic          [  RetryW-1:0] update_index_i,          // own entry of a queue op
    input logic          [   LineW-1:0] update_line_i,
    input blocker_e                     update_blocker_i,
    input logic          [BlockerW-1:0] update_blocker_index_i,
    input op_e                          write_op_i,              // in F
    input logic          [   PortW-1:0] write_port_i,            // in F
    input ReqT                          write_req_i,             // in F

    // BLOCKERS
    input logic [    Cfg.Mshrs-1:0]            mshr_valid_i,
    input logic [    Cfg.Mshrs-1:0][LineW-1:0] mshr_line_i,
    input logic                                mshr_any_free_i,
    input logic [Cfg.WbEntries-1:0]            wb_valid_i,
    input logic [Cfg.WbEntries-1:0][LineW-1:0] wb_line_i,
    input logic                                wb_room_i,        // an entry and a data slot

    // STATUS
    output logic empty_o
);

  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned BankW = $clog2(Cfg.Banks);
  localparam int unsigned NumBusySets = 2;  // installs in R and C

  if (Cfg.Mshrs < 2 || Cfg.WbEntries < 2) begin : g_bad_sizes
    $error("apf_l2_retry needs at least two MSHRs and two write-back entries");
  end

  function automatic logic [SetW-1:0] set_of(input logic [LineW-1:0] line);
    return SetW'(l2_set(line, BankW, SetW));
  endfunction

  // An entry issues again as it was written, except that a write-back written with no blocker
  // has missed and issues as an install.
  function automatic op_e queued_op(input op_e op, input blocker_e blocker);
    if (op == OpRead) return OpRead;
    if (op == OpInstall || blocker == BlockNone) return OpInstall;
    return OpWriteBack;
  endfunction

  // ENTRIES
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] in_pipe_q;
  logic [Entries-1:0][Entries-1:0] older_q;  // [i][j] set when entry i was written before j
  logic [Entries-1:0][LineW-1:0] line_q;
  op_e [Entries-1:0] op_q;
  blocker_e [Entries-1:0] blocker_q;
  logic [Entries-1:0][BlockerW-1:0] blocker_index_q;
  logic [Entries-1:0][PortW-1:0] port_q;
  ReqT [Entries-1:0] req_q;
  logic [CountW-1:0] reserved_q;

  // UPDATES IN E AND F
  // Stage 0 is the op in E and stage 1 the op in F.
  localparam int unsigned Held = 2;

  typedef struct packed {
    logic                valid;
    retry_update_e       op;
    logic [RetryW-1:0]   index;
    logic [LineW-1:0]    line;
    blocker_e            blocker;
    logic [BlockerW-1:0] blocker_index;
  } update_t;

  update_t update_d;
  update_t [Held-1:0] update_q;
  update_t finish;

  assign update_d = '{
          valid: update_valid_i,
          op: update_op_i,
          index: update_index_i,
          line: update_line_i,
          blocker: update_blocker_i,
          blocker_index: update_blocker_index_i
      };
  assign finish = update_q[Held-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else begin
      update_q[0] <= update_d;
      for (int s = 1; s < Held; s++) begin
        update_q[s] <= update_q[s-1];
      end
    end
  end

  logic finish_release;
  logic finish_write;
  logic finish_rewrite;
  logic finish_free;

  assign finish_release = finish.valid && (finish.op == RetryRelease || finish.op == RetryWrite);
  assign finish_write   = finish.valid && finish.op == RetryWrite;
  assign finish_rewrite = finish.valid && finish.op == RetryRewrite;
  assign finish_free    = finish.valid && finish.op == RetryFree;

  // ROOM
  logic [CountW-1:0] occupied;

  always_comb begin
    occupied = '0;
    for (int i = 0; i < Entries; i++) begin
      occupied = occupied + CountW'(valid_q[i]);
    end
  end

  assign room_o  = occupied + reserved_q < CountW'(Entries);
  assign empty_o = occupied == '0 && reserved_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CountW'(reserve_i) - CountW'(finish_release);
    end
  end

  // BLOCKERS
  // Eligibility is formed from the current tables in every cycle, so a blocker that went away
  // before its entry was written still lets the entry issue. An install can free its entry
  // before the op that it blocked is written, and that op may then take the same entry, so an
  // entry never waits on itself.
  logic [Entries-1:0] blocker_gone;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic mshr_held;
      logic wb_held;
      logic install_held;
      mshr_held = 1'b0;
      wb_held = 1'b0;
      install_held = 1'b0;
      for (int m = 0; m < Cfg.Mshrs; m++) begin
        if (blocker_index_q[i] == BlockerW'(m) && mshr_valid_i[m] && mshr_line_i[m] == line_q[i])
        begin
          mshr_held = 1'b1;
        end
      end
      for (int w = 0; w < Cfg.WbEntries; w++) begin
        if (blocker_index_q[i] == BlockerW'(w) && wb_valid_i[w] && wb_line_i[w] == line_q[i]) begin
          wb_held = 1'b1;
        end
      end
      for (int r = 0; r < Entries; r++) begin
        if (r != i && blocker_index_q[i] == BlockerW'(r) && valid_q[r] && line_q[r] == line_q[i])
        begin
          install_held = 1'b1;
        end
      end
      unique case (blocker_q[i])
        BlockNone:    blocker_gone[i] = 1'b1;
        BlockMshr:    blocker_gone[i] = !mshr_held;
        BlockWbEntry: blocker_gone[i] = !wb_held;
        BlockInstall: blocker_gone[i] = !install_held;
        BlockNoMshr:  blocker_gone[i] = mshr_any_free_i;
        BlockNoWb:    blocker_gone[i] = wb_room_i;
        default:      blocker_gone[i] = 1'b0;
      endcase
    end
  end

  // An install waits while an install of its set is in R or C
  logic [Entries-1:0] set_busy;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      set_busy[i] = 1'b0;
      for (int k = 0; k < NumBusySets; k++) begin
        if (busy_set_valid_i[k] && busy_set_i[k] == set_of(line_q[i])) begin
          set_busy[i] = 1'b1;
        end
      end
    end
  end

  logic [Entries-1:0] eligible;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      eligible[i] = valid_q[i] && !in_pipe_q[i] && blocker_gone[i]
                    && !(op_q[i] == OpInstall && set_busy[i]);
    end
  end

  // OLDEST ELIGIBLE
  logic [Entries-1:0] select;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      select[i] = eligible[i];
      for (int j = 0; j < Entries; j++) begin
        if (j != i && eligible[j] && older_q[j][i]) begin
          select[i] = 1'b0;
        end
      end
    end
  end

  logic [RetryW-1:0] select_index;
  op_e select_op;
  logic [PortW-1:0] select_port;
  ReqT select_req;

  always_comb begin
    select_index = '0;
    select_op = OpRead;
    select_port = '0;
    select_req = '0;
    for (int i = 0; i < Entries; i++) begin
      if (select[i]) begin
        select_index = RetryW'(i);
        select_op = op_q[i];
        select_port = port_q[i];
        select_req = req_q[i];
      end
    end
  end

  assign issue_valid_o = |eligible;
  assign issue_index_o = select_index;
  assign issue_op_o = select_op;
  assign issue_port_o = select_port;
  assign issue_req_o = select_req;

  // COMPARE
  // A new entry is forwarded from the op that writes it in D, E or F. A free is never forwarded,
  // and an install is seen in the pipeline from its A to the end of its F.
  logic [Entries-1:0] line_match;
  logic [Entries-1:0] install_match;
  logic forward_match;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      line_match[i] = valid_q[i] && line_q[i] == compare_line_i;
      install_match[i] = line_match[i] && in_pipe_q[i] && op_q[i] == OpInstall;
    end
  end

  always_comb begin
    forward_match = update_d.valid && update_d.op == RetryWrite && update_d.line == compare_line_i;
    for (int s = 0; s < Held; s++) begin
      if (update_q[s].valid && update_q[s].op == RetryWrite
          && update_q[s].line == compare_line_i) begin
        forward_match = 1'b1;
      end
    end
  end

  logic [RetryW-1:0] install_index;

  always_comb begin
    install_index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (install_match[i]) begin
        install_index = RetryW'(i);
      end
    end
  end

  assign compare_match_o = |line_match || forward_match;
  assign compare_install_o = |install_match;
  assign compare_install_index_o = install_index;

  // WRITE SLOT
  logic [Entries-1:0] write_slot;

  always_comb begin
    write_slot = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        write_slot    = '0;
        write_slot[i] = 1'b1;
      end
    end
  end

  // CONTROL STATE
  logic [Entries-1:0] written;
  logic [Entries-1:0] rewritten;
  logic [Entries-1:0] freed;
  logic [Entries-1:0] issued;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      written[i] = finish_write && write_slot[i];
      rewritten[i] = finish_rewrite && finish.index == RetryW'(i);
      freed[i] = finish_free && finish.index == RetryW'(i);
      issued[i] = issue_i && select[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      in_pipe_q <= '0;
      older_q <= '0;
      blocker_q <= {Entries{BlockNone}};
      blocker_index_q <= '0;
      op_q <= {Entries{OpRead}};
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (written[i]) begin
          valid_q[i]   <= 1'b1;
          in_pipe_q[i] <= 1'b0;
        end else if (freed[i]) begin
          valid_q[i]   <= 1'b0;
          in_pipe_q[i] <= 1'b0;
        end else if (rewritten[i]) begin
          in_pipe_q[i] <= 1'b0;
        end else if (issued[i]) begin
          in_pipe_q[i] <= 1'b1;
        end

        if (written[i] || rewritten[i]) begin
          blocker_q[i] <= finish.blocker;
          blocker_index_q[i] <= finish.blocker_index;
          op_q[i] <= queued_op(write_op_i, finish.blocker);
        end

        if (written[i]) begin
          for (int j = 0; j < Entries; j++) begin
            older_q[i][j] <= 1'b0;
            if (j != i) begin
              older_q[j][i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // REQUESTS
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (written[i]) begin
        line_q[i] <= finish.line;
        port_q[i] <= write_port_i;
        req_q[i]  <= write_req_i;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reserve_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> room_o);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(occupied) + 32'(reserved_q) <= Entries);

  // No overflow: a port op writes only into the entry it reserved
  a_write_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_release |-> reserved_q != '0 && (finish_write -> write_slot != '0));

  a_own_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_rewrite || finish_free
                   |-> valid_q[finish.index] && in_pipe_q[finish.index]);

  a_issue_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> issue_valid_o);

  a_issue_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o |-> valid_q[issue_index_o] && !in_pipe_q[issue_index_o]);

  a_select_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> $onehot(select));

  a_write_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_write || finish_rewrite |-> write_op_i != OpPrefetch
                   && write_op_i != OpFill && write_op_i != OpDrop && write_op_i != OpWalk);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {room_o, issue_valid_o, compare_match_o, compare_install_o}
  ));

  // Oldest first, checked against write serial numbers kept apart from the age matrix
  int unsigned serial_q;
  int unsigned stamp_q  [Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= 0;
    end else if (finish_write) begin
      serial_q <= serial_q + 1;
      for (int i = 0; i < Entries; i++) begin
        if (write_slot[i]) stamp_q[i] <= serial_q;
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_oldest
    a_oldest_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     issue_valid_o && eligible[i] && RetryW'(i) != issue_index_o
                     |-> stamp_q[i] > stamp_q[issue_index_o]);
  end
`endif

endmodule
