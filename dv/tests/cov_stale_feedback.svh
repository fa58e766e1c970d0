// Late prefetches of one stride while every access of the sweep is paired with a new PC in the
// same stride set, so that the set replaces an entry between each issue and its late merge.
task automatic test_cov_stale_feedback();
  localparam int Lines = 256;
  logic [PcW-1:0] pc = 64'h0000_0000_8001_2080;
  logic [PaW-1:0] base = 52'h0_0C00_0000;
  logic [PaW-1:0] other = 52'h0_2C00_0000;
  int unsigned ctrl;

  // static row of degree 1, so each prefetch leads its demand by one line
  ctrl = (CtrlReset & ~32'h100) & ~ctrl_enable(EngStream) & ~ctrl_enable(EngSpatial)
      & ~ctrl_enable(EngCorr);
  reg_write(RegCtrl, ctrl);
  reg_write(reg_eng_static(0), row(4, 1, 1));
  set_exact(1);

  // PCs 128 bytes apart share the low hash bits, which select the set
  for (int i = 0; i < Lines; i++) begin
    direct_access(pc, base + PaW'(64 * i), 1);
    direct_access(pc + 64'(128 * (i + 1)), other + PaW'(4096 * i), 1);
    direct_gap(7);
  end
  wait_idle();

  $display("issued %0d, late merges %0d, first uses %0d", l2.prefetches_accepted,
           l2.late_merges, l2.first_uses);
  if (l2.prefetches_accepted == 0) test_fail("no prefetch issued");
  if (l2.late_merges < Lines / 2) test_fail($sformatf("only %0d late merges", l2.late_merges));
endtask
