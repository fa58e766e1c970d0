// Shared types, configuration and hash functions of the Aylmer-PF prefetch engine.
package apf_pkg;

  // ADDRESS AND PORT WIDTHS
  localparam int unsigned PaW = 52;  // physical byte address
  localparam int unsigned LineOffW = 6;  // 64-byte lines
  localparam int unsigned LineW = PaW - LineOffW;
  localparam int unsigned PcW = 64;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned ConfW = 2;
  localparam int unsigned MeshW = 2;
  localparam int unsigned NumMesh = 4;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // ENGINES AND LEVELS
  localparam int unsigned NumEngines = 4;
  localparam int unsigned NumLevels = 5;
  localparam int unsigned LevelW = 3;
  localparam int unsigned ResetLevel = 2;
  localparam int unsigned DistW = 7;  // distance 1..64
  localparam int unsigned DegW = 4;  // degree 1..8
  localparam int unsigned MaxDistance = 64;
  localparam int unsigned MaxDegree = 8;
  localparam logic [NumEngines-1:0] EnginesOnAtReset = 4'b1111;

  // ISSUE SIDE
  localparam int unsigned MaxInflight = 48;
  // Issue-side widths cover the full-size tables. A smaller configuration drives the
  // same fields and leaves their upper bits zero.
  localparam int unsigned OutstandW = $clog2(MaxInflight + 1);  // 0..48
  localparam int unsigned MaxPending = 16;
  localparam int unsigned QueueAgeOutW = $clog2(MaxPending + 1);  // 0..16 entries a cycle
  localparam int unsigned TickCycles = 16;  // age and timeout granule
  localparam int unsigned TickW = 4;
  localparam int unsigned AgeW = 12;  // ages in ticks

  // FEEDBACK
  localparam int unsigned EpochW = 17;  // epoch length 1,024..65,536
  localparam int unsigned MinEpoch = 1024;
  localparam int unsigned MaxEpoch = 65536;
  localparam int unsigned GenFlipAccess = 15;  // new levels from the 16th access
  localparam int unsigned FracW = 8;  // thresholds in 1/256
  localparam int unsigned EpochCountW = 24;  // per-epoch event counts, saturating
  localparam int unsigned MinSamplesW = 10;
  localparam int unsigned SampleShiftW = 3;
  localparam int unsigned PollClearW = 16;

  // STRIDE TABLE FIELDS
  localparam int unsigned PcHashW = 16;
  localparam int unsigned StrideLastW = 24;  // low bits of the last byte address
  localparam int unsigned StrideW = 22;  // signed byte stride, |stride| < 2 MiB
  localparam int unsigned AheadW = 7;  // run-ahead 0..64 strides

  // SPATIAL AND CORRELATION
  localparam int unsigned RegionLines = 32;  // 2 KiB spatial regions
  localparam int unsigned RegionOffW = 5;
  localparam int unsigned PatternTagW = 5;
  localparam int unsigned CorrTagW = 21;  // line bits 31:11 or hash bits 20:0
  localparam int unsigned CorrHashW = 11;  // full-size index of either way
  localparam int unsigned CorrProductW = CorrHashW + CorrTagW;
  localparam logic [CorrProductW-1:0] CorrMultiplier = 32'h3BFBA091;
  localparam int unsigned CorrWays = 2;
  localparam int unsigned CorrStampW = 8;  // training count and entry stamp
  localparam logic [ConfW-1:0] SpatialConf = 2'd2;
  localparam logic [ConfW-1:0] CorrConf = 2'd1;

  // COUNTERS
  localparam int unsigned CounterW = 32;

  // CONFIGURATION
  typedef struct packed {
    int unsigned FilterEntries;
    int unsigned IntakeDepth;
    int unsigned BurstDepth;
    int unsigned StrideSets;
    int unsigned StrideWays;
    int unsigned PendingEntries;
    int unsigned RecentEntries;
    int unsigned InflightEntries;
    int unsigned PollutionBits;
    int unsigned StreamTrackers;
    int unsigned SpatialRegions;
    int unsigned PatternEntries;
    int unsigned PatternBuffer;
    int unsigned CorrEntries;  // successor entries over both ways
    int unsigned CorrHistory;
  } cfg_t;

  localparam cfg_t FullCfg = '{
      FilterEntries: 32,
      IntakeDepth: 8,
      BurstDepth: 4,
      StrideSets: 32,
      StrideWays: 8,
      PendingEntries: 16,
      RecentEntries: 64,
      InflightEntries: 48,
      PollutionBits: 4096,
      StreamTrackers: 32,
      SpatialRegions: 64,
      PatternEntries: 2048,
      PatternBuffer: 4,
      CorrEntries: 4096,
      CorrHistory: 64
  };

  // Reduced sizes for layout and a short smoke run
  localparam cfg_t SmallCfg = '{
      FilterEntries: 8,
      IntakeDepth: 4,
      BurstDepth: 2,
      StrideSets: 4,
      StrideWays: 2,
      PendingEntries: 4,
      RecentEntries: 8,
      InflightEntries: 8,
      PollutionBits: 256,
      StreamTrackers: 4,
      SpatialRegions: 8,
      PatternEntries: 64,
      PatternBuffer: 2,
      CorrEntries: 64,
      CorrHistory: 8
  };

  // A build defines APF_SMALL to take the reduced sizes everywhere
`ifdef APF_SMALL
  localparam cfg_t DefaultCfg = SmallCfg;
`else
  localparam cfg_t DefaultCfg = FullCfg;
`endif

  // ENUMS
  typedef enum logic [1:0] {
    AccHit   = 2'd0,
    AccMiss  = 2'd1,
    AccPfHit = 2'd2,
    AccRsvd  = 2'd3
  } access_e;

  typedef enum logic [1:0] {
    EngStride  = 2'd0,
    EngStream  = 2'd1,
    EngSpatial = 2'd2,
    EngCorr    = 2'd3
  } engine_e;

  typedef enum logic {
    FillL2  = 1'b0,
    FillLlc = 1'b1
  } fill_e;

  typedef enum logic [1:0] {
    FbFillDone    = 2'd0,
    FbLateMerge   = 2'd1,
    FbFirstUse    = 2'd2,
    FbEvictUnused = 2'd3
  } fb_kind_e;

  // PORT STRUCTS
  typedef struct packed {
    logic           valid;
    logic [PcW-1:0] pc;
    logic [PaW-1:0] addr;
    access_e        kind;
    logic           large_page;
  } train_lane_t;

  typedef struct packed {
    logic [LineW-1:0] line;
    fill_e            fill;
    engine_e          source;
    logic [ConfW-1:0] conf;
  } issue_req_t;

  typedef struct packed {
    logic             valid;
    fb_kind_e         kind;
    logic [LineW-1:0] line;
    engine_e          source;
    logic             victim_valid;
    logic [LineW-1:0] victim_line;
  } feedback_t;

  // INTERNAL STRUCTS
  typedef struct packed {
    logic           valid;
    logic [PcW-1:0] pc;
    logic [PaW-1:0] addr;
    access_e        kind;
    logic           large_page;
    logic           gen;         // level generation stamp
    logic           covered;     // the stride engine covers it
  } obs_t;

  typedef struct packed {
    logic [PaW-1:0]            addr;          // first candidate, bytes
    logic signed [StrideW-1:0] step;          // bytes between candidates
    logic [DegW-1:0]           count;         // 1..8
    logic [LineW-1:0]          trigger_line;
    logic                      region_2m;
    logic [ConfW-1:0]          conf;
    fill_e                     fill;
    engine_e                   source;
  } burst_t;

  typedef struct packed {
    logic [LineW-1:0] line;
    logic [LineW-1:0] trigger_line;
    logic             region_2m;
    logic             no_limit;      // recorded lines, no region check
    logic [ConfW-1:0] conf;
    fill_e            fill;
    engine_e          source;
  } cand_t;

  // SETTINGS
  typedef struct packed {
    logic [DistW-1:0] distance;
    logic [DegW-1:0]  degree;
    logic             l2_fill;
  } level_row_t;

  typedef struct packed {
    logic                       enable;      // already ANDed with the global enable
    logic                       adaptive;
    level_row_t                 static_row;
    level_row_t [NumLevels-1:0] rows;
  } engine_cfg_t;

  // Static row, or the row of the level, with levels above the top one read as the top one
  function automatic level_row_t row_of(input engine_cfg_t cfg, input logic [LevelW-1:0] level);
    if (!cfg.adaptive) return cfg.static_row;
    if (level >= LevelW'(NumLevels)) return cfg.rows[NumLevels-1];
    return cfg.rows[level];
  endfunction

  typedef struct packed {
    engine_cfg_t [NumEngines-1:0]   engine;
    logic                           region_2m;
    logic [OutstandW-1:0]           cap;
    logic [ConfW-1:0]               l2_fill_threshold;
    logic [SampleShiftW-1:0]        llc_sample;
    logic [AgeW-1:0]                age_limit;
    logic [AgeW-1:0]                inflight_timeout;
    logic [EpochW-1:0]              epoch_length;
    logic [FracW-1:0]               accuracy_high;
    logic [FracW-1:0]               accuracy_low;
    logic [FracW-1:0]               lateness;
    logic [FracW-1:0]               pollution;
    logic [MinSamplesW-1:0]         min_samples;
    logic [SampleShiftW-1:0]        level0_shift;
    logic [PollClearW-1:0]          poll_clear_interval;
    logic [NumMesh-1:0][LevelW-1:0] mesh_ceiling;
    logic [ConfW-1:0]               stride_conf_threshold;
    logic [DistW-1:0]               stream_window;
    logic [ConfW-1:0]               stream_confirmations;
  } settings_t;

  typedef struct packed {
    logic flush;
    logic clear_counters;
    logic clear_timeout;
  } cmd_t;

  // EVENTS TO THE COUNTERS
  typedef struct packed {
    logic [1:0]                 demand;       // 0..2 accesses this cycle
    logic [1:0]                 filtered;
    logic [NumEngines-1:0][1:0] intake_drop;
    logic                       epoch;
  } train_events_t;

  typedef struct packed {
    logic [1:0] burst_drop;
    logic       burst_age_out;
  } burst_events_t;

  typedef struct packed {
    logic [NumEngines-1:0]   issued;           // handshakes by source
    logic [NumEngines-1:0]   queue_full_drop;
    logic [NumEngines-1:0]   queue_replace;
    logic [QueueAgeOutW-1:0] queue_age_out;    // entries aged out this cycle
    logic                    spurious;
    logic [OutstandW-1:0]    timeout;          // entries timed out this cycle
  } issue_events_t;

  typedef struct packed {
    logic [1:0] sweep_drop;    // accesses dropped while the table sweep runs
    logic       pattern_drop;  // pattern write dropped at a full buffer
  } table_events_t;

  typedef struct packed {
    logic [NumEngines-1:0] useful;
    logic [NumEngines-1:0] late;
    logic [NumEngines-1:0] useless;
    logic [1:0]            pollution_hit;
  } fb_events_t;

  // LAST EPOCH
  typedef struct packed {
    logic [EpochCountW-1:0] issued;
    logic [EpochCountW-1:0] useful;
    logic [EpochCountW-1:0] late;
    logic [EpochCountW-1:0] useless;
  } epoch_engine_t;

  typedef struct packed {
    epoch_engine_t [NumEngines-1:0] engine;
    logic [EpochCountW-1:0]         misses;
    logic [EpochCountW-1:0]         pollution;
    logic [MeshW-1:0]               mesh;
  } epoch_stats_t;

  // HASHES
  function automatic logic [PcHashW-1:0] pc_hash(input logic [PcW-1:0] pc);
    return pc[17:2] ^ pc[33:18] ^ pc[49:34] ^ {2'b00, pc[63:50]};
  endfunction

  function automatic logic [11:0] line_hash(input logic [LineW-1:0] line);
    return line[11:0] ^ line[23:12] ^ line[35:24] ^ {2'b00, line[45:36]};
  endfunction

  // Canonical signed digits of CorrMultiplier, lowest first
  localparam int unsigned CorrDigits = 8;
  localparam int unsigned CorrShiftW = 5;
  localparam logic [CorrDigits-1:0][CorrShiftW-1:0] CorrDigitShift = {
    5'd30, 5'd26, 5'd18, 5'd15, 5'd13, 5'd7, 5'd4, 5'd0
  };
  localparam logic [CorrDigits-1:0] CorrDigitNegative = 8'b0111_0000;

  function automatic logic [CorrProductW-1:0] corr_digit_sum();
    logic [CorrProductW-1:0] sum;
    sum = '0;
    for (int k = 0; k < CorrDigits; k++) begin
      if (CorrDigitNegative[k]) sum = sum - (CorrProductW'(1) << CorrDigitShift[k]);
      else sum = sum + (CorrProductW'(1) << CorrDigitShift[k]);
    end
    return sum;
  endfunction

  // Each subtracted copy enters inverted, and its missing 2^shift joins this constant operand
  function automatic logic [CorrProductW-1:0] corr_negation();
    logic [CorrProductW-1:0] sum;
    sum = '0;
    for (int k = 0; k < CorrDigits; k++) begin
      if (CorrDigitNegative[k]) sum = sum + (CorrProductW'(1) << CorrDigitShift[k]);
    end
    return sum;
  endfunction

  localparam logic [CorrProductW-1:0] CorrDigitSum = corr_digit_sum();
  localparam logic [CorrProductW-1:0] CorrNegation = corr_negation();

  typedef struct packed {
    logic [CorrProductW-1:0] sum;
    logic [CorrProductW-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t carry_save(input logic [CorrProductW-1:0] a,
                                             input logic [CorrProductW-1:0] b,
                                             input logic [CorrProductW-1:0] c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Line bits 31:0 times CorrMultiplier, modulo 2^32. The shifted copies and the negation constant
  // meet in a four-level carry-save tree ahead of a single add, so no multiplier is built.
  function automatic logic [CorrProductW-1:0] corr_hash(input logic [LineW-1:0] line);
    logic [CorrProductW-1:0] low;
    logic [CorrDigits:0][CorrProductW-1:0] operand;
    carry_save_t [2:0] first;
    carry_save_t [1:0] second;
    carry_save_t third;
    carry_save_t fourth;
    low = line[CorrProductW-1:0];

    // shifted copies
    for (int k = 0; k < CorrDigits; k++) begin
      operand[k] = (CorrDigitNegative[k] ? ~low : low) << CorrDigitShift[k];
    end
    operand[CorrDigits] = CorrNegation;

    // carry-save tree
    first[0] = carry_save(operand[0], operand[1], operand[2]);
    first[1] = carry_save(operand[3], operand[4], operand[5]);
    first[2] = carry_save(operand[6], operand[7], operand[8]);
    second[0] = carry_save(first[0].sum, first[0].carry, first[1].sum);
    second[1] = carry_save(first[1].carry, first[2].sum, first[2].carry);
    third = carry_save(second[0].sum, second[0].carry, second[1].sum);
    fourth = carry_save(third.sum, third.carry, second[1].carry);

    return fourth.sum + fourth.carry;
  endfunction

  function automatic logic [LineW-1:0] line_of(input logic [PaW-1:0] addr);
    return addr[PaW-1:LineOffW];
  endfunction

  // Region of a trigger: 2 MiB only in 2 MiB mode on a large page
  function automatic logic same_region(input logic [LineW-1:0] a, input logic [LineW-1:0] b,
                                       input logic region_2m);
    return region_2m ? (a[LineW-1:15] == b[LineW-1:15]) : (a[LineW-1:6] == b[LineW-1:6]);
  endfunction

  // REGION TESTS WITHOUT THE FULL ADD
  // The region of addr + offset lies the offset's bits above the region offset, plus the carry
  // out of the region offset bits, from the region of addr. Equal to same_region of the full sum
  // for any offset of this width.
  localparam int unsigned RegionOffsetW = StrideW + AheadW + 1;  // a reach less a step, signed

  // Regions from the region of base to the region of addr, exact for |addr - base| < 2^29
  function automatic logic [RegionOffsetW-1:0] regions_between(
      input logic [PaW-1:0] base, input logic [PaW-1:0] addr, input logic region_2m);
    logic [RegionOffsetW-1:0] from_base;
    if (region_2m) begin
      from_base = addr[RegionOffsetW-1:0] - {base[RegionOffsetW-1:21], 21'b0};
      return RegionOffsetW'($signed(from_base[RegionOffsetW-1:21]));
    end
    from_base = addr[RegionOffsetW-1:0] - {base[RegionOffsetW-1:12], 12'b0};
    return RegionOffsetW'($signed(from_base[RegionOffsetW-1:12]));
  endfunction

  // Whether addr + offset lies the given number of regions on from the region of addr, with
  // that number less one given as well
  function automatic logic lands_regions_on(
      input logic [PaW-1:0] addr, input logic [RegionOffsetW-1:0] offset,
      input logic [RegionOffsetW-1:0] regions, input logic [RegionOffsetW-1:0] regions_less,
      input logic region_2m);
    logic [12:0] low_4k;
    logic [21:0] low_2m;
    logic carry;
    logic [RegionOffsetW-1:0] high;
    low_4k = {1'b0, addr[11:0]} + {1'b0, offset[11:0]};
    low_2m = {1'b0, addr[20:0]} + {1'b0, offset[20:0]};
    carry = region_2m ? low_2m[21] : low_4k[12];
    high = region_2m ? RegionOffsetW'($signed(offset[RegionOffsetW-1:21])) :
        RegionOffsetW'($signed(offset[RegionOffsetW-1:12]));
    return carry ? (high == regions_less) : (high == regions);
  endfunction

  // Whether addr + offset lies in the region of addr
  function automatic logic lands_in_region(
      input logic [PaW-1:0] addr, input logic [RegionOffsetW-1:0] offset, input logic region_2m);
    return lands_regions_on(addr, offset, '0, '1, region_2m);
  endfunction

endpackage
