// PORT MONITOR
// Sampled at the falling edge, when the signals still belong to the cycle that ends at cycle + 1.
longint  stream_issue_cycle[logic [LineW-1:0]];  // first handshake of each line
access_e stream_first_kind[logic [LineW-1:0]];  // kind of the first demand of each line
longint  stream_first_cycle[logic [LineW-1:0]];
longint  stream_issued_by[NumEngines];

always @(negedge clk) begin
  if (rst_ni && l2 != null && checks_armed) begin
    if (issue_valid && issue_ready) begin
      stream_issued_by[issue.source]++;
      if (!stream_issue_cycle.exists(issue.line)) stream_issue_cycle[issue.line] = cycle + 1;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [LineW-1:0] line;
      line = train[lane].addr[PaW-1:LineOffW];
      if (train[lane].valid && !stream_first_kind.exists(line)) begin
        stream_first_kind[line] = train[lane].kind;
        stream_first_cycle[line] = cycle + 1;
      end
    end
  end
end

// SETUP
// The stride engine is switched off so that every request comes from the stream engine.
task automatic stream_alone(input bit adaptive = 1);
  int unsigned value = (CtrlReset | ctrl_enable(EngStream)) & ~ctrl_enable(EngStride);
  if (!adaptive) value &= ~ctrl_adaptive(EngStream);
  reg_write(RegCtrl, value);
endtask

function automatic logic [LineW-1:0] line_of(input logic [PaW-1:0] addr);
  return addr[PaW-1:LineOffW];
endfunction

function automatic logic [PaW-1:0] addr_of(input logic [LineW-1:0] line);
  return {line, 6'h0};
endfunction

// Queues count accesses to consecutive lines from first, step lines apart, gap empty cycles
// after each.
task automatic stream_sweep(input logic [LineW-1:0] first, input int step, input int count,
                            input bit large_page = 1, input int gap = 3,
                            input logic [PcW-1:0] pc = 64'h0000_0000_8002_0000);
  for (int i = 0; i < count; i++) begin
    direct_access(pc, addr_of(first + LineW'(step * i)), large_page);
    if (gap > 0) direct_gap(gap - 1);
  end
endtask

// LINE QUERIES
function automatic int stream_issued_between(input logic [LineW-1:0] low,
                                             input logic [LineW-1:0] high);
  int count = 0;
  foreach (stream_issue_cycle[line]) if (line >= low && line <= high) count++;
  return count;
endfunction

function automatic bit stream_was_issued(input logic [LineW-1:0] line);
  return stream_issue_cycle.exists(line);
endfunction

// Share of the lines whose first demand was a prefetch hit
function automatic real stream_coverage(input logic [LineW-1:0] lines[$]);
  int covered = 0;
  foreach (lines[i])
    if (stream_first_kind.exists(lines[i]) && stream_first_kind[lines[i]] == AccPfHit) covered++;
  return lines.size() > 0 ? real'(covered) / real'(lines.size()) : 0.0;
endfunction

// Compares both engines' fields of LEVELS with the model, well clear of a boundary
task automatic stream_check_levels(input string where, output int stride_level,
                                   output int stream_level);
  logic [31:0] value;
  wait_cycles(20);
  reg_read(RegLevels, value);
  stride_level = apf_model_level(EngStride);
  stream_level = apf_model_level(EngStream);
  if (value[2:0] != stride_level || value[6:4] != stream_level)
    test_fail($sformatf("%s: LEVELS 0x%02h, model stride %0d stream %0d", where, value[7:0],
                        stride_level, stream_level));
endtask
