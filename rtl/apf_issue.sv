// Issue queue that picks engine candidates, drops repeats and issues one prefetch a cycle.
module apf_issue
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type IssueT = issue_req_t,
    parameter type FeedbackT = feedback_t
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CANDIDATES
    input  logic  [NumEngines-1:0] cand_valid_i,
    input  cand_t [NumEngines-1:0] cand_i,
    output logic  [NumEngines-1:0] cand_ready_o,

    // SETTINGS
    // Only the flush command, the cap, LLC sampling, age limit and in-flight timeout are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input settings_t settings_i,
    input cmd_t      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // ISSUE
    output logic  issue_valid_o,
    input  logic  issue_ready_i,
    output IssueT issue_o,

    // FEEDBACK
    // Only fill done is acted on, and only its line is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input FeedbackT feedback_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // STATUS
    output logic                          tick_o,
    output logic          [OutstandW-1:0] outstanding_o,
    output issue_events_t                 events_o
);

  localparam int unsigned EngineW = $clog2(NumEngines);
  localparam int unsigned NumConf = 2 ** ConfW;
  localparam int unsigned RecentEntries = Cfg.RecentEntries;
  localparam int unsigned RecentSlots = RecentEntries + 1;
  localparam int unsigned RecentW = $clog2(RecentSlots);
  localparam logic [RecentW-1:0] RecentLast = RecentW'(RecentSlots - 1);
  localparam int unsigned SlotW = (Cfg.InflightEntries > 1) ? $clog2(Cfg.InflightEntries) : 1;
  localparam int unsigned AgeOutW = $clog2(Cfg.PendingEntries + 1);
  localparam int unsigned LlcCountW = 2 ** SampleShiftW - 1;  // shifts up to 7
  localparam logic [OutstandW-1:0] TableEntries = OutstandW'(Cfg.InflightEntries);

  if (AgeOutW > $bits(events_o.queue_age_out)) begin : g_bad_pending
    $error("apf_issue: the age-out event is too narrow for the pending queue");
  end

  if (RecentEntries < 1) begin : g_bad_recent
    $error("apf_issue needs at least one recent-issue entry");
  end

  logic flush;
  assign flush = cmd_i.flush;

  // TICK
  logic [TickW-1:0] tick_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + TickW'(1);
    end
  end

  assign tick_o = tick_count_q == TickW'(TickCycles - 1);

  // PICK
  // Each confidence level is decoded on its own, and the highest level with a
  // candidate supplies the contenders.
  logic [NumConf-1:0][NumEngines-1:0] at_level;
  logic [NumEngines-1:0] contend;
  logic [NumEngines-1:0][NumEngines-1:0] ahead;  // [e][f] set when f precedes e in the rotation
  logic [NumEngines-1:0] grant;
  logic [EngineW-1:0] grant_index;
  logic [EngineW-1:0] last_grant_q;
  cand_t pick_d;

  always_comb begin
    for (int c = 0; c < NumConf; c++) begin
      for (int e = 0; e < NumEngines; e++) begin
        at_level[c][e] = cand_valid_i[e] && cand_i[e].conf == ConfW'(c);
      end
    end
    contend = '0;
    for (int c = 0; c < NumConf; c++) begin
      if (|at_level[c]) begin
        contend = at_level[c];
      end
    end
  end

  // Round robin among the contenders, starting after the last grant. The
  // rotation order depends on the last grant only, so it is settled before
  // the candidates arrive.
  always_comb begin
    logic [EngineW-1:0] distance_e;
    logic [EngineW-1:0] distance_f;
    for (int e = 0; e < NumEngines; e++) begin
      distance_e = EngineW'(e) - last_grant_q - EngineW'(1);
      for (int f = 0; f < NumEngines; f++) begin
        distance_f  = EngineW'(f) - last_grant_q - EngineW'(1);
        ahead[e][f] = distance_f < distance_e;
      end
    end
  end

  always_comb begin
    grant       = '0;
    grant_index = last_grant_q;
    for (int e = 0; e < NumEngines; e++) begin
      grant[e] = contend[e] && !(|(contend & ahead[e]));
      if (grant[e]) begin
        grant_index = EngineW'(e);
      end
    end
  end

  always_comb begin
    pick_d = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (grant[e]) begin
        pick_d = cand_i[e];
      end
    end
  end

  assign cand_ready_o = grant;

  // PICK REGISTER
  // A candidate taken in a flush cycle is discarded with the rest.
  logic  pick_valid_q;
  cand_t pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      last_grant_q <= '0;
    end else begin
      pick_valid_q <= |grant && !flush;
      if (|grant) begin
        last_grant_q <= grant_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      pick_q <= pick_d;
    end
  end

  // RECENT-ISSUE FILTER
  // The ring has one slot more than the filter holds. The slot under the
  // pointer is never valid and takes the line being loaded in every cycle, so
  // the line write does not wait for the load decision.
  logic [RecentSlots-1:0] recent_valid_q;
  logic [RecentSlots-1:0][LineW-1:0] recent_line_q;
  logic [RecentW-1:0] recent_ptr_q;
  logic [RecentW-1:0] recent_next;
  logic recent_hit;

  always_comb begin
    recent_hit = 1'b0;
    for (int i = 0; i < RecentSlots; i++) begin
      recent_hit = recent_hit || (recent_valid_q[i] && recent_line_q[i] == pick_q.line);
    end
  end

  // IN-FLIGHT TABLE
  logic inflight_hit;
  logic [OutstandW-1:0] allocated;
  logic [SlotW-1:0] alloc_slot;
  logic load;
  logic [LineW-1:0] load_line;
  logic handshake;
  logic [SlotW-1:0] out_slot_q;
  logic fill_q;
  logic [LineW-1:0] fill_line_q;
  logic spurious;
  logic [OutstandW-1:0] timeout;

  apf_inflight #(
      .Cfg(Cfg)
  ) u_inflight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick_o),
      .flush_i      (flush),
      .timeout_i    (settings_i.inflight_timeout),
      .check_line_i (pick_q.line),
      .check_hit_o  (inflight_hit),
      .count_o      (allocated),
      .alloc_i      (load),
      .alloc_line_i (load_line),
      .alloc_slot_o (alloc_slot),
      .accept_i     (handshake),
      .accept_slot_i(out_slot_q),
      .fill_i       (fill_q),
      .fill_line_i  (fill_line_q),
      .spurious_o   (spurious),
      .timeout_o    (timeout)
  );

  // PENDING QUEUE
  logic pend_hit;
  logic merge;
  logic insert;
  logic pend_full;
  logic [ConfW-1:0] victim_conf;
  engine_e victim_source;
  logic head_valid;
  logic [LineW-1:0] head_line;
  logic [ConfW-1:0] head_conf;
  fill_e head_fill;
  engine_e head_source;
  logic pop;
  logic [AgeOutW-1:0] age_out;

  apf_pending #(
      .Cfg(Cfg)
  ) u_pending (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tick_o),
      .flush_i        (flush),
      .age_limit_i    (settings_i.age_limit),
      .cand_line_i    (pick_q.line),
      .cand_conf_i    (pick_q.conf),
      .cand_fill_i    (pick_q.fill),
      .cand_source_i  (pick_q.source),
      .hit_o          (pend_hit),
      .merge_i        (merge),
      .insert_i       (insert),
      .full_o         (pend_full),
      .victim_conf_o  (victim_conf),
      .victim_source_o(victim_source),
      .head_valid_o   (head_valid),
      .head_line_o    (head_line),
      .head_conf_o    (head_conf),
      .head_fill_o    (head_fill),
      .head_source_o  (head_source),
      .pop_i          (pop),
      .age_out_o      (age_out)
  );

  // CHECK
  logic in_region;
  logic region_ok;
  logic check_pass;
  logic fresh;
  logic out_valid_q;
  logic out_free;
  logic token_free;
  logic load_ready;
  logic bypass;
  logic enqueue;
  logic higher;
  logic replace;
  logic full_drop;

  assign in_region = same_region(pick_q.line, pick_q.trigger_line, pick_q.region_2m);
  assign region_ok = pick_q.no_limit || in_region;
  assign check_pass = pick_valid_q && !flush && region_ok && !recent_hit && !inflight_hit;
  assign merge = check_pass && pend_hit;
  assign fresh = check_pass && !pend_hit;

  assign out_free = !out_valid_q || issue_ready_i;
  assign token_free = allocated < settings_i.cap && allocated < TableEntries;
  assign load_ready = out_free && token_free && !flush;
  assign pop = load_ready && head_valid;
  assign bypass = load_ready && !head_valid && fresh;
  assign load = pop || bypass;

  assign enqueue = fresh && !bypass;
  assign higher = pick_q.conf > victim_conf;
  assign insert = enqueue && (!pend_full || higher);
  assign replace = enqueue && pend_full && higher;
  assign full_drop = enqueue && pend_full && !higher;

  // LOAD AND LLC SAMPLING
  logic [ConfW-1:0] load_conf;
  engine_e load_source;
  fill_e load_fill_asked;
  fill_e load_fill;
  logic [NumEngines-1:0][LlcCountW-1:0] llc_count_q;  // LLC-only loads of each engine
  logic [LlcCountW-1:0] sample_mask;
  logic [NumEngines-1:0] sample_due;
  logic sampled;

  // A load pops exactly when the queue has a head, so the head valid bit
  // selects the load data and issue_ready_i stays out of the data path.
  assign load_line       = head_valid ? head_line : pick_q.line;
  assign load_conf       = head_valid ? head_conf : pick_q.conf;
  assign load_source     = head_valid ? head_source : pick_q.source;
  assign load_fill_asked = head_valid ? head_fill : pick_q.fill;

  assign sample_mask     = ~({LlcCountW{1'b1}} << settings_i.llc_sample);

  // Each engine's own count is compared ahead of the source select, so only a
  // single-bit mux follows the load source.
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      sample_due[e] = (llc_count_q[e] & sample_mask) == '0;
    end
  end

  assign sampled   = settings_i.llc_sample != '0 && sample_due[load_source];
  assign load_fill = (load_fill_asked == FillLlc && !sampled) ? FillLlc : FillL2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llc_count_q <= '0;
    end else if (flush) begin
      llc_count_q <= '0;
    end else if (load && load_fill_asked == FillLlc) begin
      llc_count_q[load_source] <= llc_count_q[load_source] + LlcCountW'(1);
    end
  end

  // OUTPUT REGISTER
  IssueT out_q;

  assign handshake = out_valid_q && issue_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (issue_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q.line   <= load_line;
      out_q.fill   <= load_fill;
      out_q.source <= load_source;
      out_q.conf   <= load_conf;
      out_slot_q   <= alloc_slot;
    end
  end

  assign issue_valid_o = out_valid_q;
  assign issue_o       = out_q;

  // RECENT-ISSUE FILTER WRITE
  // A load validates the slot under the pointer and drops the oldest line,
  // whose slot becomes the next free one.
  assign recent_next   = (recent_ptr_q == RecentLast) ? '0 : recent_ptr_q + RecentW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_ptr_q   <= '0;
    end else if (flush) begin
      recent_valid_q <= '0;
      recent_ptr_q   <= '0;
    end else if (load) begin
      recent_valid_q[recent_ptr_q] <= 1'b1;
      recent_valid_q[recent_next]  <= 1'b0;
      recent_ptr_q                 <= recent_next;
    end
  end

  always_ff @(posedge clk_i) begin
    recent_line_q[recent_ptr_q] <= load_line;
  end

  // FEEDBACK REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= feedback_i.valid && feedback_i.kind == FbFillDone;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_line_q <= feedback_i.line;
  end

  // EVENTS
  always_comb begin
    events_o = '0;
    for (int e = 0; e < NumEngines; e++) begin
      events_o.issued[e]          = handshake && out_q.source == engine_e'(e);
      events_o.queue_full_drop[e] = full_drop && pick_q.source == engine_e'(e);
      events_o.queue_replace[e]   = replace && victim_source == engine_e'(e);
    end
    events_o.queue_age_out = $bits(events_o.queue_age_out)'(age_out);
    events_o.spurious      = spurious;
    events_o.timeout       = timeout;
  end

  assign outstanding_o = allocated;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic load_in_recent;

  always_comb begin
    load_in_recent = 1'b0;
    for (int i = 0; i < RecentSlots; i++) begin
      load_in_recent = load_in_recent || (recent_valid_q[i] && recent_line_q[i] == load_line);
    end
  end

  logic stalled;
  assign stalled = issue_valid_o && !issue_ready_i;

  a_issue_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> issue_valid_o && $stable(
      issue_o
  ));

  a_load_below_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load |-> allocated < settings_i.cap && allocated < TableEntries);

  a_allocated_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocated <= TableEntries);

  a_recent_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !recent_valid_q[recent_ptr_q]);

  int recent_used;
  assign recent_used = $countones(recent_valid_q);

  a_recent_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recent_used <= RecentEntries);

  a_load_not_recent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !load_in_recent);

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand_ready_o));

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cand_ready_o & ~cand_valid_i) == '0);

  a_grant_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |cand_valid_i |-> |cand_ready_o);

  // Every picked candidate is settled in its check cycle: dropped, merged,
  // loaded or written into the queue. Only the last can wait, and the queue
  // bounds that wait by the age limit.
  a_check_settles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_valid_q && !flush |-> !region_ok || recent_hit || inflight_hit ||
                   merge || bypass || insert || full_drop);

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop && bypass));

  a_pop_with_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> pop == head_valid);

  // Only the load's own engine advances its LLC-sampling count
  for (genvar e = 0; e < NumEngines; e++) begin : g_llc_checks
    a_llc_count_own :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !flush && !(load && load_fill_asked == FillLlc && load_source == engine_e'(e))
                     |=> $stable(
        llc_count_q[e]
    ));
  end

  a_llc_sample_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load && load_fill_asked == FillLlc && settings_i.llc_sample != '0 &&
                   sample_due[load_source] |-> load_fill == FillL2);

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({events_o, issue_valid_o}));
`endif

endmodule
