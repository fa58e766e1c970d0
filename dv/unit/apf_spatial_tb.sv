// Unit testbench of the spatial engine against a cycle model of its tables, buffer and burst FIFO.
module apf_spatial_tb;
  import apf_pkg::*;

  localparam int unsigned Regions = DefaultCfg.SpatialRegions;
  localparam int unsigned Entries = DefaultCfg.PatternEntries;
  localparam int unsigned BufferDepth = DefaultCfg.PatternBuffer;
  localparam int unsigned BurstDepth = DefaultCfg.BurstDepth;
  localparam int unsigned LeaveToApply = 2;  // intake pop to table update, in cycles
  localparam int unsigned ReadToSample = 2;  // pattern read to the level-0 sample, in cycles
  localparam int unsigned ReadToPush = 3;  // pattern read to burst push, in cycles
  localparam int FillerRegion = 10000;

  typedef struct {
    int index;
    bit confirmed;
    int tag;
    logic [RegionLines-1:0] pattern;
  } buffered_t;

  typedef struct {
    bit valid;
    bit confirmed;
    int tag;
    logic [RegionLines-1:0] pattern;
  } word_t;

  typedef struct {
    longint line;
    int index;
    int tag;
    int distance;
    int limit;
    fill_e fill;
    bit sampled;
    int shift;
    bit region_2m;
  } lookup_t;

  typedef struct {
    longint trigger;
    longint lines[$];
    fill_e fill;
    bit region_2m;
    int age;
  } burst_t;

  typedef struct {
    int due;
    obs_t access;
    lookup_t lookup;
  } pending_t;

  typedef struct {
    int due;
    bit sampled;
    bit pass;
    lookup_t lookup;
    int count;  // candidates before sampling
    burst_t burst;
  } launch_t;

  typedef struct {
    logic [LineW-1:0] line;
    logic [LineW-1:0] trigger_line;
    fill_e fill;
    int cycle;
  } seen_t;

  // DUT
  logic clk;
  logic rst_n;
  logic [1:0] intake_valid;
  obs_t [1:0] intake;
  logic [1:0] intake_pop;
  settings_t settings;
  cmd_t cmd;
  logic [1:0][NumEngines-1:0][LevelW-1:0] level;
  logic tick;
  logic cand_valid;
  cand_t cand;
  logic cand_ready;
  burst_events_t events;
  table_events_t table_events;
  logic sweep_busy;

  apf_spatial #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .intake_valid_i(intake_valid),
      .intake_i      (intake),
      .intake_pop_o  (intake_pop),
      .settings_i    (settings),
      .cmd_i         (cmd),
      .level_i       (level),
      .tick_i        (tick),
      .cand_valid_o  (cand_valid),
      .cand_o        (cand),
      .cand_ready_i  (cand_ready),
      .events_o      (events),
      .table_events_o(table_events),
      .sweep_busy_o  (sweep_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TESTBENCH STATE
  int passed;
  int failed;
  int cycle;
  int since_reset;
  obs_t fifo[$];
  seen_t seen[$];
  int sweep_drops;
  int pattern_drops;
  int burst_drops;
  int age_outs;
  int sweep_cycles;
  int pairs;
  int triggers;
  int mismatches;
  int checked_cycles;
  int covered_hits;
  int covered_misses;

  assign tick = (cycle % TickCycles) == 0;

  // Intake FIFO heads, entry 0 oldest
  function automatic logic [1:0] heads_valid();
    return {fifo.size() > 1, fifo.size() > 0};
  endfunction

  function automatic obs_t [1:0] heads();
    obs_t [1:0] result;
    result = '0;
    if (fifo.size() > 0) result[0] = fifo[0];
    if (fifo.size() > 1) result[1] = fifo[1];
    return result;
  endfunction

  // MODEL
  bit m_valid[Regions];
  longint m_region[Regions];
  int m_hash[Regions];
  int m_offset[Regions];
  logic [RegionLines-1:0] m_footprint[Regions];
  bit m_has_prior[Regions];
  logic [RegionLines-1:0] m_prior[Regions];
  longint unsigned m_used[Regions];
  longint unsigned m_clock;
  word_t m_sram[Entries];
  buffered_t m_buffer[$];
  bit m_read_due;
  lookup_t m_read;
  int m_read_entry;
  bit m_sweep;
  int m_sweep_index;
  int m_sample;
  launch_t m_launch[$];
  burst_t m_burst[$];
  pending_t m_pending[$];
  int pattern_drops_model;
  int sweep_drops_model;
  int burst_drops_model;
  int age_outs_model;

  function automatic void model_reset();
    foreach (m_valid[r]) begin
      m_valid[r] = 1'b0;
      m_used[r]  = 0;
    end
    foreach (m_sram[i]) m_sram[i] = '{valid: 1'b0, confirmed: 1'b0, tag: 0, pattern: '0};
    m_clock = 0;
    m_buffer.delete();
    m_read_due = 1'b0;
    m_sweep = 1'b1;
    m_sweep_index = 0;
    m_sample = 0;
    m_launch.delete();
    m_burst.delete();
    m_pending.delete();
  endfunction

  function automatic int hash_of(input logic [PcW-1:0] pc);
    return int'(pc_hash(pc)) & ((1 << (6 + PatternTagW)) - 1);
  endfunction

  function automatic int index_of(input int hash, input int offset);
    return (((hash & 6'h3F) << RegionOffW) | offset) & (Entries - 1);
  endfunction

  function automatic level_row_t row_now(input obs_t access);
    logic [LevelW-1:0] value;
    value = level[access.gen][EngSpatial];
    if (!settings.engine[EngSpatial].adaptive) return settings.engine[EngSpatial].static_row;
    return settings.engine[EngSpatial].rows[(value>4)?4 : value];
  endfunction

  function automatic int find(input longint region);
    for (int r = 0; r < Regions; r++) if (m_valid[r] && (m_region[r] == region)) return r;
    return -1;
  endfunction

  // Lowest invalid entry, else the least recently used
  function automatic int choose();
    int victim;
    for (int r = 0; r < Regions; r++) if (!m_valid[r]) return r;
    victim = 0;
    for (int r = 0; r < Regions; r++) if (m_used[r] < m_used[victim]) victim = r;
    return victim;
  endfunction

  // Settings of an access as it leaves the intake FIFO
  function automatic lookup_t lookup_of(input obs_t access);
    level_row_t row;
    longint line;
    line = longint'(line_of(access.addr));
    row  = row_now(access);
    return
    '{
        line: line,
        index: index_of(hash_of(access.pc), int'(line % RegionLines)),
        tag: hash_of(access.pc) >> 6,
        distance: int'(row.distance),
        limit: 4 * int'(row.degree),
        fill: (row.l2_fill && (SpatialConf >= settings.l2_fill_threshold)) ? FillL2 : FillLlc,
        sampled: settings.engine[EngSpatial].adaptive && (level[access.gen][EngSpatial] == 0),
        shift: int'(settings.level0_shift),
        region_2m: settings.region_2m && access.large_page
    }
    ;
  endfunction

  // Applies one access, and returns whether it allocated
  // A covered access only sets its bit in a region that an entry holds.
  function automatic bit model_apply(input obs_t access, input lookup_t lookup);
    longint line;
    longint region;
    int offset;
    int r;
    line = longint'(line_of(access.addr));
    region = line >> RegionOffW;
    offset = int'(line % RegionLines);
    r = find(region);
    if (r >= 0) begin
      m_footprint[r][offset] = 1'b1;
      m_used[r] = ++m_clock;
      if (access.covered) covered_hits++;
      return 1'b0;
    end
    if (access.covered) begin
      covered_misses++;
      return 1'b0;
    end
    r = choose();
    if (m_valid[r]) begin
      logic [RegionLines-1:0] shared;
      shared = m_footprint[r] & m_prior[r] & ~(RegionLines'(1) << m_offset[r]);
      m_buffer.push_back('{index: index_of(m_hash[r], m_offset[r]),
                         confirmed: m_has_prior[r] && (shared != '0), tag: m_hash[r] >> 6,
                         pattern: m_footprint[r]});
      if (m_buffer.size() > BufferDepth) begin
        void'(m_buffer.pop_front());
        pattern_drops_model++;
      end
    end
    m_valid[r] = 1'b1;
    m_region[r] = region;
    m_hash[r] = hash_of(access.pc);
    m_offset[r] = offset;
    m_footprint[r] = RegionLines'(1) << offset;
    m_has_prior[r] = 1'b0;
    m_prior[r] = '0;
    m_used[r] = ++m_clock;
    m_read = lookup;
    m_read_entry = r;
    return 1'b1;
  endfunction

  // The read gives the allocated entry its prior pattern and triggers on a confirmed one.
  function automatic void model_read(input lookup_t lookup, input int entry);
    word_t word;
    launch_t launch;
    int t;
    word = m_sram[lookup.index];
    foreach (m_buffer[b]) begin
      if (m_buffer[b].index == lookup.index) begin
        word = '{
            valid: 1'b1,
            confirmed: m_buffer[b].confirmed,
            tag: m_buffer[b].tag,
            pattern: m_buffer[b].pattern
        };
      end
    end
    if (!word.valid || (word.tag != lookup.tag)) return;
    m_has_prior[entry] = 1'b1;
    m_prior[entry] = word.pattern;
    if (!word.confirmed) return;
    t = int'(lookup.line % RegionLines);
    launch.due = cycle + ReadToPush;
    launch.sampled = 1'b0;
    launch.pass = 1'b1;
    launch.lookup = lookup;
    launch.burst.trigger = lookup.line;
    launch.burst.fill = lookup.fill;
    launch.burst.region_2m = lookup.region_2m;
    launch.burst.age = 0;
    launch.burst.lines.delete();
    for (int k = 1; k < RegionLines; k++) begin
      if (k > lookup.distance) break;
      if ((t + k < RegionLines) && word.pattern[t+k]) launch.burst.lines.push_back(lookup.line + k);
      if ((t - k >= 0) && word.pattern[t-k]) launch.burst.lines.push_back(lookup.line - k);
    end
    launch.count = launch.burst.lines.size();
    while (launch.burst.lines.size() > lookup.limit) void'(launch.burst.lines.pop_back());
    if (launch.count != 0) m_launch.push_back(launch);
  endfunction

  task automatic mismatch(input string what);
    mismatches++;
    if (mismatches <= 20) $display("  cycle %0d: %s", since_reset, what);
  endtask

  // One cycle of the model, from the values just before the clock edge
  always @(posedge clk) begin
    if (rst_n) begin : step
      bit flush;
      bit sweeping;
      bit read_now;
      bit enable;
      bit [1:0] take;
      bit train;
      int popped;
      bit live;
      bit expired;
      bit fire;
      bit age_out;
      bit drop;

      checked_cycles++;
      flush  = cmd.flush;
      enable = settings.engine[EngSpatial].enable;
      if (flush) begin
        m_sweep = 1'b1;
        m_sweep_index = 0;
      end
      sweeping = m_sweep;
      if (sweep_busy !== sweeping)
        mismatch($sformatf("sweep busy %b, model %b", sweep_busy, sweeping));
      if (sweep_busy) sweep_cycles++;

      // Pattern table port
      read_now = m_read_due && !flush;
      if (sweeping) begin
        m_sram[m_sweep_index] = '{valid: 1'b0, confirmed: 1'b0, tag: 0, pattern: '0};
        m_sweep_index++;
        if (m_sweep_index == Entries) m_sweep = 1'b0;
      end else if (read_now) begin
        model_read(m_read, m_read_entry);
      end else if (m_buffer.size() != 0) begin
        buffered_t oldest;
        oldest = m_buffer.pop_front();
        m_sram[oldest.index] = '{
            valid: 1'b1,
            confirmed: oldest.confirmed,
            tag: oldest.tag,
            pattern: oldest.pattern
        };
      end
      m_read_due = 1'b0;

      // Intake
      train = enable && !sweeping;
      take = '0;
      if (fifo.size() > 0) take[0] = 1'b1;
      if (fifo.size() > 1) begin
        take[1] = !train || ((longint'(line_of(fifo[0].addr)) >> RegionOffW) ==
                             (longint'(line_of(fifo[1].addr)) >> RegionOffW));
      end
      if (intake_pop !== 2'(take)) mismatch($sformatf("pop %b, model %b", intake_pop, take));
      if (take[1] && take[0]) pairs++;
      popped = int'(take[0]) + int'(take[1]);
      if (sweeping) sweep_drops_model += popped;
      for (int k = 0; k < 2; k++) begin
        if (take[k]) begin
          obs_t access;
          access = fifo.pop_front();
          if (train) m_pending.push_back('{cycle + LeaveToApply, access, lookup_of(access)});
        end
      end
      if (flush) begin
        foreach (m_valid[r]) m_valid[r] = 1'b0;
        m_buffer.delete();
        m_read_due = 1'b0;
        m_launch.delete();
        m_pending.delete();
      end
      while ((m_pending.size() != 0) && (m_pending[0].due == cycle)) begin
        pending_t pending;
        pending = m_pending.pop_front();
        if (model_apply(pending.access, pending.lookup)) m_read_due = 1'b1;
      end

      // Burst FIFO
      live = enable && !flush && (m_burst.size() != 0);
      expired = live && (m_burst[0].age >= int'(settings.age_limit));
      age_out = live && expired;
      if (cand_valid !== (live && !expired)) begin
        mismatch($sformatf("candidate valid %b, model %b", cand_valid, live && !expired));
      end else if (cand_valid) begin
        if ((longint'(cand.line) != m_burst[0].lines[0])
            || (longint'(cand.trigger_line) != m_burst[0].trigger) || (cand.fill != m_burst[0].fill)
            || (cand.conf != SpatialConf) || (cand.source != EngSpatial)
            || (cand.region_2m != m_burst[0].region_2m) || cand.no_limit) begin
          mismatch($sformatf(
                   "candidate %h fill %0d, model %h fill %0d",
                   cand.line,
                   cand.fill,
                   m_burst[0].lines[0],
                   m_burst[0].fill
                   ));
        end
      end
      fire = live && !expired && cand_ready;
      drop = 1'b0;
      if (fire) void'(m_burst[0].lines.pop_front());

      // The directed checks see the engine's own candidates.
      if (cand_valid && cand_ready) begin
        seen.push_back('{cand.line, cand.trigger_line, cand.fill, since_reset});
      end
      if (age_out) age_outs_model++;
      if (events.burst_age_out !== age_out) mismatch("age-out event");

      // Launches due now, sampled in order
      begin
        int size_before;
        size_before = m_burst.size();
        if (age_out || (fire && (m_burst[0].lines.size() == 0))) void'(m_burst.pop_front());
        if (tick) foreach (m_burst[b]) if (m_burst[b].age < 4095) m_burst[b].age++;
        foreach (m_launch[j]) begin
          if (!m_launch[j].sampled && (m_launch[j].due - ReadToPush + ReadToSample == cycle)) begin
            m_launch[j].sampled = 1'b1;
            triggers++;
            if (m_launch[j].lookup.sampled) begin
              m_launch[j].pass = m_sample == 0;
              m_sample = (m_sample + 1) & ((1 << m_launch[j].lookup.shift) - 1);
            end
          end
        end
        while ((m_launch.size() != 0) && (m_launch[0].due == cycle)) begin
          launch_t launch;
          launch = m_launch.pop_front();
          if (!launch.pass || !enable) continue;
          if (size_before >= BurstDepth) begin
            drop = 1'b1;
            burst_drops_model++;
          end else begin
            m_burst.push_back(launch.burst);
          end
        end
        if (!enable || flush) m_burst.delete();
      end
      if (events.burst_drop !== 2'(drop)) mismatch("burst drop event");

      sweep_drops += int'(table_events.sweep_drop);
      pattern_drops += int'(table_events.pattern_drop);
      burst_drops += int'(events.burst_drop);
      age_outs += int'(events.burst_age_out);
      if ((sweep_drops != sweep_drops_model) || (pattern_drops != pattern_drops_model)) begin
        mismatch($sformatf(
                 "sweep drops %0d model %0d, pattern drops %0d model %0d",
                 sweep_drops,
                 sweep_drops_model,
                 pattern_drops,
                 pattern_drops_model
                 ));
        sweep_drops   = sweep_drops_model;
        pattern_drops = pattern_drops_model;
      end
    end
    intake_valid <= heads_valid();
    intake <= heads();
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  // HELPERS
  function automatic settings_t reset_settings();
    settings_t result;
    result = '0;
    for (int e = 0; e < NumEngines; e++) begin
      result.engine[e].enable = 1'b1;
      result.engine[e].adaptive = 1'b1;
      result.engine[e].static_row = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[0] = '{distance: 4, degree: 1, l2_fill: 1'b1};
      result.engine[e].rows[1] = '{distance: 8, degree: 2, l2_fill: 1'b1};
      result.engine[e].rows[2] = '{distance: 16, degree: 4, l2_fill: 1'b1};
      result.engine[e].rows[3] = '{distance: 32, degree: 6, l2_fill: 1'b1};
      result.engine[e].rows[4] = '{distance: 64, degree: 8, l2_fill: 1'b1};
    end
    result.region_2m = 1'b1;
    result.cap = 48;
    result.l2_fill_threshold = 1;
    result.llc_sample = 4;
    result.age_limit = 32;
    result.inflight_timeout = 256;
    result.epoch_length = 4096;
    result.level0_shift = 3;
    result.stride_conf_threshold = 1;
    result.stream_window = 8;
    result.stream_confirmations = 2;
    return result;
  endfunction

  function automatic void set_level(input bit gen, input logic [LevelW-1:0] value);
    for (int e = 0; e < NumEngines; e++) level[gen][e] = value;
  endfunction

  function automatic obs_t access_of(input logic [PcW-1:0] pc, input logic [LineW-1:0] line,
                                     input access_e kind = AccMiss, input bit gen = 1'b0,
                                     input bit covered = 1'b0);
    obs_t result;
    result = '0;
    result.valid = 1'b1;
    result.pc = pc;
    result.addr = {line, 6'(line[3:0])};
    result.kind = kind;
    result.large_page = line[0];
    result.gen = gen;
    result.covered = covered;
    return result;
  endfunction

  // Queues accesses at the falling edge, so they are heads from the next cycle on.
  task automatic send(input logic [PcW-1:0] pc, input logic [LineW-1:0] line, input bit gen = 1'b0,
                      input bit covered = 1'b0);
    @(negedge clk);
    fifo.push_back(access_of(pc, line, AccMiss, gen, covered));
    intake_valid = heads_valid();
    intake = heads();
  endtask

  // Several accesses in one cycle
  task automatic send_now(input logic [PcW-1:0] pc, input logic [LineW-1:0] line,
                          input bit covered = 1'b0);
    fifo.push_back(access_of(pc, line, AccMiss, 1'b0, covered));
    intake_valid = heads_valid();
    intake = heads();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic settle();
    int guard;
    guard = 0;
    while (((fifo.size() != 0) || (m_pending.size() != 0) || (m_launch.size() != 0)
            || (m_burst.size() != 0) || m_read_due)
           && (guard < 20000)) begin
      @(negedge clk);
      guard++;
    end
    idle(8);
  endtask

  task automatic start(input string name, input bit wait_sweep = 1'b1);
    $display("apf_spatial_tb: %s", name);
    rst_n = 1'b0;
    settings = reset_settings();
    set_level(1'b0, 3'd2);
    set_level(1'b1, 3'd2);
    cmd = '0;
    cand_ready = 1'b1;
    fifo.delete();
    intake_valid = '0;
    intake = '0;
    repeat (3) @(negedge clk);
    model_reset();
    seen.delete();
    sweep_drops = 0;
    pattern_drops = 0;
    burst_drops = 0;
    age_outs = 0;
    sweep_cycles = 0;
    pattern_drops_model = 0;
    sweep_drops_model = 0;
    burst_drops_model = 0;
    age_outs_model = 0;
    rst_n = 1'b1;
    if (wait_sweep) idle(Entries + 2);
  endtask

  task automatic check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("apf_spatial_tb: FAIL %s", name);
    end
  endtask

  task automatic expect_lines(input string name, input logic [LineW-1:0] lines[$]);
    bit ok;
    settle();
    ok = seen.size() == lines.size();
    foreach (lines[i]) if (ok && (seen[i].line != lines[i])) ok = 1'b0;
    if (!ok) begin
      foreach (lines[i]) $display("  expected %h", lines[i]);
      foreach (seen[i]) $display("  saw      %h", seen[i].line);
    end
    check(name, ok);
    seen.delete();
  endtask

  task automatic flush();
    @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush = 1'b0;
  endtask

  // Region r of a test area, offset o
  function automatic logic [LineW-1:0] at(input int r, input int o);
    return 46'h12_3400_0000 + LineW'(r * RegionLines + o);
  endfunction

  // Fills the table with filler regions of one PC at offset 0, one per cycle
  // A gap after each allocation lets the write buffer drain. The fillers lie apart from the
  // regions of the tests.
  task automatic fill_table(input int first, input int count, input logic [PcW-1:0] pc);
    for (int r = 0; r < count; r++) begin
      send(pc, at(FillerRegion + first + r, 0));
      idle(1);
    end
  endtask

  task automatic touch(input logic [PcW-1:0] pc, input int region, input int offsets[$]);
    foreach (offsets[j]) send(pc, at(region, offsets[j]));
  endtask

  // Two generations of one trigger in regions r and r + 1, each ended by a table of fillers
  task automatic learn(input logic [PcW-1:0] pc, input int region, input int offsets[$]);
    for (int g = 0; g < 2; g++) begin
      touch(pc, region + g, offsets);
      fill_table(Regions * g, Regions, PcFiller);
    end
    settle();
    seen.delete();
  endtask

  // TESTS
  localparam logic [PcW-1:0] PcA = 64'h4000_1230;
  localparam logic [PcW-1:0] PcB = 64'h4000_5670;
  localparam logic [PcW-1:0] PcFiller = 64'h7000_0000;

  initial begin
    logic [LineW-1:0] lines[$];
    int footprint[$];
    int seed;
    int count;
    logic [PcW-1:0] pc_y;

    passed = 0;
    failed = 0;
    cycle = 0;
    mismatches = 0;
    checked_cycles = 0;
    pairs = 0;
    triggers = 0;

    // Accesses that leave during the sweep after reset are dropped two a cycle and counted.
    start("sweep after reset", 1'b0);
    idle(10);
    @(negedge clk);
    for (int j = 0; j < 6; j++) send_now(PcA, at(j, 3));
    idle(Entries);
    check("reset sweep lasts the table size", sweep_cycles == Entries);
    check("reset sweep drops are counted", sweep_drops == 6);
    check("reset sweep drops leave two a cycle", fifo.size() == 0);

    // PC A touches offsets 5, 7, 3, 9 and 20 in two generations. PC A at offset 5 of a new region
    // then replays the footprint nearest first, the higher offset first on equal distance.
    start("footprint learn and replay");
    settings.engine[EngSpatial].adaptive = 1'b0;
    footprint = '{5, 7, 3, 9, 20};
    learn(PcA, 100, footprint);
    send(PcA, at(200, 5));
    lines = '{at(200, 7), at(200, 3), at(200, 9), at(200, 20)};
    expect_lines("replay order", lines);
    send(PcA, at(201, 6));
    lines.delete();
    expect_lines("another offset does not trigger", lines);

    // A pattern replays once two generations of its trigger shared a line besides the trigger.
    start("confirmation");
    settings.engine[EngSpatial].adaptive = 1'b0;
    footprint = '{5, 7};
    touch(PcA, 150, footprint);
    fill_table(0, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(151, 5));
    lines.delete();
    expect_lines("first generation is stored but not replayed", lines);
    send(PcA, at(151, 7));
    fill_table(64, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(152, 5));
    lines = '{at(152, 7)};
    expect_lines("second generation with a shared line confirms", lines);
    send(PcA, at(152, 9));
    fill_table(0, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(153, 5));
    lines.delete();
    expect_lines("sharing only the trigger stays unconfirmed", lines);
    send(PcA, at(153, 9));
    fill_table(64, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(154, 5));
    lines = '{at(154, 9)};
    expect_lines("the next shared line confirms again", lines);

    // PC Y shares PC A's index under another tag, so its generations find no prior pattern.
    start("tag mismatch gives no prior");
    settings.engine[EngSpatial].adaptive = 1'b0;
    pc_y = '0;
    for (int k = 1; k < 65536; k++) begin
      logic [PcW-1:0] probe;
      probe = PcA + 64'(k << 2);
      if ((index_of(
              hash_of(probe), 5
          ) == index_of(
              hash_of(PcA), 5
          )) && ((hash_of(
              probe
          ) >> 6) != (hash_of(
              PcA
          ) >> 6))) begin
        pc_y = probe;
        break;
      end
    end
    check("a PC with the same index and another tag exists", pc_y != '0);
    footprint = '{5, 7};
    learn(PcA, 160, footprint);
    send(pc_y, at(162, 5));
    lines.delete();
    expect_lines("another tag does not trigger", lines);
    send(pc_y, at(162, 7));
    fill_table(0, Regions, PcFiller);
    settle();
    seen.delete();
    send(pc_y, at(163, 5));
    lines.delete();
    expect_lines("another tag is no prior pattern", lines);
    send(pc_y, at(163, 7));
    fill_table(64, Regions, PcFiller);
    settle();
    seen.delete();
    send(pc_y, at(164, 5));
    lines = '{at(164, 7)};
    expect_lines("own tag confirms", lines);
    send(PcA, at(165, 5));
    lines.delete();
    expect_lines("replaced pattern does not replay", lines);

    // The sweep after a flush clears the confirmed bit with the rest of the table.
    start("sweep clears confirmed");
    settings.engine[EngSpatial].adaptive = 1'b0;
    footprint = '{5, 7};
    learn(PcA, 170, footprint);
    send(PcA, at(172, 5));
    lines = '{at(172, 7)};
    expect_lines("confirmed before the flush", lines);
    flush();
    idle(Entries + 2);
    touch(PcA, 173, footprint);
    fill_table(0, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(174, 5));
    lines.delete();
    expect_lines("one generation after the sweep does not replay", lines);
    send(PcA, at(174, 7));
    fill_table(64, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(175, 5));
    lines = '{at(175, 7)};
    expect_lines("two generations after the sweep replay", lines);

    // Distance 3 and degree 1 keep the four nearest of seven set bits.
    start("distance and four times degree");
    settings.engine[EngSpatial].adaptive = 1'b0;
    settings.engine[EngSpatial].static_row = '{distance: 3, degree: 1, l2_fill: 1'b0};
    footprint = '{10, 8, 9, 11, 12, 13, 14, 7};
    learn(PcB, 300, footprint);
    send(PcB, at(302, 10));
    settle();
    check("L2-fill bit clear fills the LLC", (seen.size() != 0) && (seen[0].fill == FillLlc));
    lines = '{at(302, 11), at(302, 9), at(302, 12), at(302, 8)};
    expect_lines("limits", lines);

    // Each of 64 PCs opens a generation in two rounds of regions, so every allocation of the
    // second round reads the first round's pattern. Region 0 of the second round is touched again,
    // and one more region replaces region 1, the least recently used.
    start("LRU replacement");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      for (int r = 0; r < Regions; r++) begin
        send(PcFiller + 64'(r << 2), at(400 + 70 * g + r, 4));
        send(PcFiller + 64'(r << 2), at(400 + 70 * g + r, 6));
      end
    end
    send(PcFiller, at(470, 8));
    send(PcB, at(550, 4));
    settle();
    seen.delete();
    send(PcFiller + 64'(1 << 2), at(600, 4));
    lines = '{at(600, 6)};
    expect_lines("least recently used region was written", lines);
    send(PcFiller, at(601, 4));
    lines.delete();
    expect_lines("touched region stays", lines);

    // The allocation that replaces a generation reads the index that generation writes.
    start("write and read of one index");
    settings.engine[EngSpatial].adaptive = 1'b0;
    footprint = '{5, 6};
    touch(PcA, 699, footprint);
    footprint = '{9, 11};
    touch(PcB, 698, footprint);
    fill_table(0, Regions, PcFiller);
    footprint = '{5, 6};
    touch(PcA, 700, footprint);
    fill_table(64, Regions - 1, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(701, 5));
    lines = '{at(701, 6)};
    expect_lines("read sees its own replacement", lines);

    // A drain to the SRAM followed by a read of that index in the next cycle
    footprint = '{9, 11};
    touch(PcB, 702, footprint);
    fill_table(128, Regions, PcFiller);
    idle(1);
    send(PcB, at(703, 9));
    lines = '{at(703, 11)};
    expect_lines("read after drain", lines);

    // Back-to-back allocations that each replace a generation keep the port busy, so the buffer
    // overflows and drops its oldest writes. A trigger in the stream still sees the rest.
    start("trigger while the write buffer is full");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      for (int r = 0; r < Regions; r++) begin
        send(PcFiller + 64'(r << 2), at(800 + 200 * g + r, 1));
        send(PcFiller + 64'(r << 2), at(800 + 200 * g + r, 2));
      end
    end
    settle();
    seen.delete();
    @(negedge clk);
    for (int r = 0; r < 8; r++) send_now(PcB + 64'(r << 2), at(900 + r, 0));
    send_now(PcFiller + 64'(6 << 2), at(910, 1));
    settle();
    check("full buffer drops are counted", pattern_drops > 0);
    $display("apf_spatial_tb: %0d pattern write drops", pattern_drops);
    lines = '{at(910, 2)};
    expect_lines("trigger beside a full buffer", lines);

    // A flush clears the table and the learned patterns, and the sweep drops what leaves meanwhile.
    start("sweep after flush");
    settings.engine[EngSpatial].adaptive = 1'b0;
    footprint = '{5, 6};
    learn(PcA, 1000, footprint);
    sweep_cycles = 0;
    flush();
    @(negedge clk);
    for (int j = 0; j < 5; j++) send_now(PcA, at(1100 + j, 5));
    idle(Entries);
    check("flush sweep lasts the table size", sweep_cycles == Entries);
    check("flush sweep drops are counted", sweep_drops == 5);
    send(PcA, at(1200, 5));
    lines.delete();
    expect_lines("flush forgets patterns", lines);

    // A flush just after a trigger's allocation ends it.
    learn(PcA, 1300, footprint);
    send(PcA, at(1302, 5));
    @(negedge clk);
    cmd.flush = 1'b1;
    @(negedge clk);
    cmd.flush = 1'b0;
    lines.delete();
    expect_lines("flush ends an access in flight", lines);

    // Disabling empties the burst FIFO without counting and discards what leaves the intake.
    start("engine off");
    settings.engine[EngSpatial].adaptive   = 1'b0;
    settings.engine[EngSpatial].static_row = '{distance: 64, degree: 8, l2_fill: 1'b1};
    footprint.delete();
    for (int o = 0; o < RegionLines; o++) footprint.push_back(o);
    learn(PcA, 1400, footprint);
    cand_ready = 1'b0;
    send(PcA, at(1402, 0));
    idle(10);
    settings.engine[EngSpatial].enable = 1'b0;
    idle(2);
    @(negedge clk);
    for (int j = 0; j < 6; j++) send_now(PcA, at(1403 + j, 0));
    idle(4);
    check("disabled engine empties its intake two a cycle", fifo.size() == 0);
    cand_ready = 1'b1;
    idle(10);
    check("disabled engine gives nothing",
          (seen.size() == 0) && (burst_drops == 0) && (age_outs == 0));
    settings.engine[EngSpatial].enable = 1'b1;
    send(PcA, at(1410, 0));
    settle();
    check("enabled again replays", seen.size() == 31);
    seen.delete();

    // Level 0 of an adaptive engine lets one trigger in 2^k through. Level 3 takes row 3.
    start("adaptive and static");
    settings.level0_shift = 2;
    set_level(1'b1, 3'd0);
    set_level(1'b0, 3'd3);
    learn(PcA, 1500, footprint);
    for (int j = 0; j < 8; j++) begin
      send(PcA, at(1600 + j, 0), 1'b1);
      settle();
    end
    check("level 0 samples one trigger in four", seen.size() == 8);
    seen.delete();
    send(PcA, at(1700, 0), 1'b0);
    settle();
    check("level 3 gives 4 x 6 candidates", seen.size() == 24);
    seen.delete();
    settings.engine[EngSpatial].adaptive = 1'b0;
    send(PcA, at(1701, 0), 1'b1);
    settle();
    check("static row ignores the level", seen.size() == 16);
    seen.delete();

    // A stalled head ages out at the queue age limit, and a full FIFO drops bursts.
    start("age-out and burst drops");
    settings.engine[EngSpatial].adaptive = 1'b0;
    settings.age_limit = 2;
    footprint = '{0, 1};
    learn(PcA, 1800, footprint);
    cand_ready = 1'b0;
    for (int j = 0; j < 6; j++) send(PcA, at(1900 + j, 0));
    idle(200);
    cand_ready = 1'b1;
    settle();
    check("bursts dropped at a full FIFO", burst_drops == 2);
    check("every queued burst aged out", (age_outs == 4) && (seen.size() == 0));

    // A confirmed pattern with no line within the distance makes no burst, so six such triggers
    // with the candidate port stalled fill no slot and count no drop.
    start("replay with no line within the distance");
    settings.engine[EngSpatial].adaptive = 1'b0;
    settings.engine[EngSpatial].static_row = '{distance: 3, degree: 2, l2_fill: 1'b1};
    footprint = '{0, 8, 20};
    learn(PcA, 2000, footprint);
    cand_ready = 1'b0;
    for (int j = 0; j < 6; j++) send(PcA, at(2100 + j, 0));
    idle(100);
    check("no candidate and no burst drop",
          (seen.size() == 0) && !cand_valid && (burst_drops == 0));
    cand_ready = 1'b1;
    settings.engine[EngSpatial].static_row.distance = 8;
    send(PcA, at(2200, 0));
    lines = '{at(2200, 8)};
    expect_lines("the same pattern at distance 8 replays", lines);
    check("no age-out", age_outs == 0);

    // A covered access in a held region adds its bit to the footprint that is later replayed.
    start("covered access to a held region");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      send(PcA, at(3000 + g, 5));
      send(PcB, at(3000 + g, 7), 1'b0, 1'b1);
      send(PcB, at(3000 + g, 2), 1'b0, 1'b1);
      fill_table(64 * g, Regions, PcFiller);
    end
    settle();
    seen.delete();
    send(PcA, at(3002, 5));
    lines = '{at(3002, 7), at(3002, 2)};
    expect_lines("covered bits replay", lines);

    // A covered touch makes its entry the most recently used, so the next allocation replaces
    // the second oldest region.
    start("covered access keeps its region");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      for (int r = 0; r < Regions; r++) begin
        send(PcFiller + 64'(r << 2), at(3100 + 70 * g + r, 4));
        send(PcFiller + 64'(r << 2), at(3100 + 70 * g + r, 6));
      end
    end
    send(PcB, at(3170, 8), 1'b0, 1'b1);
    send(PcB, at(3250, 4));
    settle();
    seen.delete();
    send(PcFiller + 64'(1 << 2), at(3300, 4));
    lines = '{at(3300, 6)};
    expect_lines("second oldest region was written", lines);
    send(PcFiller, at(3301, 4));
    lines.delete();
    expect_lines("covered region stays", lines);

    // A covered access to an absent region neither allocates nor triggers, so the uncovered
    // access after it opens the generation with its own PC and offset.
    start("covered access to an absent region");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      footprint = '{5, 6};
      touch(PcA, 3390 + g, footprint);
      footprint = '{9, 10};
      if (g == 0) touch(PcB, 3392, footprint);
      fill_table(64 * g, Regions, PcFiller);
    end
    settle();
    seen.delete();
    send(PcA, at(3401, 5), 1'b0, 1'b1);
    send(PcA, at(3401, 3), 1'b0, 1'b1);
    lines.delete();
    expect_lines("covered access does not trigger", lines);
    send(PcB, at(3401, 9));
    send(PcB, at(3401, 10));
    fill_table(128, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(3402, 5));
    lines = '{at(3402, 6)};
    expect_lines("covered access wrote no generation", lines);
    send(PcB, at(3403, 9));
    lines = '{at(3403, 10)};
    expect_lines("uncovered access opened the generation", lines);

    // A covered and an uncovered access of one region leave together in either order. Only the
    // uncovered one allocates, and the covered one's bit is set only when it comes second.
    start("covered and uncovered access paired");
    settings.engine[EngSpatial].adaptive = 1'b0;
    for (int g = 0; g < 2; g++) begin
      footprint = '{5, 9};
      touch(PcA, 3490 + g, footprint);
      footprint = '{12, 14};
      if (g == 0) touch(PcB, 3492, footprint);
      fill_table(64 * g, Regions, PcFiller);
    end
    settle();
    seen.delete();
    count = pairs;
    @(negedge clk);
    send_now(PcB, at(3501, 3), 1'b1);
    send_now(PcA, at(3501, 5));
    lines = '{at(3501, 9)};
    expect_lines("covered first, uncovered second triggers", lines);
    send(PcA, at(3501, 9));
    @(negedge clk);
    send_now(PcB, at(3502, 12));
    send_now(PcA, at(3502, 14), 1'b1);
    settle();
    check("both orders leave as pairs", pairs == count + 2);
    fill_table(128, Regions, PcFiller);
    settle();
    seen.delete();
    send(PcA, at(3503, 5));
    lines = '{at(3503, 9)};
    expect_lines("covered first sets no bit", lines);
    send(PcB, at(3504, 12));
    lines = '{at(3504, 14)};
    expect_lines("covered second sets its bit", lines);

    // Covered accesses that leave during the sweep are dropped and counted like the others.
    start("covered accesses during the sweep", 1'b0);
    idle(10);
    @(negedge clk);
    for (int j = 0; j < 4; j++) send_now(PcA, at(3600 + j, 3), 1'b1);
    send_now(PcA, at(3610, 3));
    idle(Entries);
    check("covered sweep drops are counted", (sweep_drops == 5) && (fifo.size() == 0));

    // Random traffic of a few PCs over a few regions, with pairs, stalls, settings and flushes
    start("random traffic");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("apf_spatial_tb: seed %0d", seed);
    void'($urandom(seed));
    count = 0;
    covered_hits = 0;
    covered_misses = 0;
    for (int n = 0; n < 30000; n++) begin
      @(negedge clk);
      if ($urandom % 256 == 0) begin
        settings.engine[EngSpatial].adaptive = ($urandom % 2) == 0;
        settings.engine[EngSpatial].static_row.distance = DistW'(1 + $urandom % 64);
        settings.engine[EngSpatial].static_row.degree = DegW'(1 + $urandom % 8);
        settings.engine[EngSpatial].static_row.l2_fill = ($urandom % 2) == 0;
        settings.level0_shift = SampleShiftW'($urandom % 3);
        settings.l2_fill_threshold = ConfW'($urandom % 4);
        settings.age_limit = AgeW'(1 + $urandom % 8);
        set_level(1'b0, LevelW'($urandom % 5));
        set_level(1'b1, LevelW'($urandom % 5));
      end
      settings.engine[EngSpatial].enable = ($urandom % 1024) != 0;
      cand_ready = ($urandom % 4) != 0;
      cmd.flush = ($urandom % 8192) == 0;
      if (fifo.size() < 8) begin
        int lanes;
        lanes = int'($urandom % 3);
        for (int k = 0; k < lanes; k++) begin
          int pc;
          int region;
          pc = int'($urandom % 6);
          region = int'($urandom % 96);
          send_now(PcA + 64'(pc << 2), at(2000 + region, int'($urandom % 4) * 8 + pc),
                   ($urandom % 3) == 0);
          count++;
        end
      end
    end
    cmd.flush = 1'b0;
    cand_ready = 1'b1;
    settings.engine[EngSpatial].enable = 1'b1;
    settle();
    $display(
        "apf_spatial_tb: random traffic: %0d accesses, %0d pairs, %0d triggers, %0d candidates, %0d pattern drops, %0d burst drops, %0d age-outs",
        count, pairs, triggers, seen.size(), pattern_drops, burst_drops, age_outs);
    $display(
        "apf_spatial_tb: random traffic: %0d covered accesses applied to a held region, %0d to an absent one",
        covered_hits, covered_misses);
    check("random traffic gives candidates and pairs", (seen.size() != 0) && (pairs != 0));
    check("random traffic applies covered accesses", (covered_hits != 0) && (covered_misses != 0));

    check("every cycle equals the model", (mismatches == 0) && (checked_cycles != 0));
    $display("apf_spatial_tb: %0d cycles compared with the model, %0d mismatches", checked_cycles,
             mismatches);
    $display("apf_spatial_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "apf_spatial_tb: failures");
    $finish;
  end

endmodule
