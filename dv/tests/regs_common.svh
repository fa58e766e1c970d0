// PORT MONITOR
// Sampled at the falling edge, so every event belongs to the cycle that ends at cycle + 1.
longint regs_issued_by[NumEngines];
longint regs_issued_llc[NumEngines];
longint regs_feedback_by[4][NumEngines];  // kind, source
longint regs_demand;  // valid lanes since the last reset
longint regs_outstanding;  // requests taken whose fill done has not arrived
int regs_tokens[logic [LineW-1:0]];
logic [LineW-1:0] regs_cycle_lines[longint][$];  // lines presented in each cycle, when logged
longint regs_issue_cycle[logic [LineW-1:0]];  // first handshake of each line
engine_e regs_issue_source[logic [LineW-1:0]];  // source of the last handshake
bit regs_demanded[logic [LineW-1:0]];
bit regs_log_cycles;
bit regs_fill_rule_on;  // check the fill level of every request
int regs_fill_threshold;
bit regs_after_reset;

always @(negedge clk) begin
  if (!rst_ni) begin
    regs_demand = 0;
    regs_outstanding = 0;
    regs_tokens.delete();
  end else if (l2 != null && checks_armed) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (train[lane].valid) begin
        regs_demand++;
        regs_demanded[train[lane].addr[PaW-1:LineOffW]] = 1;
        if (regs_log_cycles) regs_cycle_lines[cycle+1].push_back(train[lane].addr[PaW-1:LineOffW]);
      end
    end
    if (issue_valid && issue_ready) begin
      regs_issued_by[issue.source]++;
      if (issue.fill == FillLlc) regs_issued_llc[issue.source]++;
      if (!regs_issue_cycle.exists(issue.line)) regs_issue_cycle[issue.line] = cycle + 1;
      regs_issue_source[issue.line] = issue.source;
      regs_outstanding++;
      if (regs_tokens.exists(issue.line)) regs_tokens[issue.line]++;
      else regs_tokens[issue.line] = 1;
      if (regs_fill_rule_on && issue.conf < regs_fill_threshold && issue.fill != FillLlc)
        test_fail($sformatf(
                  "line %h with confidence %0d fills the L2, threshold %0d",
                  issue.line,
                  issue.conf,
                  regs_fill_threshold
                  ));
    end
    if (feedback.valid) begin
      regs_feedback_by[feedback.kind][feedback.source]++;
      if (feedback.kind == 0 && regs_tokens.exists(feedback.line)) begin
        regs_outstanding--;
        regs_tokens[feedback.line]--;
        if (regs_tokens[feedback.line] == 0) regs_tokens.delete(feedback.line);
      end
    end
  end
end

task automatic regs_monitor_clear();
  foreach (regs_issued_by[engine]) begin
    regs_issued_by[engine]  = 0;
    regs_issued_llc[engine] = 0;
    for (int kind = 0; kind < 4; kind++) regs_feedback_by[kind][engine] = 0;
  end
  regs_cycle_lines.delete();
  regs_issue_cycle.delete();
  regs_issue_source.delete();
  regs_demanded.delete();
endtask

// SETUP
// CTRL with the global enable, the given region mode and only the engines in mask enabled
function automatic int unsigned regs_ctrl(input int unsigned enabled, input int unsigned adaptive,
                                          input bit region_2m = 1);
  return 32'h1 | (32'(region_2m) << 1) | ((enabled & 'hF) << 4) | ((adaptive & 'hF) << 8);
endfunction

// The same row in the static slot and in every level slot
task automatic regs_rows(input int engine, input int distance, input int degree,
                         input int l2_fill = 1);
  reg_write(reg_eng_static(engine), row(distance, degree, l2_fill));
  for (int level = 0; level < NumLevels; level++)
    reg_write(reg_eng_level(engine, level), row(distance, degree, l2_fill));
endtask

task automatic regs_rows_reset();
  for (int engine = 0; engine < NumEngines; engine++) begin
    reg_write(reg_eng_static(engine), RowStaticReset);
    for (int level = 0; level < NumLevels; level++)
    reg_write(reg_eng_level(engine, level), row_reset_engine(engine, level));
  end
endtask

// The table sweep drops the accesses of the spatial and correlation engines, so traffic for
// them waits until STATUS shows the sweep finished.
task automatic regs_wait_sweep(input longint timeout = 20_000);
  logic [31:0] value;
  longint start = cycle;
  do begin
    wait_cycles(64);
    reg_read(RegStatus, value);
    if (cycle - start > timeout) test_fail("the table sweep did not finish");
  end while (value[StatusSweepBit]);
endtask

// STIMULUS
// A stride run of count accesses on one PC, one every gap cycles
task automatic regs_stride_traffic(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                   input int count, input bit large_page, input int gap,
                                   input longint stride = 64);
  direct_sweep(pc, base, stride, count, large_page, gap);
endtask

// Consecutive lines, each from its own PC, so that no stride entry confirms and the stream
// engine sees every access
task automatic regs_stream_traffic(input logic [PaW-1:0] base, input int count,
                                   input bit large_page, input int gap, input bit descending = 0);
  for (int i = 0; i < count; i++) begin
    longint offset = descending ? -64 * longint'(i) : 64 * longint'(i);
    direct_access(64'h8100_0000 + 64'(8 * i), base + PaW'(offset), large_page);
    if (gap > 1) direct_gap(gap - 1);
  end
endtask

// Regions of 2 KiB touched at the same offsets, the first one the trigger. One PC keeps the
// pattern history index fixed, and the offsets are not a stride.
localparam int RegsFootprint[9] = '{4, 5, 3, 8, 12, 20, 31, 0, 6};

task automatic regs_spatial_traffic(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                    input int regions, input bit large_page, input int gap);
  for (int region = 0; region < regions; region++) begin
    foreach (RegsFootprint[i]) begin
      direct_access(pc, base + PaW'(region) * 52'h1000 + PaW'(RegsFootprint[i] * 64), large_page);
      if (gap > 1) direct_gap(gap - 1);
    end
  end
endtask

// A loop over lines that share one L2 set, more of them than the set has ways, so every
// visit misses. The lines differ above bit 11, which spreads them over the successor table.
task automatic regs_corr_lines(input int count, input int set, output logic [LineW-1:0] lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++)
    lines.push_back(LineW'((longint'(rng.range(1, 1 << 20)) << 11) | set));
endtask

task automatic regs_corr_traffic(input logic [LineW-1:0] lines[$], input int passes, input int gap,
                                 input bit large_page = 1);
  for (int pass = 0; pass < passes; pass++) begin
    foreach (lines[i]) begin
      direct_access(64'h8200_0000 + 64'(4 * (i % 13)), {lines[i], 6'(8 * (pass % 8))}, large_page);
      if (gap > 1) direct_gap(gap - 1);
    end
  end
endtask

// A mixed load for every engine at once: a stride sweep, a stream over new lines, spatial
// footprints and a miss loop for the correlation engine, interleaved in blocks.
task automatic regs_mixed_traffic(input int blocks, input logic [PaW-1:0] base, input int gap = 3);
  logic [LineW-1:0] lines[$];
  regs_corr_lines(40, 'h155, lines);
  for (int block = 0; block < blocks; block++) begin
    logic [PaW-1:0] block_base = base + PaW'(block) * 52'h10_0000;
    regs_stride_traffic(64'h8000_A000, block_base, 48, 1, gap, 192);
    regs_stream_traffic(block_base + 52'h8_0000, 32, 1, gap);
    regs_spatial_traffic(64'h8000_C000, block_base + 52'h4_0000, 4, 1, gap);
    regs_corr_traffic(lines, 1, gap);
  end
endtask

// CHECKS
// Reads LEVELS and every epoch register well clear of a boundary. The scoreboard compares each
// read with the model, and LEVELS is also compared field by field here.
task automatic regs_epoch_snapshot(input string where, output int levels[NumEngines]);
  logic [31:0] value;
  wait_cycles(20);
  reg_read(RegLevels, value);
  for (int engine = 0; engine < NumEngines; engine++) begin
    levels[engine] = int'(value[4*engine+:3]);
    if (levels[engine] != apf_model_level(engine))
      test_fail($sformatf(
                "%s: LEVELS 0x%04h, model level %0d for engine %0d",
                where,
                value[15:0],
                apf_model_level(
                    engine
                ),
                engine
                ));
  end
  for (int engine = 0; engine < NumEngines; engine++)
    for (int index = 0; index < NumEpEngRegs; index++) begin
      reg_read(reg_epoch(engine, 4 * index), value);
      if (value & ~EpCountMask)
        test_fail(
            $sformatf(
            "%s: epoch register 0x%03h reads 0x%08h", where, reg_epoch(engine, 4 * index), value));
    end
  reg_read(RegEpMiss, value);
  reg_read(RegEpPoll, value);
  reg_read(RegEpMesh, value);
  if (value & ~EpMeshMask) test_fail($sformatf("%s: EPMESH reads 0x%08h", where, value));
endtask

// Waits for the access that ends the given epoch since the last reset
task automatic regs_wait_epoch(input int epoch, input int length,
                               input longint timeout = 2_000_000);
  longint start = cycle;
  while (regs_demand < longint'(epoch) * length) begin
    @(negedge clk);
    if (cycle - start > timeout) test_fail($sformatf("epoch %0d never ended", epoch));
  end
endtask

function automatic string regs_engine_name(input int engine);
  case (engine)
    EngStride: return "stride";
    EngStream: return "stream";
    EngSpatial: return "spatial";
    default: return "correlation";
  endcase
endfunction

function automatic string regs_issue_text();
  string text = "";
  for (int engine = 0; engine < NumEngines; engine++)
  text = {
    text,
    $sformatf(
        " %s %0d (%0d LLC)",
        regs_engine_name(
            engine
        ),
        regs_issued_by[engine],
        regs_issued_llc[engine]
    )
  };
  return text;
endfunction
