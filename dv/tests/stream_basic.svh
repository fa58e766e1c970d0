// One stream of count lines from first in the given direction, one miss every fourth cycle.
// Warm lines sit on the sweep at every eighth line, and each is also touched early, four
// lines ahead of the demand and inside the window, where a trained hit would move the tracker.
task automatic stream_basic_sweep(input logic [LineW-1:0] first, input int direction,
                                  input int count);
  for (int i = 0; i < count; i++) begin
    direct_access(64'h8002_1000, addr_of(first + LineW'(direction * i)), 1);
    direct_gap(3);
    if (i % 8 == 1) begin
      direct_access(64'h8002_1104, addr_of(first + LineW'(direction * (i + 4))), 1);
      direct_gap(3);
    end
  end
endtask

task automatic stream_basic_warm(input logic [LineW-1:0] first, input int direction,
                                 input int count);
  for (int i = 5; i < count; i += 8)
    direct_access(64'h8002_1208, addr_of(first + LineW'(direction * i)), 1);
endtask

task automatic stream_basic_check(input string name, input logic [LineW-1:0] first,
                                  input int direction, input int count);
  int missing = 0;
  int outside = 0;
  logic [LineW-1:0] reach_low = direction > 0 ? first : first - LineW'(count - 1 + 16);
  logic [LineW-1:0] reach_high = direction > 0 ? first + LineW'(count - 1 + 16) : first;

  // the third miss confirms the stream and every later line is proposed
  for (int i = 3; i < count; i++)
    if (!stream_was_issued(first + LineW'(direction * i))) missing++;
  foreach (stream_issue_cycle[line])
    if (line[LineW-1:15] == first[LineW-1:15] && (line < reach_low || line > reach_high))
      outside++;
  $display("%s stream: %0d of %0d lines after the confirmation not issued, %0d issued beyond the distance",
           name, missing, count - 3, outside);
  if (missing != 0) test_fail($sformatf("%s stream: %0d lines never issued", name, missing));
  if (outside != 0)
    test_fail($sformatf("%s stream: %0d lines issued beyond the distance", name, outside));
endtask

task automatic test_stream_basic();
  localparam int Lines = 160;
  logic [LineW-1:0] up = line_of(52'h0_2400_0000) + 46'h40;
  logic [LineW-1:0] down = line_of(52'h0_2480_0000) + 46'h200;

  // warm lines with the block off, so that they are L2 hits later
  reg_write(RegCtrl, CtrlReset & ~32'h1);
  stream_basic_warm(up, 1, Lines);
  stream_basic_warm(down, -1, Lines);
  wait_idle();

  stream_alone();
  set_exact(1);
  stream_basic_sweep(up, 1, Lines);
  wait_idle();
  stream_basic_sweep(down, -1, Lines);
  wait_idle();

  stream_basic_check("ascending", up, 1, Lines);
  stream_basic_check("descending", down, -1, Lines);
  if (stream_issued_by[EngStride] != 0)
    test_fail($sformatf("%0d requests from the disabled stride engine",
                        stream_issued_by[EngStride]));
endtask
