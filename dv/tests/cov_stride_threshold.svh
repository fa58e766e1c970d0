// Confidence thresholds 1 to 3 written to STRIDE. Each step of the threshold delays the first
// prefetch of a new stride by one access.
task automatic test_cov_stride_threshold();
  int unsigned stride_alone;
  int first_issue[4];
  logic [31:0] value;

  stride_alone = CtrlReset & ~ctrl_enable(EngStream) & ~ctrl_enable(EngSpatial)
      & ~ctrl_enable(EngCorr);
  reg_write(RegCtrl, stride_alone);
  set_exact(1);

  for (int threshold = 1; threshold <= 3; threshold++) begin
    logic [PcW-1:0] pc;
    logic [PaW-1:0] base;
    longint issued_before;

    reg_write(RegStride, threshold);
    reg_read(RegStride, value);
    if (value != 32'(threshold)) test_fail($sformatf("STRIDE reads 0x%08h", value));

    pc = 64'h8000_D000 + 64'(threshold * 'h100);
    base = 52'h0_1700_0000 + 52'(threshold * 'h10_0000);
    first_issue[threshold] = -1;
    for (int i = 0; i < 8; i++) begin
      issued_before = issued_count;
      direct_access(pc, base + PaW'(256 * i), 1);
      wait_idle();
      if ((issued_count != issued_before) && (first_issue[threshold] < 0)) begin
        first_issue[threshold] = i;
      end
    end
    $display("threshold %0d: first prefetch after access %0d", threshold, first_issue[threshold]);
    if (first_issue[threshold] < 0) test_fail($sformatf("threshold %0d never issued", threshold));
  end

  for (int threshold = 2; threshold <= 3; threshold++) begin
    if (first_issue[threshold] != first_issue[threshold-1] + 1) begin
      test_fail($sformatf("threshold %0d first issues after access %0d, threshold %0d after %0d",
                          threshold, first_issue[threshold], threshold - 1,
                          first_issue[threshold-1]));
    end
  end
endtask
