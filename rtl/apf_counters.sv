// Saturating event counters of the prefetch engine, per engine and global.
module apf_counters
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumEngineCounters = 9,
    parameter int unsigned NumGlobalCounters = 8
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input train_events_t train_events_i,
    input burst_events_t [NumEngines-1:0] burst_events_i,
    input issue_events_t issue_events_i,
    input fb_events_t fb_events_i,
    input table_events_t [NumEngines-1:0] table_events_i,
    output logic [NumEngines-1:0][NumEngineCounters-1:0][CounterW-1:0] engine_count_o,
    output logic [NumGlobalCounters-1:0][CounterW-1:0] global_count_o
);

  localparam int unsigned TimeoutW = $clog2(Cfg.InflightEntries + 1);
  localparam int unsigned AgeOutCountW = $clog2(Cfg.PendingEntries + 1);
  localparam int unsigned DropW = 3;  // intake and sweep drops, up to 4 a cycle
  localparam int unsigned IncW = (TimeoutW > AgeOutCountW) ?
      ((TimeoutW > DropW) ? TimeoutW : DropW) : ((AgeOutCountW > DropW) ? AgeOutCountW : DropW);

  if (Cfg.InflightEntries > MaxInflight || Cfg.PendingEntries > MaxPending) begin : g_bad_tables
    $error("apf_counters takes at most MaxInflight in-flight and MaxPending pending entries");
  end

  function automatic logic [CounterW-1:0] saturating_add(input logic [CounterW-1:0] count,
                                                         input logic [IncW-1:0] increment);
    logic [CounterW:0] sum;
    sum = {1'b0, count} + (CounterW + 1)'(increment);
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // INCREMENTS IN REGISTER ORDER
  // Events are registered once, so that no event logic sits in front of a counter add.
  logic [NumGlobalCounters-1:0][IncW-1:0] global_increment;
  logic [NumGlobalCounters-1:0][IncW-1:0] global_increment_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_increment_q <= '0;
    end else begin
      global_increment_q <= global_increment;
    end
  end

  always_comb begin
    global_increment    = '0;
    global_increment[0] = IncW'(train_events_i.demand);
    global_increment[1] = IncW'(train_events_i.filtered);
    global_increment[2] = IncW'(fb_events_i.pollution_hit);
    global_increment[3] = IncW'(issue_events_i.spurious);
    global_increment[4] = IncW'(issue_events_i.timeout);
    global_increment[5] = IncW'(issue_events_i.queue_age_out);
    global_increment[6] = IncW'(train_events_i.epoch);
    for (int e = 0; e < NumEngines; e++) begin
      global_increment[7] += IncW'(table_events_i[e].pattern_drop);
    end
  end

  // ENGINE COUNTERS
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic [NumEngineCounters-1:0][IncW-1:0] increment;
    logic [NumEngineCounters-1:0][IncW-1:0] increment_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        increment_q <= '0;
      end else begin
        increment_q <= increment;
      end
    end

    always_comb begin
      increment    = '0;
      increment[0] = IncW'(issue_events_i.issued[e]);
      increment[1] = IncW'(fb_events_i.useful[e]);
      increment[2] = IncW'(fb_events_i.late[e]);
      increment[3] = IncW'(fb_events_i.useless[e]);
      increment[4] = IncW'(train_events_i.intake_drop[e]) + IncW'(table_events_i[e].sweep_drop);
      increment[5] = IncW'(burst_events_i[e].burst_drop);
      increment[6] = IncW'(burst_events_i[e].burst_age_out);
      increment[7] = IncW'(issue_events_i.queue_full_drop[e]);
      increment[8] = IncW'(issue_events_i.queue_replace[e]);
    end

    for (genvar c = 0; c < NumEngineCounters; c++) begin : g_counter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          engine_count_o[e][c] <= '0;
        end else if (clear_i) begin
          engine_count_o[e][c] <= '0;
        end else begin
          engine_count_o[e][c] <= saturating_add(engine_count_o[e][c], increment_q[c]);
        end
      end
    end
  end

  // GLOBAL COUNTERS
  for (genvar c = 0; c < NumGlobalCounters; c++) begin : g_global
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        global_count_o[c] <= '0;
      end else if (clear_i) begin
        global_count_o[c] <= '0;
      end else begin
        global_count_o[c] <= saturating_add(global_count_o[c], global_increment_q[c]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_age_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_events_i.queue_age_out <= QueueAgeOutW'(Cfg.PendingEntries));

  a_timeout_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_events_i.timeout <= OutstandW'(Cfg.InflightEntries));

  for (genvar c = 0; c < NumGlobalCounters; c++) begin : g_global_check
    a_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> global_count_o[c] == '0);

    a_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> global_count_o[c] >= $past(
        global_count_o[c]
    ));
  end
`endif

endmodule
