// Spatial footprint engine with its active generation table and pattern history table.
module apf_spatial
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // INTAKE, ENTRY 0 OLDEST
    input  logic [1:0] intake_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine reads only its own fields out of the shared access, settings, commands and levels.
    input  obs_t [1:0] intake_i,
    output logic [1:0] intake_pop_o,

    // SETTINGS
    input settings_t                                   settings_i,
    input cmd_t                                        cmd_i,
    input logic      [1:0][NumEngines-1:0][LevelW-1:0] level_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        tick_i,

    // CANDIDATES
    output logic          cand_valid_o,
    output cand_t         cand_o,
    input  logic          cand_ready_i,
    output burst_events_t events_o,

    // TABLES
    output table_events_t table_events_o,
    output logic          sweep_busy_o
);

  // GEOMETRY
  localparam int unsigned Regions = Cfg.SpatialRegions;
  localparam int unsigned AgePairs = Regions * (Regions - 1) / 2;
  localparam int unsigned RegionW = LineW - RegionOffW;
  localparam int unsigned Entries = Cfg.PatternEntries;
  localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned BufferDepth = Cfg.PatternBuffer;
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned HashKeptW = 6 + PatternTagW;  // index and tag bits of the PC hash
  localparam int unsigned WordW = 1 + PatternTagW + RegionLines;
  localparam int unsigned Reach = RegionLines - 1;  // largest distance inside a region
  localparam int unsigned OrderW = 2 * Reach;
  localparam int unsigned LimitW = $clog2(4 * MaxDegree + 1);
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;

  // TYPES
  typedef struct packed {
    logic [RegionW-1:0]    region;
    logic [HashKeptW-1:0]  hash;
    logic [RegionOffW-1:0] offset;  // trigger offset t
  } generation_t;

  typedef struct packed {
    logic                   valid;
    logic [PatternTagW-1:0] tag;
    logic [RegionLines-1:0] pattern;
  } word_t;

  typedef struct packed {
    logic [IndexW-1:0]      index;
    logic [PatternTagW-1:0] tag;
    logic [RegionLines-1:0] pattern;
  } write_t;

  // An allocation on its way to the pattern read and the trigger
  typedef struct packed {
    logic [LineW-1:0]        line;
    logic [PatternTagW-1:0]  tag;
    logic                    region_2m;
    logic [DistW-1:0]        distance;
    logic [LimitW-1:0]       limit;
    fill_e                   fill;
    logic                    sampled;       // adaptive at level 0
    logic [SampleShiftW-1:0] level0_shift;
  } lookup_t;

  // FUNCTIONS
  function automatic int unsigned age_bit(input int unsigned older, input int unsigned younger);
    return older * Regions - (older * (older + 1)) / 2 + (younger - older - 1);
  endfunction

  function automatic logic [Regions-1:0] lowest(input logic [Regions-1:0] bits);
    logic [Regions-1:0] result;
    logic               found;
    result = '0;
    found  = 1'b0;
    for (int r = 0; r < Regions; r++) begin
      result[r] = bits[r] && !found;
      found = found || bits[r];
    end
    return result;
  endfunction

  // Local copy of the package's row select
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic level_row_t row_of(input engine_cfg_t cfg, input logic [LevelW-1:0] level);
    if (!cfg.adaptive) return cfg.static_row;
    if (level >= LevelW'(NumLevels)) return cfg.rows[NumLevels-1];
    return cfg.rows[level];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [IndexW-1:0] index_of(input logic [5:0] hash,
                                                 input logic [RegionOffW-1:0] offset);
    logic [6+RegionOffW-1:0] full_index;
    full_index = {hash, offset};
    return full_index[IndexW-1:0];
  endfunction

  // Pattern bits in replay order, bit 2k-2 for offset t+k and bit 2k-1 for t-k, up to the
  // distance and without t itself
  function automatic logic [OrderW-1:0] order_of(input logic [RegionLines-1:0] pattern,
                                                 input logic [RegionOffW-1:0] t,
                                                 input logic [DistW-1:0] distance);
    logic [  OrderW-1:0] result;
    logic [RegionOffW:0] up;
    logic [RegionOffW:0] down;
    result = '0;
    for (int k = 1; k <= Reach; k++) begin
      up   = {1'b0, t} + (RegionOffW + 1)'(k);
      down = {1'b0, t} - (RegionOffW + 1)'(k);
      if (DistW'(k) <= distance) begin
        result[2*k-2] = !up[RegionOffW] && pattern[up[RegionOffW-1:0]];
        result[2*k-1] = !down[RegionOffW] && pattern[down[RegionOffW-1:0]];
      end
    end
    return result;
  endfunction

  // ACTIVE GENERATION TABLE
  logic [Regions-1:0] valid_q;
  generation_t [Regions-1:0] generation_q;
  logic [Regions-1:0][RegionLines-1:0] footprint_q;
  logic [AgePairs-1:0] older_q;  // bit (a, b) with a < b is set when a was used less recently

  // SWEEP STATE
  logic sweep_active_q;
  logic [IndexW-1:0] sweep_index_q;
  logic sweeping;

  // The flush cycle is the first cycle of the sweep.
  assign sweeping = sweep_active_q || cmd_i.flush;
  assign sweep_busy_o = sweeping;

  // STAGE 0: INTAKE LOOKUP
  logic enable;
  logic [1:0][LineW-1:0] line;
  logic [1:0][RegionW-1:0] region;
  logic [1:0][RegionOffW-1:0] offset;
  logic [1:0][HashKeptW-1:0] hash;
  logic [1:0][Regions-1:0] match;
  logic same;

  assign enable = settings_i.engine[EngSpatial].enable;

  for (genvar k = 0; k < 2; k++) begin : g_head
    // The index and the tag take the low bits of the hash.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PcHashW-1:0] full_hash;
    /* verilator lint_on UNUSEDSIGNAL */
    assign full_hash = pc_hash(intake_i[k].pc);
    assign line[k]   = line_of(intake_i[k].addr);
    assign region[k] = line[k][LineW-1:RegionOffW];
    assign offset[k] = line[k][RegionOffW-1:0];
    assign hash[k]   = full_hash[HashKeptW-1:0];
    for (genvar r = 0; r < Regions; r++) begin : g_match
      assign match[k][r] = valid_q[r] && (generation_q[r].region == region[k]);
    end
  end

  assign same = region[0] == region[1];

  // STAGE 0: REPLACEMENT CHOICE
  // The oldest and the second oldest entry come from the age matrix alone, so they are ready
  // beside the compare. The second is the victim when the older access of the pair has just
  // touched the oldest.
  logic [Regions-1:0] oldest;
  logic [Regions-1:0] second;
  logic [Regions-1:0] free;
  logic full;

  for (genvar v = 0; v < Regions; v++) begin : g_victim
    logic [Regions-1:0] earlier;  // v was used before u, or u is v

    for (genvar u = 0; u < Regions; u++) begin : g_pair
      if (u < v) begin : g_lower
        assign earlier[u] = !older_q[age_bit(u, v)];
      end else if (u > v) begin : g_upper
        assign earlier[u] = older_q[age_bit(v, u)];
      end else begin : g_self
        assign earlier[u] = 1'b1;
      end
    end

    assign oldest[v] = &earlier;
    assign second[v] = !oldest[v] && (&(earlier | oldest));
  end

  assign free = lowest(~valid_q);
  assign full = &valid_q;

  // STAGE 0: POP AND APPLY
  // Two accesses leave together unless both allocate, so at most one allocation is made a cycle.
  logic hit0;
  logic hit1;
  logic train;
  logic [1:0] take;
  logic [1:0] apply;
  logic [Regions-1:0] evicted0;
  logic [Regions-1:0] slot0;
  logic [Regions-1:0] slot1;
  logic alloc0;
  logic alloc1;
  logic alloc;
  logic evict;
  logic [Regions-1:0] alloc_slot;
  logic [Regions-1:0] victim;

  always_comb begin : p_apply
    logic [Regions-1:0] replace1;
    hit0 = |match[0];
    evicted0 = (!hit0 && full) ? oldest : '0;
    hit1 = same || (|(match[1] & ~evicted0));
    train = enable && !sweeping;

    take[0] = intake_valid_i[0];
    take[1] = intake_valid_i[0] && intake_valid_i[1] && (!train || hit0 || hit1);
    apply = train ? take : 2'b00;

    replace1 = (|(match[0] & oldest)) ? second : oldest;
    slot0 = hit0 ? match[0] : (full ? oldest : free);
    if (same) begin
      slot1 = slot0;
    end else if (hit1) begin
      slot1 = match[1];
    end else begin
      slot1 = full ? replace1 : free;
    end

    alloc0 = apply[0] && !hit0;
    alloc1 = apply[1] && !hit1;
    alloc = alloc0 || alloc1;
    alloc_slot = alloc1 ? slot1 : slot0;
    evict = alloc && full;
    victim = alloc1 ? replace1 : oldest;
  end

  assign intake_pop_o = take;

  // STAGE 0: TABLE WRITE
  logic [1:0][RegionLines-1:0] bit_of;
  generation_t fresh;

  assign bit_of[0] = RegionLines'(1) << offset[0];
  assign bit_of[1] = RegionLines'(1) << offset[1];
  assign fresh = '{region: region[alloc1], hash: hash[alloc1], offset: offset[alloc1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_table_control
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (cmd_i.flush) begin
      valid_q <= '0;
    end else if (alloc) begin
      valid_q <= valid_q | alloc_slot;
    end
  end

  always_ff @(posedge clk_i) begin : p_table_data
    for (int r = 0; r < Regions; r++) begin
      logic [RegionLines-1:0] kept;
      logic [RegionLines-1:0] added;
      kept = (alloc && alloc_slot[r]) ? '0 : footprint_q[r];
      added = ((apply[0] && slot0[r]) ? bit_of[0] : '0) | ((apply[1] && slot1[r]) ? bit_of[1] : '0);
      if (|apply) footprint_q[r] <= kept | added;
      if (alloc && alloc_slot[r]) generation_q[r] <= fresh;
    end
  end

  // The later access of a pair becomes the youngest.
  for (genvar a = 0; a < Regions; a++) begin : g_age_row
    for (genvar b = a + 1; b < Regions; b++) begin : g_age
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_lru
        if (!rst_ni) begin
          older_q[age_bit(a, b)] <= 1'b1;
        end else if (apply[1] && (slot1[a] || slot1[b])) begin
          older_q[age_bit(a, b)] <= slot1[b];
        end else if (apply[0] && (slot0[a] || slot0[b])) begin
          older_q[age_bit(a, b)] <= slot0[b];
        end
      end
    end
  end

  // STAGE 0: REPLACED GENERATION
  write_t replaced;

  always_comb begin : p_replaced
    generation_t picked;
    logic [RegionLines-1:0] pattern;
    picked  = '0;
    pattern = '0;
    for (int r = 0; r < Regions; r++) begin
      if (victim[r]) begin
        picked  = picked | generation_q[r];
        pattern = pattern | footprint_q[r];
      end
    end
    replaced.index = index_of(picked.hash[5:0], picked.offset);
    replaced.tag = picked.hash[HashKeptW-1:6];
    replaced.pattern = pattern;
  end

  // STAGE 0: SETTINGS
  // Settings and levels are taken in the cycle in which the access leaves the intake FIFO.
  lookup_t lookup_s0;

  always_comb begin : p_lookup
    level_row_t row;
    logic adaptive;
    logic [LevelW-1:0] level;
    adaptive = settings_i.engine[EngSpatial].adaptive;
    level = level_i[intake_i[alloc1].gen][EngSpatial];
    row = row_of(settings_i.engine[EngSpatial], level);
    lookup_s0.line = line[alloc1];
    lookup_s0.tag = hash[alloc1][HashKeptW-1:6];
    lookup_s0.region_2m = settings_i.region_2m && intake_i[alloc1].large_page;
    lookup_s0.distance = row.distance;
    lookup_s0.limit = LimitW'({row.degree, 2'b00});
    lookup_s0.fill = (row.l2_fill && (SpatialConf >= settings_i.l2_fill_threshold)) ? FillL2 : FillLlc;
    lookup_s0.sampled = adaptive && (level == '0);
    lookup_s0.level0_shift = settings_i.level0_shift;
  end

  // STAGE 1: PATTERN READ
  logic valid_s1_q;
  lookup_t lookup_s1_q;
  logic [IndexW-1:0] index_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage0_control
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= alloc;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage0_data
    if (alloc) begin
      lookup_s1_q <= lookup_s0;
      index_s1_q  <= index_of(hash[alloc1][5:0], offset[alloc1]);
    end
  end

  // WRITE BUFFER
  // Entry 0 is the oldest write. A read owns the port in its cycle, and the buffer drains in
  // every other cycle outside the sweep.
  write_t [BufferDepth-1:0] buffer_q;
  logic [BufferCountW-1:0] buffer_count_q;
  logic read;
  logic drain;
  logic overflow;
  logic shift;

  assign read = valid_s1_q && !cmd_i.flush;
  assign drain = (buffer_count_q != '0) && !read && !sweeping;
  assign overflow = evict && !drain && (buffer_count_q == BufferCountW'(BufferDepth));
  assign shift = drain || overflow;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_buffer_control
    if (!rst_ni) begin
      buffer_count_q <= '0;
    end else if (cmd_i.flush) begin
      buffer_count_q <= '0;
    end else begin
      buffer_count_q <= buffer_count_q - BufferCountW'(shift) + BufferCountW'(evict);
    end
  end

  always_ff @(posedge clk_i) begin : p_buffer_data
    logic [BufferCountW-1:0] tail;
    tail = buffer_count_q - BufferCountW'(shift);
    for (int b = 0; b < BufferDepth; b++) begin
      if (evict && (tail == BufferCountW'(b))) begin
        buffer_q[b] <= replaced;
      end else if (shift && (b + 1 < BufferDepth)) begin
        buffer_q[b] <= buffer_q[(b+1)%BufferDepth];
      end
    end
  end

  // The newest buffered write of the index answers the read.
  logic  buffer_hit;
  word_t buffer_word;

  always_comb begin : p_search
    buffer_hit  = 1'b0;
    buffer_word = '0;
    for (int b = 0; b < BufferDepth; b++) begin
      if ((BufferCountW'(b) < buffer_count_q) && (buffer_q[b].index == index_s1_q)) begin
        buffer_hit  = 1'b1;
        buffer_word = '{valid: 1'b1, tag: buffer_q[b].tag, pattern: buffer_q[b].pattern};
      end
    end
  end

  // PATTERN HISTORY TABLE
  logic ram_request;
  logic ram_write;
  logic [IndexW-1:0] ram_address;
  word_t ram_write_word;
  word_t ram_read_word;

  always_comb begin : p_port
    ram_request = sweeping || read || drain;
    ram_write = sweeping || drain;
    ram_address = buffer_q[0].index;
    ram_write_word = '{valid: 1'b1, tag: buffer_q[0].tag, pattern: buffer_q[0].pattern};
    if (sweeping) begin
      ram_address = cmd_i.flush ? '0 : sweep_index_q;
      ram_write_word = '0;
    end else if (read) begin
      ram_address = index_s1_q;
    end
  end

  apf_ram_1p #(
      .Depth(Entries),
      .Width(WordW)
  ) u_pattern (
      .clk_i  (clk_i),
      .req_i  (ram_request),
      .we_i   (ram_write),
      .addr_i (ram_address),
      .wdata_i(ram_write_word),
      .rdata_o(ram_read_word)
  );

  // SWEEP
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sweep
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (cmd_i.flush) begin
      sweep_active_q <= Entries > 1;
      sweep_index_q  <= IndexW'(1);
    end else if (sweep_active_q) begin
      sweep_active_q <= sweep_index_q != IndexW'(Entries - 1);
      sweep_index_q  <= sweep_index_q + 1'b1;
    end
  end

  // STAGE 2: READ DATA
  logic valid_s2_q;
  lookup_t lookup_s2_q;
  logic buffer_hit_s2_q;
  word_t buffer_word_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage1_control
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage1_data
    if (read) begin
      lookup_s2_q <= lookup_s1_q;
      buffer_hit_s2_q <= buffer_hit;
      buffer_word_s2_q <= buffer_word;
    end
  end

  logic valid_s3_q;
  lookup_t lookup_s3_q;
  logic buffer_hit_s3_q;
  word_t buffer_word_s3_q;
  word_t ram_word_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2_control
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q && !cmd_i.flush;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage2_data
    if (valid_s2_q) begin
      lookup_s3_q <= lookup_s2_q;
      buffer_hit_s3_q <= buffer_hit_s2_q;
      buffer_word_s3_q <= buffer_word_s2_q;
      ram_word_s3_q <= ram_read_word;
    end
  end

  // STAGE 3: TRIGGER
  word_t word;
  logic trigger;
  logic [OrderW-1:0] order;
  logic wants;
  logic suppress;
  logic push;
  logic [SampleW-1:0] sample_q;
  logic [SampleW-1:0] sample_next;

  assign word = buffer_hit_s3_q ? buffer_word_s3_q : ram_word_s3_q;
  assign trigger = valid_s3_q && !cmd_i.flush && word.valid && (word.tag == lookup_s3_q.tag);
  assign order = order_of(word.pattern, lookup_s3_q.line[RegionOffW-1:0], lookup_s3_q.distance);
  assign wants = trigger && (order != '0);

  always_comb begin : p_sample
    logic [SampleW-1:0] mask;
    mask = ~({SampleW{1'b1}} << lookup_s3_q.level0_shift);
    suppress = lookup_s3_q.sampled && (sample_q != '0);
    sample_next = sample_q;
    if (wants && lookup_s3_q.sampled) sample_next = (sample_q + 1'b1) & mask;
    push = wants && !suppress;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample_count
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_next;
    end
  end

  // BURST FIFO
  logic dropped;

  apf_spatial_burst #(
      .Depth(Cfg.BurstDepth)
  ) u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable),
      .flush_i       (cmd_i.flush),
      .tick_i        (tick_i),
      .age_limit_i   (settings_i.age_limit),
      .push_i        (push),
      .trigger_line_i(lookup_s3_q.line),
      .order_i       (order),
      .limit_i       (lookup_s3_q.limit),
      .region_2m_i   (lookup_s3_q.region_2m),
      .fill_i        (lookup_s3_q.fill),
      .cand_valid_o  (cand_valid_o),
      .cand_o        (cand_o),
      .cand_ready_i  (cand_ready_i),
      .drop_o        (dropped),
      .age_out_o     (events_o.burst_age_out)
  );

  // EVENTS
  assign events_o.burst_drop = 2'(dropped);
  assign table_events_o.sweep_drop = sweeping ? {1'b0, take[0]} + {1'b0, take[1]} : 2'd0;
  assign table_events_o.pattern_drop = overflow;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_geometry :
    assert ((Regions >= 2) && (Entries >= 2) && (Entries <= 2048) && ((Entries & (Entries - 1)) == 0)
            && (BufferDepth >= 1));
  end

  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_pop_o[1] |-> intake_pop_o[0]);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (intake_pop_o & ~intake_valid_i) == 2'b00);

  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc0 && alloc1));

  a_slots_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!apply[0] || $onehot(
      slot0
  )) && (!apply[1] || $onehot(
      slot1
  )));

  a_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(oldest) && $onehot(second));

  a_victim_is_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict |-> victim == alloc_slot);

  a_no_sweep_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_s1_q && sweep_active_q));

  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buffer_count_q <= BufferCountW'(BufferDepth));

  a_buffer_empty_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_active_q |-> buffer_count_q == '0);

  // Regions in the table are unique.
  logic duplicate;

  always_comb begin : p_duplicate
    duplicate = 1'b0;
    for (int a = 0; a < Regions; a++) begin
      for (int b = a + 1; b < Regions; b++) begin
        if (valid_q[a] && valid_q[b] && (generation_q[a].region == generation_q[b].region)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_regions_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate);

  for (genvar r = 0; r < Regions; r++) begin : g_entry_checks
    a_footprint_has_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[r] |-> footprint_q[r][generation_q[r].offset]);
  end

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {intake_pop_o, cand_valid_o, events_o, table_events_o, sweep_busy_o}
  ));
`endif

endmodule
