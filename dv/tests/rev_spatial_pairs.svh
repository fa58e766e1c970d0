typedef enum int {
  RevPairSame,
  RevPairRegions,
  RevPairCovered
} rev_pair_e;

typedef enum int {
  RevActNone,
  RevActDegree,
  RevActFlush
} rev_action_e;

localparam logic [PcW-1:0] RevPairPcA = 64'h0000_0000_800F_0024;
localparam logic [PcW-1:0] RevPairPcB = 64'h0000_0000_800F_0148;
localparam logic [PcW-1:0] RevPairPcS = 64'h0000_0000_800F_0290;
localparam logic [PcW-1:0] RevPairFillerPc = 64'h0000_0000_800F_03A0;
localparam int RevPairTriggerA = 9;
localparam int RevPairTriggerB = 20;

logic [LineW-1:0] rev_pair_next;  // next unused spatial region, as a line
int               rev_pair_fillers;

function automatic logic [LineW-1:0] rev_pair_region();
  rev_pair_next += LineW'(RegionLines * rng.range(1, 3));
  return rev_pair_next;
endfunction

// Confirmed patterns of A and B in the pattern table, the engine at distance 64 and degree 8.
// A pattern is replayed only once a second generation of its trigger has shared a line with
// it, so each is learned twice.
task automatic rev_pairs_learn(input logic [RegionLines-1:0] pattern_a,
                               input logic [RegionLines-1:0] pattern_b);
  reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
  repeat (2) begin
    spatial_learn(RevPairPcA, rev_pair_region(), RevPairTriggerA, pattern_a);
    spatial_learn(RevPairPcB, rev_pair_region(), RevPairTriggerB, pattern_b);
    for (int i = 0; i < 64; i++) begin
      direct_access(RevPairFillerPc, {rev_pair_region(), 6'h0}, 1);
      direct_gap(1);
    end
  end
  wait_idle();
endtask

// One pair after preload cycles of two fresh-region fillers each, with the action's register
// write offset cycles after the pair's port cycle. Returns the spatial requests it produced.
task automatic rev_pairs_trial(input rev_pair_e kind, input rev_action_e action,
                               input int offset, input int preload, output int requests);
  logic [LineW-1:0] region = rev_pair_region();
  logic [LineW-1:0] other = rev_pair_region();
  logic [LineW-1:0] lane0;
  logic [LineW-1:0] lane1;
  logic [PcW-1:0] pc0 = RevPairPcA;
  logic [PcW-1:0] pc1 = RevPairPcA;
  bit large0 = 1;
  longint pair_edge = -1;
  longint write_edge = -1;
  int first = eng_issues.size();
  int first_access = eng_accesses.size();
  string where;

  case (kind)
    RevPairSame: begin
      lane0 = region + LineW'(RevPairTriggerA);
      lane1 = region + LineW'(RevPairTriggerA + 3);
    end
    RevPairRegions: begin
      lane0 = region + LineW'(RevPairTriggerA);
      lane1 = other + LineW'(RevPairTriggerB);
      pc1 = RevPairPcB;
    end
    default: begin
      // S walks back 4,032 bytes on 4 KiB pages from offset 3 of a page, so its third access
      // is covered, sits at offset 5 of a region that no generation holds, and its stride
      // candidates leave the page.
      logic [LineW-1:0] page = (region + 46'h1000) & ~LineW'(63);
      rev_pair_next = page + 46'h100;
      reg_write(RegCtrl, rev_ctrl((1 << EngSpatial) | (1 << EngStride), 1, 0));
      direct_access(RevPairPcS, {page + 46'd3, 6'h0}, 0);
      direct_gap(8);
      direct_access(RevPairPcS, {page + 46'd3 - 46'd63, 6'h0}, 0);
      wait_idle();
      lane0 = page + 46'd3 - 46'd126;
      lane1 = (lane0 & ~LineW'(RegionLines - 1)) + LineW'(RevPairTriggerA);
      pc0 = RevPairPcS;
      large0 = 0;
    end
  endcase

  // Fillers two a cycle in fresh regions, then the pair on lanes 0 and 1. Each filler has a PC
  // of its own, so the stride engine never covers one or proposes a line.
  for (int i = 0; i < 2 * preload; i++) begin
    rev_pair_fillers = (rev_pair_fillers + 1) % 4096;
    direct_access(RevPairFillerPc + 64'h1_0000 + 64'(4 * rev_pair_fillers),
                  {rev_pair_region(), 6'h0}, 1);
  end
  direct_access(pc0, {lane0, 6'h0}, large0);
  direct_access(pc1, {lane1, 6'h0}, 1);
  case (action)
    RevActDegree:
      rev_write_after(preload + offset, reg_eng_static(EngSpatial), row(64, 1, 1), write_edge);
    RevActFlush: begin
      wait_cycles(preload + offset);
      if (l2.held_total != 0) test_fail("the L2 holds a prefetch at the flush");
      rev_write_after(0, RegCmd, CmdFlush, write_edge);
    end
    default: ;
  endcase
  wait_idle();

  for (int i = first_access; i < eng_accesses.size(); i++)
    if (eng_accesses[i].line == lane0 && eng_accesses[i].lane == 0) pair_edge = eng_accesses[i].cycle;
  if (pair_edge < 0) test_fail("the pair was not seen on lane 0");
  if (action != RevActNone && write_edge - pair_edge != offset)
    test_fail($sformatf("register write %0d cycles after the pair, planned %0d",
                        write_edge - pair_edge, offset));
  requests = 0;
  for (int i = first; i < eng_issues.size(); i++) if (eng_issues[i].source == EngSpatial) requests++;
  where = $sformatf("pair %s, %s at %0d, %0d preload cycles", kind.name(), action.name(),
                    offset, preload);
  $display("%s: %0d spatial requests", where, requests);

  if (kind == RevPairCovered) reg_write(RegCtrl, rev_ctrl(1 << EngSpatial, 1, 0));
  if (action == RevActDegree) reg_write(reg_eng_static(EngSpatial), row(64, 8, 1));
endtask

task automatic test_rev_spatial_pairs();
  localparam int Preloads[4] = '{0, 2, 5, 9};
  logic [RegionLines-1:0] pattern_a = RegionLines'(rng.next()) | 32'h0000_3E00;
  logic [RegionLines-1:0] pattern_b = RegionLines'(rng.next()) | 32'h0078_0000;
  logic [31:0] intake_drops;
  logic [31:0] pattern_drops;
  int trials = 0;
  int productive = 0;
  int requests;

  l2.memory_latency = 30;
  l2.demand_mshrs = 1 << 20;
  rev_pair_next = line_of(52'h0_E000_0000);
  reg_write(RegCtrl, rev_ctrl(1 << EngSpatial, 1, 0));
  eng_sweep_done();
  set_exact(1);

  for (int kind = RevPairSame; kind <= RevPairCovered; kind++) begin
    for (int action = RevActNone; action <= RevActFlush; action++) begin
      int offsets = action == RevActNone ? 1 : action == RevActDegree ? 9 : 10;
      for (int offset = 0; offset < offsets; offset++) begin
        // the plain pairs go without preload and must replay A's pattern
        int preload = action == RevActNone ? 0 : Preloads[rng.range(0, 3)];
        rev_pairs_learn(pattern_a, pattern_b);
        rev_pairs_trial(rev_pair_e'(kind), rev_action_e'(action), offset, preload, requests);
        trials++;
        if (requests > 0) productive++;
        if (action == RevActNone && requests == 0)
          test_fail($sformatf("pair %s without preload or write issued no spatial request",
                              rev_pair_e'(kind)));
        if (action == RevActFlush) eng_sweep_done();

        // both drop counters after every trial, so that a difference names its trial
        rev_check_counter("spatial intake drops", cnt_eng(EngSpatial, CntIntakeDrop),
                          intake_drops);
        rev_check_counter("pattern write drops", EngPatternDropCounter, pattern_drops);
      end
    end
  end

  rev_check_counter("spatial intake drops", cnt_eng(EngSpatial, CntIntakeDrop), intake_drops);
  rev_check_counter("pattern write drops", EngPatternDropCounter, pattern_drops);
  $display("figure: rev_spatial_pairs %0d trials, %0d with spatial requests, %0d intake drops, %0d pattern write drops",
           trials, productive, intake_drops, pattern_drops);
endtask
