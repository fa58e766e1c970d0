// Small table sizes for the formal proofs.
package apf_formal_pkg;
  import apf_pkg::*;

  localparam cfg_t FormalCfg = '{
      FilterEntries: 2,
      IntakeDepth: 2,
      BurstDepth: 2,
      StrideSets: 2,
      StrideWays: 2,
      PendingEntries: 2,
      RecentEntries: 2,
      InflightEntries: 2,
      PollutionBits: 16,
      StreamTrackers: 2,
      SpatialRegions: 2,
      PatternEntries: 16,
      PatternBuffer: 2,
      CorrEntries: 16,
      CorrHistory: 2
  };

  localparam int unsigned MaxAgeLimit = 2;  // ticks, keeps the residence bound at 32 cycles
  localparam int unsigned EpochGapW = 3;  // epoch ends at least 8 cycles apart
endpackage
