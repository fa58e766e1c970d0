package apf_tb_pkg;

  // REGISTER MAP
  // Mirror of sw/apf_regs.h, compared with the header by apf_tb_regs_check() at time zero.
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegHwcfg = 'h004;
  localparam int unsigned RegCtrl = 'h008;
  localparam int unsigned RegCmd = 'h00C;
  localparam int unsigned RegStatus = 'h010;
  localparam int unsigned RegLevels = 'h014;
  localparam int unsigned RegIssue = 'h018;
  localparam int unsigned RegAge = 'h01C;
  localparam int unsigned RegEpoch = 'h020;
  localparam int unsigned RegFbthr = 'h024;
  localparam int unsigned RegFbctl = 'h028;
  localparam int unsigned RegMeshceil = 'h02C;
  localparam int unsigned RegStride = 'h030;
  localparam int unsigned RegStream = 'h034;

  localparam int unsigned IdValue = 'h41504601;
  localparam int unsigned EnginesBuiltMask = 'hF;

  localparam int unsigned CmdFlush = 'h1;
  localparam int unsigned CmdClearCounters = 'h2;
  localparam int unsigned CmdClearTimeout = 'h4;

  localparam int unsigned StatusInflightMask = 'h3F;
  localparam int unsigned StatusSweepBit = 8;
  localparam int unsigned StatusTimeoutBit = 9;

  // reset values
  localparam int unsigned CtrlReset = 'h00000FF3;
  localparam int unsigned LevelsReset = 'h00002222;
  localparam int unsigned IssueReset = 'h00004130;
  localparam int unsigned AgeReset = 'h01000020;
  localparam int unsigned EpochReset = 'h00001000;
  localparam int unsigned FbthrReset = 'h402080C0;
  localparam int unsigned FbctlReset = 'h04004020;
  localparam int unsigned MeshceilReset = 'h00001244;
  localparam int unsigned StrideReset = 'h00000001;
  localparam int unsigned StreamReset = 'h00000208;
  localparam int unsigned RowStaticReset = 'h00010410;

  localparam int unsigned NumEngCounters = 9;
  localparam int unsigned NumGlobalCounters = 8;

  // engine counter offsets within the engine block
  localparam int unsigned CntIssued = 'h00;
  localparam int unsigned CntUseful = 'h04;
  localparam int unsigned CntLate = 'h08;
  localparam int unsigned CntUseless = 'h0C;
  localparam int unsigned CntIntakeDrop = 'h10;
  localparam int unsigned CntBurstDrop = 'h14;
  localparam int unsigned CntBurstAgeOut = 'h18;
  localparam int unsigned CntQueueFullDrop = 'h1C;
  localparam int unsigned CntQueueReplace = 'h20;

  // global counters
  localparam int unsigned CntDemand = 'h300;
  localparam int unsigned CntFiltered = 'h304;
  localparam int unsigned CntPollutionHit = 'h308;
  localparam int unsigned CntSpurious = 'h30C;
  localparam int unsigned CntTimeout = 'h310;
  localparam int unsigned CntQueueAgeOut = 'h314;
  localparam int unsigned CntEpoch = 'h318;
  localparam int unsigned CntPatternWriteDrop = 'h31C;

  // epoch registers, offsets within the engine block and the global ones
  localparam int unsigned EpIssued = 'h0;
  localparam int unsigned EpUseful = 'h4;
  localparam int unsigned EpLate = 'h8;
  localparam int unsigned EpUseless = 'hC;
  localparam int unsigned NumEpEngRegs = 4;
  localparam int unsigned RegEpMiss = 'h440;
  localparam int unsigned RegEpPoll = 'h444;
  localparam int unsigned RegEpMesh = 'h448;
  localparam int unsigned EpCountMask = 'hFF_FFFF;
  localparam int unsigned EpMeshMask = 'h3;

  // names used by apb_errors
  localparam int unsigned CntPatternDrop = CntPatternWriteDrop;
  localparam int unsigned EpEngineBase = 'h400;
  localparam int unsigned EpMiss = RegEpMiss;
  localparam int unsigned EpPoll = RegEpPoll;
  localparam int unsigned EpMesh = RegEpMesh;

  function automatic bit engine_built(int unsigned engine);
    return ((EnginesBuiltMask >> engine) & 1) != 0;
  endfunction

  // CTRL bits of one engine
  function automatic int unsigned ctrl_enable(int unsigned engine);
    return 1 << (4 + engine);
  endfunction

  function automatic int unsigned ctrl_adaptive(int unsigned engine);
    return 1 << (8 + engine);
  endfunction

  function automatic int unsigned stream_value(int unsigned window, int unsigned confirmations);
    return (window & 'h7F) | ((confirmations & 3) << 8);
  endfunction

  function automatic int unsigned reg_eng_static(int unsigned engine);
    return 'h100 + 'h20 * engine;
  endfunction

  function automatic int unsigned reg_eng_level(int unsigned engine, int unsigned level);
    return 'h100 + 'h20 * engine + 'h4 + 'h4 * level;
  endfunction

  function automatic int unsigned cnt_eng(int unsigned engine, int unsigned offset);
    return 'h200 + 'h40 * engine + offset;
  endfunction

  function automatic int unsigned reg_epoch(int unsigned engine, int unsigned offset);
    return 'h400 + 'h10 * engine + offset;
  endfunction

  function automatic int unsigned row_reset(int unsigned level);
    int unsigned degree[5] = '{1, 2, 4, 6, 8};
    return row(4 << level, degree[level], 1);
  endfunction

  // The correlation engine's LEVEL1 row resets to one successor
  function automatic int unsigned row_reset_engine(int unsigned engine, int unsigned level);
    if (engine == 3 && level == 1) return row(8, 1, 1);
    return row_reset(level);
  endfunction

  function automatic int unsigned row(int unsigned distance, int unsigned degree,
                                      int unsigned l2_fill);
    return (distance & 'h7F) | ((degree & 'hF) << 8) | ((l2_fill & 1) << 16);
  endfunction

  function automatic int unsigned issue_value(int unsigned cap, int unsigned l2_fill_threshold,
                                              int unsigned llc_sample);
    return (cap & 'h3F) | ((l2_fill_threshold & 3) << 8) | ((llc_sample & 7) << 12);
  endfunction

  function automatic int unsigned age_value(int unsigned queue_limit, int unsigned timeout);
    return (queue_limit & 'hFFF) | ((timeout & 'hFFF) << 16);
  endfunction

  // HEADER CHECK
  import "DPI-C" function int unsigned apf_tb_header_value(input int index);
  import "DPI-C" function string apf_tb_header_name(input int index);

  function automatic string regs_mirror_check();
    int unsigned mirror[$];
    mirror = '{
        RegId,
        RegHwcfg,
        RegCtrl,
        RegCmd,
        RegStatus,
        RegLevels,
        RegIssue,
        RegAge,
        RegEpoch,
        RegFbthr,
        RegFbctl,
        RegMeshceil,
        RegStride,
        IdValue,
        EnginesBuiltMask,
        CtrlReset,
        IssueReset,
        AgeReset,
        EpochReset,
        FbthrReset,
        FbctlReset,
        MeshceilReset,
        StrideReset,
        RowStaticReset,
        cnt_eng(0, CntIssued),
        cnt_eng(0, CntQueueReplace),
        CntDemand,
        CntSpurious,
        CntTimeout,
        CntQueueAgeOut,
        CntEpoch,
        reg_eng_static(1),
        reg_eng_level(0, 4),
        row_reset(0),
        row_reset(3),
        row(64, 8, 1),
        issue_value(48, 1, 4),
        age_value(32, 256),
        CmdFlush,
        CmdClearCounters,
        CmdClearTimeout,
        StatusInflightMask,
        1 << StatusTimeoutBit,
        cnt_eng(0, CntBurstAgeOut),
        cnt_eng(0, CntQueueFullDrop),
        cnt_eng(0, CntBurstDrop),
        RegStream,
        StreamReset,
        stream_value(64, 3),
        LevelsReset,
        NumGlobalCounters,
        CntPatternWriteDrop,
        1 << StatusSweepBit,
        RegEpMiss,
        RegEpPoll,
        RegEpMesh,
        EpCountMask,
        EpMeshMask
    };
    for (int engine = 0; engine < 4; engine++)
    mirror = {
      mirror,
      cnt_eng(engine, CntIntakeDrop),
      reg_eng_static(engine),
      reg_eng_level(engine, 4),
      reg_epoch(engine, EpIssued),
      reg_epoch(engine, EpUseful),
      reg_epoch(engine, EpLate),
      reg_epoch(engine, EpUseless)
    };
    for (int engine = 0; engine < 4; engine++) mirror = {mirror, row_reset_engine(engine, 1)};
    foreach (mirror[i]) begin
      if (mirror[i] != apf_tb_header_value(i))
        return $sformatf(
            "register mirror entry %0d (%s) is 0x%0h, header has 0x%0h",
            i,
            apf_tb_header_name(
                i
            ),
            mirror[i],
            apf_tb_header_value(
                i
            )
        );
    end
    if (apf_tb_header_value(mirror.size()) != 32'hFFFF_FFFF)
      return "register mirror and header check list differ in length";
    return "";
  endfunction

  // MODEL SIZE CHECK
  import "DPI-C" function int unsigned apf_tb_model_size(input int index);
  import "DPI-C" function string apf_tb_model_size_field(input int index);
  import "DPI-C" function string apf_tb_model_size_macro(input int index);

  // The design and the reference model each take their table sizes from their own source, so
  // a build that selects different configurations for the two fails before the first cycle.
  function automatic string model_size_check();
    int unsigned size[string];
    int index;
    size["FilterEntries"] = apf_pkg::DefaultCfg.FilterEntries;
    size["IntakeDepth"] = apf_pkg::DefaultCfg.IntakeDepth;
    size["BurstDepth"] = apf_pkg::DefaultCfg.BurstDepth;
    size["StrideSets"] = apf_pkg::DefaultCfg.StrideSets;
    size["StrideWays"] = apf_pkg::DefaultCfg.StrideWays;
    size["PendingEntries"] = apf_pkg::DefaultCfg.PendingEntries;
    size["RecentEntries"] = apf_pkg::DefaultCfg.RecentEntries;
    size["InflightEntries"] = apf_pkg::DefaultCfg.InflightEntries;
    size["PollutionBits"] = apf_pkg::DefaultCfg.PollutionBits;
    size["StreamTrackers"] = apf_pkg::DefaultCfg.StreamTrackers;
    size["SpatialRegions"] = apf_pkg::DefaultCfg.SpatialRegions;
    size["PatternEntries"] = apf_pkg::DefaultCfg.PatternEntries;
    size["PatternBuffer"] = apf_pkg::DefaultCfg.PatternBuffer;
    size["CorrEntries"] = apf_pkg::DefaultCfg.CorrEntries;
    size["CorrHistory"] = apf_pkg::DefaultCfg.CorrHistory;

    for (index = 0; apf_tb_model_size_field(index) != ""; index++) begin
      string field = apf_tb_model_size_field(index);
      if (!size.exists(field))
        return $sformatf(
            "model size entry %0d names %s, which the configuration lacks", index, field
        );
      if (apf_tb_model_size(index) != size[field])
        return $sformatf(
            "model size %s (%s) is %0d, the design is built with %0d",
            field,
            apf_tb_model_size_macro(
                index
            ),
            apf_tb_model_size(
                index
            ),
            size[field]
        );
    end
    if (index == 0) return "the model reports no table sizes";
    return "";
  endfunction

  // STIMULUS RANDOMNESS
  // A plain xorshift generator seeded from +seed keeps runs reproducible across simulator versions.
  class apf_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // uniform in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    function bit chance(int per_mille);
      return int'(next() % 1000) < per_mille;
    endfunction
  endclass

endpackage
