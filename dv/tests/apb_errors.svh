task automatic expect_write(input int unsigned addr, input int unsigned data, input bit expect_err,
                            input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
  logic err;
  apb_write(addr, data, err, strb, prot);
  if (err !== expect_err)
    test_fail($sformatf(
              "write 0x%08h strb %b to 0x%03h: PSLVERR %b, expected %0d",
              data,
              strb,
              addr,
              err,
              expect_err
              ));
endtask

task automatic expect_read(input int unsigned addr, input int unsigned expect_data,
                           input bit expect_err, input logic [2:0] prot = 3'b000);
  logic [31:0] data;
  logic err;
  apb_read(addr, data, err, 4'(rng.next()), prot);
  if (err !== expect_err || data !== expect_data)
    test_fail($sformatf(
              "read of 0x%03h: 0x%08h PSLVERR %b, expected 0x%08h PSLVERR %0d",
              addr,
              data,
              err,
              expect_data,
              expect_err
              ));
endtask

// A rejected write leaves the register at its old value.
task automatic expect_range(input int unsigned addr, input int unsigned good,
                            input int unsigned bad);
  expect_write(addr, good, 0);
  expect_write(addr, bad, 1);
  expect_read(addr, good, 0);
endtask

task automatic test_apb_errors();
  int unsigned unmapped[$] = '{
      'h038,
      'h0FC,
      'h118,
      'h11C,
      'h138,
      'h13C,
      'h158,
      'h17C,
      'h180,
      'h1FC,
      'h224,
      'h23C,
      'h264,
      'h27C,
      'h320,
      'h3FC,
      'h44C,
      'h47C,
      'h480,
      'h4FC,
      'h500,
      'h7FC,
      'h800,
      'hFFC
  };
  int unsigned read_only[$] = '{
      RegId,
      RegHwcfg,
      RegStatus,
      RegLevels,
      cnt_eng(0, CntIssued),
      cnt_eng(0, CntQueueReplace),
      CntDemand,
      CntEpoch,
      CntPatternDrop,
      EpEngineBase,
      EpEngineBase + 'hC,
      EpMiss,
      EpPoll,
      EpMesh
  };
  int unsigned row_value;

  // the stream block is mapped only with the stream engine
  if (engine_built(EngStream))
    read_only = {read_only, cnt_eng(EngStream, CntIssued), cnt_eng(EngStream, CntIntakeDrop)};
  else unmapped = {unmapped, RegStream, reg_eng_static(EngStream), reg_eng_level(EngStream, 0)};

  // RESET VALUES
  expect_read(RegId, IdValue, 0);
  expect_read(RegHwcfg, EnginesBuiltMask, 0);
  expect_read(RegCtrl, CtrlReset, 0);
  expect_read(RegCmd, 0, 0);
  // The table sweep may still run, so the model checks STATUS
  begin
    logic [31:0] status;
    reg_read(RegStatus, status);
    if ((status & ~(1 << StatusSweepBit)) != 0) test_fail($sformatf("STATUS 0x%08h", status));
  end
  expect_read(RegLevels, LevelsReset, 0);
  expect_read(RegIssue, IssueReset, 0);
  expect_read(RegAge, AgeReset, 0);
  expect_read(RegEpoch, EpochReset, 0);
  expect_read(RegFbthr, FbthrReset, 0);
  expect_read(RegFbctl, FbctlReset, 0);
  expect_read(RegMeshceil, MeshceilReset, 0);
  expect_read(RegStride, StrideReset, 0);
  if (engine_built(EngStream)) expect_read(RegStream, StreamReset, 0);
  for (int engine = 0; engine < NumEngines; engine++) begin
    if (!engine_built(engine)) continue;
    expect_read(reg_eng_static(engine), RowStaticReset, 0);
    for (int level = 0; level < 5; level++)
    expect_read(reg_eng_level(engine, level), row_reset_engine(engine, level), 0);
    for (int index = 0; index < NumEngCounters; index++)
    expect_read(cnt_eng(engine, 4 * index), 0, 0);
  end
  for (int index = 0; index < NumGlobalCounters; index++) expect_read(CntDemand + 4 * index, 0, 0);
  for (int engine = 0; engine < NumEngines; engine++) begin
    for (int index = 0; index < 4; index++) begin
      expect_read(EpEngineBase + 'h10 * engine + 4 * index, 0, !engine_built(engine));
    end
  end
  expect_read(EpMiss, 0, 0);
  expect_read(EpPoll, 0, 0);
  expect_read(EpMesh, 0, 0);

  // UNMAPPED AND MISALIGNED
  foreach (unmapped[i]) begin
    expect_read(unmapped[i], 0, 1);
    expect_write(unmapped[i], 32'h0001_0101, 1);
  end
  for (int offset = 1; offset < 4; offset++) begin
    expect_read(RegId + offset, 0, 1);
    expect_read(RegCtrl + offset, 0, 1);
    expect_write(RegIssue + offset, 32'h10, 1);
  end
  expect_read(RegIssue, IssueReset, 0);

  // ABSENT ENGINES
  for (int engine = 0; engine < NumEngines; engine++) begin
    if ((EnginesBuiltMask >> engine) & 1) continue;
    expect_read(reg_eng_static(engine), 0, 1);
    expect_write(reg_eng_static(engine), row(8, 2, 1), 1);
    expect_read(reg_eng_level(engine, 4), 0, 1);
    expect_write(reg_eng_level(engine, 0), row(8, 2, 1), 1);
  end

  // READ-ONLY REGISTERS
  foreach (read_only[i]) expect_write(read_only[i], 32'h0000_0001, 1);
  expect_read(RegId, IdValue, 0);
  expect_read(RegHwcfg, EnginesBuiltMask, 0);
  expect_read(RegLevels, LevelsReset, 0);
  // The table sweep may still run, so the model checks STATUS
  begin
    logic [31:0] status;
    reg_read(RegStatus, status);
    if ((status & ~(1 << StatusSweepBit)) != 0) test_fail($sformatf("STATUS 0x%08h", status));
  end

  // PARTIAL WRITES
  for (int strb = 0; strb < 15; strb++) expect_write(RegIssue, issue_value(20, 2, 3), 1, 4'(strb));
  expect_read(RegIssue, IssueReset, 0);
  expect_write(reg_eng_static(0), row(2, 2, 0), 1, 4'b0001);
  expect_read(reg_eng_static(0), RowStaticReset, 0);

  // PPROT IS IGNORED
  expect_write(RegIssue, issue_value(40, 2, 3), 0, 4'hF, 3'b111);
  expect_read(RegIssue, issue_value(40, 2, 3), 0, 3'b101);
  expect_write(RegStride, 2, 0, 4'hF, 3'b010);
  expect_read(RegStride, 2, 0, 3'b111);

  // RESERVED AND ABSENT-ENGINE BITS
  expect_write(RegCtrl, 32'hFFFF_FFFF, 0);
  expect_read(RegCtrl, CtrlReset | ctrl_enable(EngStream), 0);  // every present engine on
  expect_write(RegCmd, 32'hFFFF_FFF8, 0);
  expect_read(RegCmd, 0, 0);

  // RANGE ENDS
  expect_range(RegIssue, issue_value(1, 0, 0), issue_value(0, 0, 0));
  expect_range(RegIssue, issue_value(48, 3, 7), issue_value(49, 3, 7));
  expect_range(RegAge, age_value(1, 1), age_value(0, 1));
  expect_range(RegAge, age_value(4095, 1), age_value(4095, 0));
  expect_range(RegAge, age_value(4095, 4095), age_value(0, 0));
  expect_range(RegEpoch, 1024, 1023);
  expect_range(RegEpoch, 65536, 65537);
  expect_range(RegEpoch, 65536, 0);
  expect_range(RegEpoch, 1024, 32'h1_FFFF);
  expect_range(RegFbthr, 32'h00_00_80_80, 32'h00_00_81_80);
  expect_range(RegFbthr, 32'hFF_FF_00_00, 32'hFF_FF_01_00);
  expect_range(RegFbthr, 32'h1A_20_FF_FF, 32'h1A_20_FF_FE);
  expect_range(RegFbctl, 32'h0001_0001, 32'h0001_0000);
  expect_range(RegFbctl, 32'hFFFF_73FF, 32'h0000_73FF);
  expect_range(RegFbctl, 32'h0001_0001 | (7 << 12), 32'h0000_7001);
  for (int load = 0; load < 4; load++) begin
    expect_range(RegMeshceil, 4 << (4 * load), 5 << (4 * load));
    expect_range(RegMeshceil, 0, 7 << (4 * load));
  end
  expect_range(RegStride, 1, 0);
  expect_range(RegStride, 3, 0);
  for (int engine = 0; engine < NumEngines; engine++) begin
    if (!engine_built(engine)) continue;
    for (int slot = 0; slot < 6; slot++) begin
      int unsigned addr = slot == 0 ? reg_eng_static(engine) : reg_eng_level(engine, slot - 1);
      expect_range(addr, row(1, 1, 0), row(0, 1, 0));
      expect_range(addr, row(64, 8, 1), row(65, 8, 1));
      expect_range(addr, row(64, 1, 1), row(64, 0, 1));
      expect_range(addr, row(1, 8, 0), row(1, 9, 0));
    end
  end
  if (engine_built(EngStream)) begin
    expect_range(RegStream, stream_value(1, 1), stream_value(0, 1));
    expect_range(RegStream, stream_value(64, 3), stream_value(65, 3));
    expect_range(RegStream, stream_value(8, 1), stream_value(8, 0));
    expect_range(RegStream, stream_value(64, 1), stream_value(127, 1));
  end

  // reserved bits of an in-range write are dropped
  row_value = row(12, 3, 1);
  expect_write(reg_eng_static(0), row_value | 32'hFFFE_F080, 0);
  expect_read(reg_eng_static(0), row_value, 0);
  expect_write(RegIssue, issue_value(48, 1, 4) | 32'hFFFF_8CC0, 0);
  expect_read(RegIssue, issue_value(48, 1, 4), 0);
  if (engine_built(EngStream)) begin
    expect_write(RegStream, stream_value(5, 3) | 32'hFFFF_FC80, 0);
    expect_read(RegStream, stream_value(5, 3), 0);
  end

  // back to reset values so the common end checks see a quiet block
  reset_dut(3);
  expect_read(RegIssue, IssueReset, 0);
  expect_read(RegFbthr, FbthrReset, 0);
  expect_read(reg_eng_static(0), RowStaticReset, 0);
  if (engine_built(EngStream)) expect_read(RegStream, StreamReset, 0);
endtask
