// Trains pc on three accesses, disables through ctrl, sends other traffic, enables again and
// expects the next access of pc to trigger at once from the kept table entry.
task automatic stride_off_phase(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                input int unsigned ctrl_on, input int unsigned ctrl_off);
  longint issued_before;

  for (int i = 0; i < 3; i++) begin
    direct_access(pc, base + PaW'(256 * i), 1);
    direct_gap(4);
  end
  wait_idle();
  if (issued_count == 0) test_fail("training did not issue");

  reg_write(RegCtrl, ctrl_off);
  issued_before = issued_count;
  direct_sweep(pc + 64'h40, base + 52'h4_0000, 64, 100, 1, 2);
  wait_idle();
  if (issued_count != issued_before)
    test_fail($sformatf("%0d prefetches issued while disabled", issued_count - issued_before));

  reg_write(RegCtrl, ctrl_on);
  direct_access(pc, base + PaW'(256 * 3), 1);
  wait_idle();
  if (issued_count == issued_before) test_fail("the kept stride entry did not trigger after enable");
endtask

task automatic test_stride_off();
  int unsigned stride_alone = CtrlReset & ~ctrl_enable(EngStream);

  reg_write(RegCtrl, stride_alone);
  set_exact(1);
  stride_off_phase(64'h8000_C000, 52'h0_1500_0000, stride_alone,
                   stride_alone & ~ctrl_enable(EngStride));
  stride_off_phase(64'h8000_C104, 52'h0_1600_0000, stride_alone, stride_alone & ~1);
endtask
