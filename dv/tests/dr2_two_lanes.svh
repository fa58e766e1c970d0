task automatic test_dr2_two_lanes();
  localparam int Lines = 256;
  localparam int Prefix = 3;  // two training accesses and the first trigger
  logic [PcW-1:0] pc = 64'h0000_0000_8000_8040;
  logic [PaW-1:0] base = 52'h0_0A00_0000;
  logic [31:0] value;
  int missing = 0;
  int first_missing = -1;

  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  set_exact(1);

  // Both lanes carry a new line of the sweep in one cycle. While ahead builds up to the
  // distance, every access makes a burst of 4, and with one candidate a cycle leaving the
  // burst FIFO a pair every 5 cycles already overflows it. A pair every 6 cycles is the
  // densest spacing without a drop, which exact checking needs.
  for (int i = 0; i < Lines; i += 2) begin
    direct_access(pc, base + PaW'(128 * i), 1);
    direct_access(pc, base + PaW'(128 * (i + 1)), 1);
    direct_gap(5);
  end
  wait_idle();

  for (int i = Prefix; i < Lines; i++) begin
    if (!perf_line_was_issued(base + PaW'(128 * i))) begin
      missing++;
      if (first_missing < 0) first_missing = i;
    end
  end
  reg_read(cnt_eng(0, CntIntakeDrop), value);
  $display("figure: dr2_two_lanes %0d of %0d sweep lines past the prefix issued, %0d issued in all, intake drops %0d",
           Lines - Prefix - missing, Lines - Prefix, issued_count, value);

  if (value != 0) test_fail($sformatf("stride intake drops %0d", value));
  if (missing != 0)
    test_fail($sformatf("%0d sweep lines never issued, first at index %0d", missing,
                        first_missing));
endtask
