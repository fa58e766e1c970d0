task automatic test_rev_buffer_rate();
  localparam int Phase = 100;
  localparam int BufferWrites = 4;
  logic [LineW-1:0] learn = line_of(52'h0_A400_0000);
  logic [LineW-1:0] filler = line_of(52'h0_A000_0000);
  logic [LineW-1:0] phase = line_of(52'h0_A100_0000);
  logic [LineW-1:0] replay = line_of(52'h0_A200_0000);
  logic [LineW-1:0] refill = line_of(52'h0_A300_0000);
  logic [PcW-1:0] filler_pc = 64'h0000_0000_800D_4000;
  logic [PcW-1:0] pcs[Phase];
  int triggers[Phase];
  int seconds[Phase];
  logic [31:0] drops;
  int kept = 0;

  l2.memory_latency = 30;
  l2.demand_mshrs = 1 << 20;
  reg_write(RegCtrl, rev_ctrl(1 << EngSpatial, 1, 0));
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  eng_sweep_done();
  set_exact(1);

  // Every footprint is stored once at a slow rate, unconfirmed, and the table is then full of
  // filler generations. A generation has its own pattern index: the PC fixes the hash's low six
  // bits and the trigger offset the rest.
  for (int g = 0; g < Phase; g++) begin
    pcs[g] = rev_spatial_pc(g % 64);
    triggers[g] = 2 + 13 * (g / 64) + rng.range(0, 1);
    seconds[g] = triggers[g] + rng.range(1, 12);
    direct_access(pcs[g], {learn + LineW'(g) * RegionLines + LineW'(triggers[g]), 6'h0}, 1);
    direct_gap(2);
    direct_access(pcs[g], {learn + LineW'(g) * RegionLines + LineW'(seconds[g]), 6'h0}, 1);
    direct_gap(2);
  end
  spatial_fill(filler_pc, filler, 64);
  rev_check_counter("before the phase", EngPatternDropCounter, drops);
  if (drops != 0) test_fail($sformatf("%0d pattern write drops before the phase", drops));

  // Each cycle carries the two lines of one new region on lanes 0 and 1, which leave the FIFO
  // together, so the phase allocates once a cycle and every cycle's port goes to a read. Each
  // generation reads its stored footprint and confirms it when it ends.
  for (int g = 0; g < Phase; g++) begin
    direct_access(pcs[g], {phase + LineW'(g) * RegionLines + LineW'(triggers[g]), 6'h0}, 1);
    direct_access(pcs[g], {phase + LineW'(g) * RegionLines + LineW'(seconds[g]), 6'h0}, 1);
  end
  rev_check_counter("after the phase", EngPatternDropCounter, drops);

  // The 100 allocations replace the 64 filler generations and then the phase's first 36. With
  // no free port cycle the buffer keeps the last four writes of the 100.
  $display("figure: rev_buffer_rate %0d allocations at one a cycle: %0d pattern write drops, %0d by the specification's buffer",
           Phase, drops, Phase - BufferWrites);
  if (drops != Phase - BufferWrites)
    test_fail($sformatf("%0d pattern write drops, expected %0d", drops, Phase - BufferWrites));

  // The other generations end slowly, so their writes all reach the table
  spatial_fill(filler_pc, refill, 64);
  wait_idle();

  // Generations 0 to 31 lost their confirmed writes and leave the unconfirmed ones of the first
  // pass, 32 to 35 kept theirs in the buffer, and the rest were written after the phase.
  for (int g = 0; g < Phase; g++) begin
    logic [RegionLines-1:0] pattern = '0;
    if (g >= Phase - 64 - BufferWrites) begin
      pattern = (RegionLines'(1) << triggers[g]) | (RegionLines'(1) << seconds[g]);
      kept++;
    end
    spatial_replay($sformatf("generation %0d", g), pcs[g], replay + LineW'(g) * RegionLines,
                   triggers[g], pattern, 64, 8);
  end
  $display("figure: rev_buffer_rate %0d of %0d generations replayed", kept, Phase);
endtask
