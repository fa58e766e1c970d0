task automatic test_smoke();
  logic [31:0] value;
  longint unsigned issued;

  reg_read(RegId, value);
  if (value != IdValue) test_fail($sformatf("ID reads 0x%08h", value));
  reg_read(RegHwcfg, value);
  if (value != EnginesBuiltMask) test_fail($sformatf("HWCFG reads 0x%08h", value));

  // unit-stride sweep, one access every sixth cycle
  set_exact(1);
  direct_sweep(64'h0000_0000_8000_00C0, 52'h0_0123_4000, 64, 512, 0, 6);
  wait_idle();

  if (issued_count == 0) test_fail("no prefetch issued");
  if (l2.first_uses + l2.late_merges == 0) test_fail("no prefetch was used");
  read_engine_sum(CntIssued, issued);
  if (issued != issued_count)
    test_fail($sformatf("issued counters add up to %0d, %0d taken at the port", issued,
                        issued_count));
endtask
