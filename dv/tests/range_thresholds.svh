// Every remaining threshold and limit at its range ends, each for two epochs of the mixed load
// with every engine adaptive. The model checks every request, LEVELS and the epoch registers.
typedef struct {
  string       label;
  int unsigned addr;
  int unsigned value;
  int          row_l2_fill;  // L2-fill bit of every row, or -1 to leave the rows
} range_setting_t;

task automatic range_threshold_phase(input range_setting_t setting, inout int epoch,
                                     input logic [PaW-1:0] base);
  int levels[NumEngines];
  longint llc_before = 0;
  longint issued_before = 0;
  logic [31:0] value;

  reg_write(setting.addr, setting.value);
  if (setting.row_l2_fill >= 0)
    for (int engine = 0; engine < NumEngines; engine++)
      for (int level = 0; level < NumLevels; level++)
        reg_write(reg_eng_level(engine, level), row_reset_engine(engine, level
                  ) & ~32'h1_0000 | (32'(setting.row_l2_fill) << 16));
  foreach (regs_issued_by[engine]) begin
    llc_before += regs_issued_llc[engine];
    issued_before += regs_issued_by[engine];
  end
  if (setting.addr == RegIssue && setting.value[14:12] == 0) begin
    regs_fill_rule_on   = 1;
    regs_fill_threshold = int'(setting.value[9:8]);
  end
  if (setting.addr == RegIssue) cap_check = int'(setting.value[5:0]);

  regs_mixed_traffic(7, base);
  regs_mixed_traffic(7, base + 52'h800_0000);
  for (int n = 0; n < 2; n++) begin
    epoch++;
    regs_wait_epoch(epoch, 1024);
    regs_epoch_snapshot($sformatf("%s, epoch %0d", setting.label, epoch), levels);
  end
  core.direct.delete();
  wait_idle();
  regs_fill_rule_on = 0;
  cap_check = 0;

  foreach (regs_issued_by[engine]) begin
    llc_before -= regs_issued_llc[engine];
    issued_before -= regs_issued_by[engine];
  end
  $display("figure: range_thresholds %s: %0d issued, %0d LLC only, levels %0d %0d %0d %0d",
           setting.label, -issued_before, -llc_before, levels[0], levels[1], levels[2], levels[3]);
  if (issued_before == 0) test_fail($sformatf("%s: nothing issued", setting.label));
  if (setting.addr == RegIssue && setting.value[9:8] == 0 && setting.value[14:12] == 0 &&
      llc_before != 0)
    test_fail($sformatf(
              "%s: %0d LLC-only requests with L2 fill in every row and threshold 0",
              setting.label,
              -llc_before
              ));
  if (setting.addr == RegAge && setting.value[27:16] == 1) begin
    reg_read(RegStatus, value);
    if (!value[StatusTimeoutBit]) test_fail("timeout of one tick: the timeout status bit is clear");
    reg_read(CntTimeout, value);
    if (value == 0) test_fail("timeout of one tick: no timeout counted");
    reg_write(RegCmd, CmdClearTimeout);
  end

  // back to the reset value
  case (setting.addr)
    RegIssue: reg_write(RegIssue, IssueReset);
    RegAge: reg_write(RegAge, AgeReset);
    RegFbctl: reg_write(RegFbctl, FbctlReset);
    RegMeshceil: reg_write(RegMeshceil, MeshceilReset);
    RegStride: reg_write(RegStride, StrideReset);
    RegStream: reg_write(RegStream, StreamReset);
    default: ;
  endcase
  if (setting.row_l2_fill >= 0) regs_rows_reset();
endtask

task automatic test_range_thresholds();
  range_setting_t settings[$] = '{
      '{"L2-fill threshold 3", RegIssue, issue_value(48, 3, 0), -1},
      '{"L2-fill threshold 0", RegIssue, issue_value(48, 0, 0), 1},
      '{"LLC sampling 7, LLC rows", RegIssue, issue_value(48, 1, 7), 0},
      '{"LLC sampling 1, LLC rows", RegIssue, issue_value(48, 1, 1), 0},
      '{"cap 1", RegIssue, issue_value(1, 1, 4), -1},
      '{"cap 48", RegIssue, issue_value(48, 1, 4), -1},
      '{"age limit 1, timeout 1", RegAge, age_value(1, 1), -1},
      '{"age limit 4095, timeout 4095", RegAge, age_value(4095, 4095), -1},
      '{
          "minimum samples 1, level-0 shift 0, clear interval 1",
          RegFbctl,
          1 | (0 << 12) | (1 << 16),
          -1
      },
      '{
          "minimum samples 1023, level-0 shift 7, clear interval 65535",
          RegFbctl,
          1023 | (7 << 12) | (65535 << 16),
          -1
      },
      '{"mesh ceilings 0", RegMeshceil, 32'h0000, -1},
      '{"mesh ceilings 4", RegMeshceil, 32'h4444, -1},
      '{"confidence threshold 3", RegStride, 3, -1},
      '{"confidence threshold 1", RegStride, 1, -1},
      '{"window 1, confirmations 1", RegStream, stream_value(1, 1), -1},
      '{"window 64, confirmations 3", RegStream, stream_value(64, 3), -1}
  };
  int epoch = 0;

  l2.prefetch_mshrs = 64;
  l2.demand_mshrs = 1 << 20;
  mesh_change_per_mille = 20;
  regs_wait_sweep();
  reset_dut(3);
  regs_wait_sweep();
  reg_write(RegEpoch, 1024);
  foreach (settings[i])
    range_threshold_phase(settings[i], epoch, 52'h60_0000_0000 + PaW'(i) * 52'h1000_0000);
  mesh_change_per_mille = 0;
  mesh_value = 0;
endtask
