task automatic test_fill_done_spurious();
  logic [31:0] value;

  l2.spurious_per_mille = 8;
  l2.duplicate_per_mille = 150;
  l2.ready_mode = 1;
  l2.ready_low_per_mille = 200;

  direct_sweep(64'h8000_4000, 52'h0_2000_0000, 64, 1500, 1, 2);
  direct_sweep(64'h8000_4444, 52'h0_3000_0000, 192, 500, 0, 3);
  while (core.direct.size() > 0) begin
    wait_cycles(31);
    read_status(value);
  end

  l2.spurious_per_mille = 0;
  l2.duplicate_per_mille = 0;
  wait_idle();
  read_status(value);
  if (value[5:0] != 0) test_fail($sformatf("%0d in flight after the traffic", value[5:0]));
  reg_read(CntSpurious, value);
  $display("spurious %0d, injected %0d and %0d duplicates", value, l2.injected_spurious,
           l2.injected_duplicates);
  if (l2.injected_spurious == 0 || l2.injected_duplicates == 0)
    test_fail("fault injection did not happen");
  if (value != l2.injected_spurious + l2.injected_duplicates)
    test_fail($sformatf("spurious counter %0d, %0d injected", value,
                        l2.injected_spurious + l2.injected_duplicates));
endtask
