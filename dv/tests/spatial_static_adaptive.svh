// Replays the full pattern on count fresh regions, the first of them passed by level-0
// sampling when pass_first is set, and returns the lines issued.
task automatic spatial_sa_replays(input string where, input logic [PcW-1:0] pc, inout int region,
                                  input int count, input int distance, input int degree,
                                  input bit sampled, ref logic [LineW-1:0] issued[$]);
  logic [LineW-1:0] replay = line_of(52'h0_7600_0000);
  int first = eng_issues.size();
  logic [LineW-1:0] lines[$];
  for (int i = 0; i < count; i++) begin
    bit passes = !sampled || i == 0;
    spatial_replay($sformatf("%s, replay %0d", where, i), pc, replay + LineW'(region) * RegionLines,
                   16, passes ? '1 : '0, distance, degree);
    region++;
  end
  eng_lines_from(first, EngSpatial, lines);
  issued = {issued, lines};
endtask

task automatic test_spatial_static_adaptive();
  localparam int EpochLength = 1024;
  logic [PcW-1:0] pc = 64'h0000_0000_8005_7040;
  logic [PcW-1:0] pad_pc = 64'h0000_0000_8005_7808;
  logic [PaW-1:0] pad_addr = 52'h0_7700_0040;
  int unsigned adaptive = (CtrlReset & ~32'hF0) | 32'h1 | ctrl_enable(
      EngSpatial
  ) | ctrl_adaptive(
      EngSpatial
  );
  int unsigned static_mode = adaptive & ~ctrl_adaptive(EngSpatial);
  logic [LineW-1:0] issued[$];
  int region = 0;

  // four samples are enough to judge an epoch, and level 0 passes one trigger in eight
  l2.memory_latency = 30;
  reg_write(RegCtrl, adaptive);
  reg_write(RegEpoch, EpochLength);
  reg_write(RegFbctl, (1024 << 16) | (3 << 12) | 4);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  // two generations of the full region at offset 16
  for (int round = 0; round < 2; round++) begin
    spatial_learn(pc, line_of(52'h0_7400_0000) + LineW'(round) * RegionLines, 16, '1);
    spatial_fill(64'h0000_0000_8005_7404, line_of(52'h0_7500_0000
                 ) + LineW'(66 * round) * RegionLines, 66);
  end
  wait_idle();

  // epoch 1, adaptive at level 2: 32 lines never used
  spatial_sa_replays("level 2", pc, region, 2, 16, 4, 0, issued);
  eng_pad_to(EpochLength, pad_pc, pad_addr);
  eng_check_level("after epoch 1", EngSpatial, 1);

  // epoch 2, static: the static row, and the level stays
  reg_write(RegCtrl, static_mode);
  eng_pad_to(EpochLength + 20, pad_pc, pad_addr);
  spatial_sa_replays("static", pc, region, 2, 64, 8, 0, issued);
  eng_pad_to(2 * EpochLength, pad_pc, pad_addr);
  eng_check_level("after the static epoch 2", EngSpatial, 1);

  // epoch 3, adaptive at level 1
  reg_write(RegCtrl, adaptive);
  eng_pad_to(2 * EpochLength + 20, pad_pc, pad_addr);
  spatial_sa_replays("level 1", pc, region, 4, 8, 2, 0, issued);
  eng_pad_to(3 * EpochLength, pad_pc, pad_addr);
  eng_check_level("after epoch 3", EngSpatial, 0);

  // epochs 4 and 5 at level 0: one trigger in eight, and every line it brings is used. The
  // engine fell at the end of epoch 3, so it climbs only at the second end at level 0.
  for (int epoch = 4; epoch <= 5; epoch++) begin
    eng_pad_to((epoch - 1) * EpochLength + 20, pad_pc, pad_addr);
    issued.delete();
    spatial_sa_replays($sformatf("level 0, epoch %0d", epoch), pc, region, 8, 4, 1, 1, issued);
    foreach (issued[i]) begin
      direct_access(pc + 64'h10, {issued[i], 6'h0}, 1);
      direct_gap(3);
    end
    eng_pad_to(epoch * EpochLength, pad_pc, pad_addr);
    eng_check_level($sformatf("after epoch %0d", epoch), EngSpatial, epoch == 4 ? 0 : 1);
  end
  $display(
      "figure: spatial_static_adaptive levels 1, 1 (static), 0, 0, 1 as expected, %0d lines at level 0 in epoch 5",
      issued.size());
endtask
