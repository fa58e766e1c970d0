// Issue-queue properties: no duplicate issue, token conservation, region drop and output progress.
module apf_issue_props
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned ReadyBound = 4  // the L2 raises ready within this many cycles (proofs only)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumEngines-1:0] cand_valid_i,
    input cand_t [NumEngines-1:0] cand_i,
    input logic [NumEngines-1:0] cand_ready_o,
    input settings_t settings_i,
    input cmd_t cmd_i,
    input logic issue_valid_o,
    input logic issue_ready_i,
    input issue_req_t issue_o,
    input feedback_t feedback_i,
    input logic [OutstandW-1:0] outstanding_o,
    // Queue state, read only by the induction helpers of the proof
    input logic [Cfg.InflightEntries-1:0] inflight_valid_q,
    input logic [Cfg.InflightEntries-1:0] inflight_accepted_q,
    input logic [Cfg.InflightEntries-1:0][LineW-1:0] inflight_line_q,
    input logic [Cfg.PendingEntries:0] pending_valid_q,  // queue and recent ring with their spare slots
    input logic [Cfg.PendingEntries:0][LineW-1:0] pending_line_q,
    input logic [Cfg.PendingEntries:0][Cfg.PendingEntries:0] pending_older_q,
    input logic [Cfg.RecentEntries:0] recent_valid_q,
    input logic [Cfg.RecentEntries:0][LineW-1:0] recent_line_q,
    input logic [$clog2(Cfg.RecentEntries + 1)-1:0] recent_ptr_q,
    input logic [(Cfg.InflightEntries > 1 ? $clog2(Cfg.InflightEntries) : 1)-1:0] out_slot_q,
    input logic pick_valid_q,
    input cand_t pick_q
);

  localparam int unsigned TableEntries = Cfg.InflightEntries;
  localparam int unsigned HeldSlots = TableEntries + 1;  // one spare slot shows an overflow
  localparam int unsigned RecentEntries = Cfg.RecentEntries;
  localparam int unsigned RecentSlots = RecentEntries + 1;
  localparam int unsigned PendingSlots = Cfg.PendingEntries + 1;
  localparam int unsigned HeldW = $clog2(HeldSlots + 1);
  localparam int unsigned WaitW = $clog2(ReadyBound + 1);

  // PORT EVENTS
  logic handshake;
  logic fill_done;
  logic flush;
  logic valid_q;
  logic handshake_q;
  logic stalled_q;
  issue_req_t request_q;
  logic new_request;

  assign handshake = issue_valid_o && issue_ready_i;
  assign fill_done = feedback_i.valid && feedback_i.kind == FbFillDone;
  assign flush = cmd_i.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      handshake_q <= 1'b0;
      stalled_q   <= 1'b0;
    end else begin
      valid_q     <= issue_valid_o;
      handshake_q <= handshake;
      stalled_q   <= issue_valid_o && !issue_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    request_q <= issue_o;
  end

  // A request is new when valid rises or follows a taken request
  assign new_request = issue_valid_o && (!valid_q || handshake_q);

  // L2 SHADOW
  // Lines that the L2 has taken and not yet reported as filled. A flush makes
  // the L2 drop them, except a request taken in the flush cycle.
  logic [HeldSlots-1:0] held_valid_q;
  logic [HeldSlots-1:0][LineW-1:0] held_line_q;
  logic [HeldSlots-1:0] fill_match;
  logic [HeldSlots-1:0] fill_select;
  logic [HeldSlots-1:0] take_select;
  logic fill_held;
  logic fill_held_q;
  logic overflow_q;
  logic [HeldW-1:0] held_count;

  always_comb begin
    fill_select = '0;
    take_select = '0;
    held_count  = '0;
    for (int i = 0; i < HeldSlots; i++) begin
      fill_match[i] = held_valid_q[i] && held_line_q[i] == feedback_i.line;
      held_count = held_count + HeldW'(held_valid_q[i]);
    end
    for (int i = HeldSlots - 1; i >= 0; i--) begin
      if (fill_done && fill_match[i]) begin
        fill_select    = '0;
        fill_select[i] = 1'b1;
      end
      if (!held_valid_q[i]) begin
        take_select    = '0;
        take_select[i] = 1'b1;
      end
    end
  end

  assign fill_held = |fill_select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      fill_held_q  <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      fill_held_q <= fill_held;
      if (handshake && take_select == '0) begin
        overflow_q <= 1'b1;
      end
      for (int i = 0; i < HeldSlots; i++) begin
        if (handshake && take_select[i]) begin
          held_valid_q[i] <= 1'b1;
        end else if (fill_select[i] || flush) begin
          held_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < HeldSlots; i++) begin
      if (handshake && take_select[i]) begin
        held_line_q[i] <= issue_o.line;
      end
    end
  end

  // RECENT LOADS
  // The last RecentEntries requests loaded into the output register, newest first.
  logic [RecentEntries-1:0] loaded_valid_q;
  logic [RecentEntries-1:0][LineW-1:0] loaded_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_valid_q <= '0;
    end else if (flush) begin
      loaded_valid_q <= '0;
    end else if (new_request) begin
      loaded_valid_q <= {loaded_valid_q, 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_request) begin
      loaded_line_q <= {loaded_line_q, issue_o.line};
    end
  end

  logic line_held;
  logic line_recent;

  always_comb begin
    line_held   = 1'b0;
    line_recent = 1'b0;
    for (int i = 0; i < HeldSlots; i++) begin
      line_held = line_held || (held_valid_q[i] && held_line_q[i] == issue_o.line);
    end
    for (int i = 0; i < RecentEntries; i++) begin
      line_recent = line_recent || (loaded_valid_q[i] && loaded_line_q[i] == issue_o.line);
    end
  end

`ifdef FORMAL
  // WATCHED LINE
  // The proof checks one arbitrary fixed line, which stands for every line
  // and keeps the solver away from comparing whole shadow tables.
  localparam int unsigned SinceW = $clog2(RecentEntries + 1);
  logic [LineW-1:0] dup_line_q;
  logic dup_held_q;
  logic dup_recent_q;
  logic [SinceW-1:0] dup_since_q;
  logic dup_new;

  assign dup_new = new_request && issue_o.line == dup_line_q;

  always_ff @(posedge clk_i) begin
    dup_line_q <= dup_line_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dup_held_q   <= 1'b0;
      dup_recent_q <= 1'b0;
      dup_since_q  <= '0;
    end else begin
      if (handshake && issue_o.line == dup_line_q) begin
        dup_held_q <= 1'b1;
      end else if ((fill_done && feedback_i.line == dup_line_q) || flush) begin
        dup_held_q <= 1'b0;
      end
      if (flush) begin
        dup_recent_q <= 1'b0;
      end else if (dup_new) begin
        dup_recent_q <= 1'b1;
        dup_since_q  <= '0;
      end else if (new_request) begin
        dup_since_q <= dup_since_q + 1'b1;
        if (32'(dup_since_q) + 1 >= RecentEntries) begin
          dup_recent_q <= 1'b0;
        end
      end
    end
  end
`endif

  // TOKENS
  logic [OutstandW-1:0] outstanding_q;
  logic [OutstandW-1:0] cap_q;
  logic [OutstandW+1:0] accounted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      cap_q         <= '0;
    end else begin
      outstanding_q <= outstanding_o;
      cap_q         <= settings_i.cap;
    end
  end

  assign accounted = (OutstandW + 2)'(held_count) + (OutstandW + 2)'(issue_valid_o);

  // OUT-OF-REGION LINE
  // A watched line is proposed only outside its trigger's region, so it is never issued.
  // Simulation watches the line of the first candidate after reset when that one is
  // outside its region, and stops when the line is later proposed inside one.
  logic [LineW-1:0] watch_line_q;
  logic watch_armed_q;
  logic [NumEngines-1:0] taken_outside;
  logic [NumEngines-1:0] taken_inside;
  logic [LineW-1:0] pick_line_next;
  logic first_taken_q;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      taken_outside[e] = cand_valid_i[e] && cand_ready_o[e] && !cand_i[e].no_limit &&
          !same_region(cand_i[e].line, cand_i[e].trigger_line, cand_i[e].region_2m);
      taken_inside[e] = cand_valid_i[e] && cand_ready_o[e] && !taken_outside[e];
    end
    pick_line_next = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (cand_ready_o[e]) pick_line_next = cand_i[e].line;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    watch_line_q <= watch_line_q;
  end
  assign watch_armed_q = 1'b1;
  assign first_taken_q = 1'b1;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      first_taken_q <= 1'b0;
      watch_line_q  <= '0;
    end else begin
      if (|(cand_valid_i & cand_ready_o)) begin
        first_taken_q <= 1'b1;
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (!first_taken_q && taken_outside[e]) begin
          watch_armed_q <= 1'b1;
          watch_line_q  <= cand_i[e].line;
        end
        if (first_taken_q && taken_inside[e] && cand_i[e].line == watch_line_q) begin
          watch_armed_q <= 1'b0;
        end
      end
    end
  end
`endif

  // OUTPUT WAIT
  // Cycles with ready low while valid is high, and cycles since the request was loaded
  logic [WaitW-1:0] ready_wait_q;
  logic [WaitW-1:0] request_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q  <= '0;
      request_age_q <= '0;
    end else begin
      if (issue_valid_o && !issue_ready_i) begin
        ready_wait_q <= (ready_wait_q == WaitW'(ReadyBound)) ? ready_wait_q : ready_wait_q + 1'b1;
      end else begin
        ready_wait_q <= '0;
      end
      if (handshake || !issue_valid_o) begin
        request_age_q <= '0;
      end else if (request_age_q != WaitW'(ReadyBound)) begin
        request_age_q <= request_age_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  // L2 contract
  always_comb begin
    if (rst_ni) begin
      if (fill_done) assume (|fill_match);
      if (fill_done && feedback_i.line == dup_line_q) assume (dup_held_q);
      if (flush) assume (held_valid_q == '0 && !dup_held_q);
      assume (ready_wait_q < WaitW'(ReadyBound - 1) || issue_ready_i || !issue_valid_o);
      for (int e = 0; e < NumEngines; e++) begin
        if (cand_valid_i[e] && cand_i[e].line == watch_line_q) begin
          assume (!cand_i[e].no_limit &&
                  !same_region(cand_i[e].line, cand_i[e].trigger_line, cand_i[e].region_2m));
        end
      end
    end
  end

  // Induction helpers. They tie the watched lines to the queue state: a held
  // or just-loaded line is in flight, a recent one is in the recent-issue
  // filter, and a pending line is in neither.
  localparam int unsigned PtrW = $bits(recent_ptr_q);
  logic dup_recent_next;
  logic [SinceW-1:0] dup_since_next;
  logic [PtrW-1:0] dup_slot;
  logic [Cfg.InflightEntries-1:0] flight_dup;
  logic [PendingSlots-1:0] pend_dup;
  logic [PendingSlots-1:0] pend_region;
  logic [Cfg.InflightEntries-1:0] flight_region;
  logic [RecentSlots-1:0] recent_dup;
  logic out_dup;
  logic [12:0] helpers_ok;
  logic [$clog2(PendingSlots + 1)-1:0] pend_count;
  logic [OutstandW-1:0] flight_count;
  logic [Cfg.InflightEntries-1:0] flight_unaccepted;

  always_comb begin
    dup_recent_next = dup_recent_q;
    dup_since_next  = dup_since_q;
    if (flush) begin
      dup_recent_next = 1'b0;
    end else if (dup_new) begin
      dup_recent_next = 1'b1;
      dup_since_next  = '0;
    end else if (new_request) begin
      dup_since_next = dup_since_q + 1'b1;
      if (32'(dup_since_q) + 1 >= RecentEntries) dup_recent_next = 1'b0;
    end
    dup_slot = PtrW'((32'(recent_ptr_q) + 2 * RecentSlots - 1 - 32'(dup_since_next)) % RecentSlots);
    for (int i = 0; i < Cfg.InflightEntries; i++) begin
      flight_dup[i] = inflight_valid_q[i] && inflight_line_q[i] == dup_line_q;
      flight_region[i] = inflight_valid_q[i] && inflight_line_q[i] == watch_line_q;
    end
    for (int i = 0; i < PendingSlots; i++) begin
      pend_dup[i] = pending_valid_q[i] && pending_line_q[i] == dup_line_q;
      pend_region[i] = pending_valid_q[i] && pending_line_q[i] == watch_line_q;
    end
    for (int i = 0; i < RecentSlots; i++) begin
      recent_dup[i] = recent_valid_q[i] && recent_line_q[i] == dup_line_q;
    end
    out_dup = issue_valid_o && issue_o.line == dup_line_q;
    helpers_ok = '1;
    if (dup_held_q && (flight_dup & inflight_accepted_q) == '0) helpers_ok[0] = 1'b0;
    if (out_dup && (flight_dup & ~inflight_accepted_q) == '0) helpers_ok[1] = 1'b0;
    if (!flush && dup_recent_next && !recent_dup[dup_slot]) helpers_ok[2] = 1'b0;
    if (32'(dup_since_q) >= RecentEntries && dup_recent_q) helpers_ok[3] = 1'b0;
    if (pend_dup != '0 && (flight_dup != '0 || recent_dup != '0 || out_dup)) helpers_ok[4] = 1'b0;
    if ((pend_dup & (pend_dup - 1'b1)) != '0 || (flight_dup & (flight_dup - 1'b1)) != '0)
      helpers_ok[5] = 1'b0;
    if (pend_region != '0 || flight_region != '0) helpers_ok[6] = 1'b0;
    flight_count = '0;
    for (int i = 0; i < Cfg.InflightEntries; i++) begin
      flight_count = flight_count + OutstandW'(inflight_valid_q[i]);
      flight_unaccepted[i] = inflight_valid_q[i] && !inflight_accepted_q[i];
    end
    if (flight_count > outstanding_o) helpers_ok[9] = 1'b0;
    if (flight_unaccepted != (issue_valid_o ? (Cfg.InflightEntries)'(1) << out_slot_q : '0)) begin
      helpers_ok[10] = 1'b0;
    end
    if (32'(recent_ptr_q) >= RecentSlots || recent_valid_q[recent_ptr_q]) helpers_ok[11] = 1'b0;
    pend_count = '0;
    for (int i = 0; i < PendingSlots; i++) begin
      pend_count = pend_count + $bits(pend_count)'(pending_valid_q[i]);
    end
    if (32'(pend_count) > Cfg.PendingEntries) helpers_ok[12] = 1'b0;
    for (int i = 0; i < PendingSlots; i++) begin
      for (int j = 0; j < PendingSlots; j++) begin
        if (i != j && pending_valid_q[i] && pending_valid_q[j] &&
            pending_older_q[i][j] == pending_older_q[j][i]) begin
          helpers_ok[7] = 1'b0;
        end
      end
    end
    if (pick_valid_q && pick_q.line == watch_line_q && (pick_q.no_limit || same_region(
            pick_q.line, pick_q.trigger_line, pick_q.region_2m
        ))) begin
      helpers_ok[8] = 1'b0;
    end
  end

  // Token helpers: the in-flight table holds the output register's request
  // and every line that the L2 holds, plus a fill done still in the pipeline.
  logic [4:0] token_ok;
  logic [OutstandW-1:0] accepted_count;

  always_comb begin
    token_ok = '1;
    accepted_count = '0;
    for (int i = 0; i < Cfg.InflightEntries; i++) begin
      accepted_count = accepted_count + OutstandW'(inflight_valid_q[i] && inflight_accepted_q[i]);
    end
    if (flight_count != outstanding_o) token_ok[0] = 1'b0;
    if (issue_valid_o && inflight_line_q[out_slot_q] != issue_o.line) token_ok[4] = 1'b0;
    if (32'(accepted_count) != 32'(held_count) + 32'(fill_held_q)) token_ok[1] = 1'b0;
    for (int h = 0; h < HeldSlots; h++) begin
      logic found;
      found = 1'b0;
      for (int i = 0; i < Cfg.InflightEntries; i++) begin
        found = found || (inflight_valid_q[i] && inflight_accepted_q[i] &&
            inflight_line_q[i] == held_line_q[h]);
      end
      if (held_valid_q[h] && !found) token_ok[2] = 1'b0;
      for (int g = h + 1; g < HeldSlots; g++) begin
        if (held_valid_q[h] && held_valid_q[g] && held_line_q[h] == held_line_q[g])
          token_ok[3] = 1'b0;
      end
    end
  end

  // The duplicate proof shows that no two in-flight entries hold one line,
  // and the token proof takes that as given.
`ifdef APF_UNIQUE_FLIGHT
  always_comb begin
    for (int i = 0; i < Cfg.InflightEntries; i++) begin
      for (int j = i + 1; j < Cfg.InflightEntries; j++) begin
        if (rst_ni && inflight_valid_q[i] && inflight_valid_q[j]) begin
          assume (inflight_line_q[i] != inflight_line_q[j]);
        end
      end
    end
  end
`endif

  for (genvar k = 0; k < $bits(token_ok); k++) begin : g_token_helper
    f_token_helper :
    assert property (@(posedge clk_i) !rst_ni || token_ok[k]);
  end

  for (genvar k = 0; k < $bits(helpers_ok); k++) begin : g_helper
    f_helper :
    assert property (@(posedge clk_i) !rst_ni || helpers_ok[k]);
  end

  // Reachability: the watched line is issued again after its fill, the table
  // fills up, and a watched out-of-region candidate is taken.
  logic dup_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dup_issued_q <= 1'b0;
    end else if (dup_new) begin
      dup_issued_q <= 1'b1;
    end
  end

  c_reissue :
  cover property (@(posedge clk_i) rst_ni && dup_new && dup_issued_q);

  c_table_full :
  cover property (@(posedge clk_i) rst_ni && 32'(outstanding_o) == TableEntries);

  c_outside_taken :
  cover property (@(posedge clk_i) rst_ni && |taken_outside && watch_line_q == pick_line_next);

  f_no_duplicate :
  assert property (@(posedge clk_i) !rst_ni || !dup_new || !(dup_held_q || dup_recent_q));

  f_load_below_cap :
  assert property (@(posedge clk_i) !rst_ni || !new_request ||
                   (outstanding_q < cap_q && 32'(outstanding_q) < TableEntries));

  f_outstanding_bound :
  assert property (@(posedge clk_i) !rst_ni || (32'(outstanding_o) <= TableEntries && !overflow_q));

  f_tokens_conserved :
  assert property (@(posedge clk_i) !rst_ni || ((OutstandW + 2)'(outstanding_o) >= accounted &&
                   (OutstandW + 2)'(outstanding_o) <= accounted + (OutstandW + 2)'(fill_held_q)));

  f_out_of_region :
  assert property (@(posedge clk_i) !rst_ni || !watch_armed_q ||
                   !(issue_valid_o && issue_o.line == watch_line_q));

  f_output_hold :
  assert property (@(posedge clk_i) !rst_ni || !stalled_q || (issue_valid_o && issue_o == request_q));

  f_output_taken :
  assert property (@(posedge clk_i) !rst_ni || request_age_q < WaitW'(ReadyBound));
`else
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o && (!$past(
      issue_valid_o
  ) || $past(
      handshake
  )) |-> !line_held && !line_recent);

  a_load_below_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_request |-> $past(
      outstanding_o
  ) < $past(
      settings_i.cap
  ) && 32'($past(
      outstanding_o
  )) < TableEntries);

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(outstanding_o) <= TableEntries && !overflow_q);

  a_tokens_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ##1 (OutstandW + 2)'(outstanding_o) - accounted == '0 ||
                   (OutstandW + 2)'(outstanding_o) - accounted == (OutstandW + 2)'($past(
      fill_held
  )));

  a_out_of_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watch_armed_q && issue_valid_o |-> issue_o.line != watch_line_q);

  a_output_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_o
  ));

  a_output_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handshake |=> !issue_valid_o || issue_o.line != $past(
      issue_o.line
  ));
`endif

endmodule
