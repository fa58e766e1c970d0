// REGISTER MAP
typedef enum int {
  RegsUnmapped,
  RegsReadWrite,
  RegsReadOnly,
  RegsWriteOnly
} regs_access_e;

function automatic regs_access_e regs_access(input int unsigned addr);
  if (addr[1:0] != 0) return RegsUnmapped;
  if (addr == RegCmd) return RegsWriteOnly;
  if (addr inside {RegId, RegHwcfg, RegStatus, RegLevels}) return RegsReadOnly;
  if (addr inside {RegCtrl, RegIssue, RegAge, RegEpoch, RegFbthr, RegFbctl, RegMeshceil,
                   RegStride, RegStream})
    return RegsReadWrite;
  for (int engine = 0; engine < NumEngines; engine++) begin
    if (addr >= reg_eng_static(engine) && addr <= reg_eng_level(engine, NumLevels - 1))
      return RegsReadWrite;
    if (addr >= cnt_eng(engine, 0) && addr <= cnt_eng(engine, 4 * (NumEngCounters - 1)))
      return RegsReadOnly;
    if (addr >= reg_epoch(engine, 0) && addr <= reg_epoch(engine, 4 * (NumEpEngRegs - 1)))
      return RegsReadOnly;
  end
  if (addr >= CntDemand && addr <= CntDemand + 4 * (NumGlobalCounters - 1)) return RegsReadOnly;
  if (addr inside {RegEpMiss, RegEpPoll, RegEpMesh}) return RegsReadOnly;
  return RegsUnmapped;
endfunction

// A write to addr that must fail and leave the register at check as it was
task automatic regs_reject(input int unsigned addr, input int unsigned data,
                           input logic [3:0] strb = 4'hF, input int check = -1);
  int unsigned check_addr = check < 0 ? addr : check;
  logic [31:0] earlier, after;
  reg_read(check_addr, earlier);
  expect_write(addr, data, 1, strb);
  reg_read(check_addr, after);
  if (after !== earlier)
    test_fail($sformatf("rejected write 0x%08h strb %b to 0x%03h changed 0x%03h from 0x%08h to 0x%08h",
                        data, strb, addr, check_addr, earlier, after));
endtask

// Both ends of a field are taken and read back, one past each end is rejected.
task automatic regs_field(input int unsigned addr, input int unsigned base, input int shift,
                          input int unsigned mask, input int unsigned low,
                          input int unsigned high);
  int unsigned clear = base & ~(mask << shift);
  expect_write(addr, clear | (low << shift), 0);
  expect_read(addr, clear | (low << shift), 0);
  if (low > 0) regs_reject(addr, clear | ((low - 1) << shift));
  expect_write(addr, clear | (high << shift), 0);
  expect_read(addr, clear | (high << shift), 0);
  if (high < mask) regs_reject(addr, clear | ((high + 1) << shift));
  if (mask > high + 1) regs_reject(addr, clear | (mask << shift));
  expect_write(addr, base, 0);
endtask

task automatic test_regs_fields();
  logic [31:0] value;
  int unsigned rows[$];

  // EVERY FIELD AT BOTH ENDS
  for (int bit_index = 0; bit_index < 12; bit_index++) begin
    if (!((CtrlReset >> bit_index) & 1)) continue;
    expect_write(RegCtrl, CtrlReset & ~(1 << bit_index), 0);
    expect_read(RegCtrl, CtrlReset & ~(1 << bit_index), 0);
  end
  expect_write(RegCtrl, 0, 0);
  expect_read(RegCtrl, 0, 0);
  expect_write(RegCtrl, 32'hFFFF_FFFF, 0);
  expect_read(RegCtrl, CtrlReset, 0);

  regs_field(RegIssue, IssueReset, 0, 'h3F, 1, 48);
  regs_field(RegIssue, IssueReset, 8, 'h3, 0, 3);
  regs_field(RegIssue, IssueReset, 12, 'h7, 0, 7);
  regs_field(RegAge, AgeReset, 0, 'hFFF, 1, 4095);
  regs_field(RegAge, AgeReset, 16, 'hFFF, 1, 4095);
  regs_field(RegEpoch, EpochReset, 0, 'h1FFFF, 1024, 65536);

  // accuracy low may equal accuracy high and never exceed it
  regs_field(RegFbthr, FbthrReset | 32'hFF, 0, 'hFF, 128, 255);
  regs_field(RegFbthr, FbthrReset & ~32'hFF00, 0, 'hFF, 0, 255);
  regs_field(RegFbthr, FbthrReset | 32'hFF, 8, 'hFF, 0, 255);
  expect_range(RegFbthr, 32'h4020_5050, 32'h4020_5150);
  expect_range(RegFbthr, 32'h4020_0000, 32'h4020_0100);
  expect_range(RegFbthr, 32'h4020_FEFE, 32'h4020_FFFE);
  regs_field(RegFbthr, FbthrReset, 16, 'hFF, 0, 255);
  regs_field(RegFbthr, FbthrReset, 24, 'hFF, 0, 255);
  regs_field(RegFbctl, FbctlReset, 0, 'h3FF, 1, 1023);
  regs_field(RegFbctl, FbctlReset, 12, 'h7, 0, 7);
  regs_field(RegFbctl, FbctlReset, 16, 'hFFFF, 1, 65535);
  for (int load = 0; load < NumMesh; load++)
    regs_field(RegMeshceil, MeshceilReset, 4 * load, 'h7, 0, 4);
  regs_field(RegStride, StrideReset, 0, 'h3, 1, 3);
  regs_field(RegStream, StreamReset, 0, 'h7F, 1, 64);
  regs_field(RegStream, StreamReset, 8, 'h3, 1, 3);
  for (int engine = 0; engine < NumEngines; engine++) begin
    rows = '{reg_eng_static(engine)};
    for (int level = 0; level < NumLevels; level++) rows.push_back(reg_eng_level(engine, level));
    foreach (rows[i]) begin
      reg_read(rows[i], value);
      regs_field(rows[i], value, 0, 'h7F, 1, 64);
      regs_field(rows[i], value, 8, 'hF, 1, 8);
      regs_field(rows[i], value, 16, 'h1, 0, 1);
    end
  end

  // reserved bits are ignored on writes and read as zero
  expect_write(RegIssue, IssueReset | ~32'h733F, 0);
  expect_read(RegIssue, IssueReset, 0);
  expect_write(RegAge, AgeReset | ~32'h0FFF_0FFF, 0);
  expect_read(RegAge, AgeReset, 0);
  expect_write(RegEpoch, EpochReset | ~32'h1_FFFF, 0);
  expect_read(RegEpoch, EpochReset, 0);
  expect_write(RegFbctl, FbctlReset | 32'h0000_8C00, 0);
  expect_read(RegFbctl, FbctlReset, 0);
  expect_write(RegMeshceil, MeshceilReset | 32'hFFFF_8888, 0);
  expect_read(RegMeshceil, MeshceilReset, 0);
  expect_write(RegStride, StrideReset | 32'hFFFF_FFFC, 0);
  expect_read(RegStride, StrideReset, 0);
  expect_write(RegStream, StreamReset | 32'hFFFF_FC80, 0);
  expect_read(RegStream, StreamReset, 0);
  expect_write(reg_eng_static(EngCorr), RowStaticReset | 32'hFFFE_F080, 0);
  expect_read(reg_eng_static(EngCorr), RowStaticReset, 0);
  expect_write(RegCmd, 32'hFFFF_FFF8, 0);
  expect_read(RegCmd, 0, 0);

  // WHOLE MAP
  // Every word: unmapped ones fail both ways and read zero, read-only ones refuse writes, and
  // every mapped word fails at the three unaligned addresses after it.
  for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
    regs_access_e access = regs_access(addr);
    case (access)
      RegsUnmapped: begin
        expect_read(addr, 0, 1);
        expect_write(addr, 32'(rng.next()), 1);
      end
      RegsReadOnly: begin
        // STATUS moves on its own when the sweep ends
        if (addr == RegStatus) expect_write(addr, 32'h0000_0101, 1);
        else begin
          reg_read(addr, value);
          regs_reject(addr, ~value);
        end
      end
      default: ;
    endcase
    if (access != RegsUnmapped) begin
      for (int offset = 1; offset < 4; offset++) begin
        expect_read(addr + offset, 0, 1);
        if (access == RegsReadWrite) begin
          reg_read(addr, value);
          regs_reject(addr + offset, value ^ 32'h1, 4'hF, addr);
        end else expect_write(addr + offset, 32'h0, 1);
      end
    end
  end

  // PARTIAL WRITES
  for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
    if (regs_access(addr) != RegsReadWrite && regs_access(addr) != RegsWriteOnly) continue;
    for (int strb = 0; strb < 15; strb++) begin
      if (regs_access(addr) == RegsWriteOnly) expect_write(addr, CmdClearCounters, 1, 4'(strb));
      else begin
        reg_read(addr, value);
        regs_reject(addr, value ^ 32'h1, 4'(strb));
      end
    end
  end

  // PPROT IS IGNORED
  for (int prot = 0; prot < 8; prot++) begin
    int unsigned data = issue_value(1 + prot * 6, prot % 4, 7 - prot);
    expect_write(RegIssue, data, 0, 4'hF, 3'(prot));
    expect_read(RegIssue, data, 0, 3'(7 - prot));
    expect_read(RegId, IdValue, 0, 3'(prot));
    expect_write(RegId, 0, 1, 4'hF, 3'(prot));
    expect_read(32'h0FC, 0, 1, 3'(prot));
  end

  // back to reset values so the common end checks see a quiet block
  reset_dut(3);
  expect_read(RegIssue, IssueReset, 0);
endtask
