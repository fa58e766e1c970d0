// Sweeps with a step of exactly the window and with one line more, each in its own 2 MiB
// region. The first matches its tracker on every access and issues, the second allocates a new
// tracker on every access and never issues.
task automatic stream_window_phase(input int window, input logic [LineW-1:0] region);
  logic [LineW-1:0] matching = region + 46'h100;
  logic [LineW-1:0] beyond = region + 46'h8000 + 46'h100;
  int issued_matching, issued_beyond;

  reg_write(RegStream, stream_value(window, 2));
  stream_sweep(matching, window, 24, 1, 6);
  stream_sweep(beyond, window + 1, 24, 1, 6);
  wait_idle();

  issued_matching = stream_issued_between(matching, matching + LineW'(24 * window + 64));
  issued_beyond = stream_issued_between(beyond, beyond + LineW'(24 * (window + 1) + 64));
  $display("window %0d: %0d lines issued with a step of %0d, %0d with a step of %0d", window,
           issued_matching, window, issued_beyond, window + 1);
  if (issued_matching == 0) test_fail($sformatf("window %0d: no prefetch at a step of %0d lines",
                                              window, window));
  if (issued_beyond != 0)
    test_fail($sformatf("window %0d: %0d prefetches at a step of %0d lines", window,
                        issued_beyond, window + 1));
endtask

// Right after reset trackers 0 and 1 go to lines x and x + 10. Line x + 5 is inside both
// windows and goes to tracker 0, the lowest-numbered, which then runs upwards from x.
task automatic stream_window_overlap(input logic [LineW-1:0] x);
  direct_access(64'h8002_3000, addr_of(x), 1);
  direct_gap(5);
  direct_access(64'h8002_3000, addr_of(x + 46'd10), 1);
  direct_gap(5);
  stream_sweep(x + 46'd5, 1, 2, 1, 6);
  wait_idle();
  if (!stream_was_issued(x + 46'd7))
    test_fail("an access inside two windows did not go to the lowest-numbered tracker");
endtask

// Two confirmed streams with their heads 16 lines ahead. One jumps to exactly its head, which
// matches through the head, the other one line further, which matches nothing.
task automatic stream_window_head(input logic [LineW-1:0] region);
  logic [LineW-1:0] at_head = region + 46'h100;
  logic [LineW-1:0] past_head = region + 46'h8000 + 46'h100;

  stream_sweep(at_head, 1, 8, 1, 6);
  stream_sweep(past_head, 1, 8, 1, 6);
  wait_idle();
  if (!stream_was_issued(at_head + 46'd23) || stream_was_issued(at_head + 46'd24))
    test_fail("the head is not 16 lines ahead of the last access");

  stream_sweep(at_head + 46'd23, 1, 1, 1, 6);
  stream_sweep(past_head + 46'd24, 1, 1, 1, 6);
  wait_idle();
  $display("access at the head: %0d lines proposed beyond it; one line past the head: %0d",
           stream_issued_between(at_head + 46'd24, at_head + 46'd64),
           stream_issued_between(past_head + 46'd24, past_head + 46'd64));
  if (stream_issued_between(at_head + 46'd24, at_head + 46'd64) == 0)
    test_fail("an access at the head did not match its tracker");
  if (stream_issued_between(past_head + 46'd24, past_head + 46'd64) != 0)
    test_fail("an access past the head and outside the window matched a tracker");
endtask

task automatic test_stream_window();
  logic [31:0] value;

  stream_alone();
  set_exact(1);
  stream_window_overlap(line_of(52'h0_2F00_0000) + 46'h100);
  stream_window_head(line_of(52'h0_2F40_0000));
  reg_read(RegStream, value);
  stream_window_phase(value[6:0], line_of(52'h0_3000_0000));
  stream_window_phase(1, line_of(52'h0_3040_0000));
  stream_window_phase(64, line_of(52'h0_3080_0000));
  stream_window_phase(63, line_of(52'h0_30C0_0000));
endtask
