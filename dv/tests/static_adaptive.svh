task automatic static_adaptive_phase(input logic [PcW-1:0] pc, input logic [PaW-1:0] base,
                                     input int distance);
  max_lead = -1;
  direct_sweep(pc, base, 64, 240, 1, 8);
  wait_idle();
  $display("distance %0d: lead %0d lines", distance, max_lead);
  if (max_lead > distance || max_lead < distance - 4)
    test_fail($sformatf("lead of %0d lines with distance %0d", max_lead, distance));
endtask

task automatic test_static_adaptive();
  int unsigned stride_alone = CtrlReset & ~ctrl_enable(EngStream);

  set_exact(1);
  reg_write(reg_eng_static(0), row(8, 2, 1));
  reg_write(reg_eng_level(0, 2), row(32, 6, 1));

  reg_write(RegCtrl, stride_alone & ~ctrl_adaptive(EngStride));
  static_adaptive_phase(64'h8000_D000, 52'h0_1700_0000, 8);
  reg_write(RegCtrl, stride_alone);
  static_adaptive_phase(64'h8000_D104, 52'h0_1780_0000, 32);
  reg_write(RegCtrl, stride_alone & ~ctrl_adaptive(EngStride));
  static_adaptive_phase(64'h8000_D208, 52'h0_17C0_0000, 8);
endtask
