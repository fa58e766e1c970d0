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
  localparam int unsigned IndexHashW = IndexW - RegionOffW;  // PC hash bits of the index
  localparam int unsigned TagLow = 6;  // the tag is h[10:6] at every size
  localparam int unsigned HashKeptW = PatternTagW + IndexHashW;  // tag, then index bits
  localparam int unsigned WordW = 2 + PatternTagW + RegionLines;
  localparam int unsigned SlotW = $clog2(Regions);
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
    logic                   confirmed;
    logic [PatternTagW-1:0] tag;
    logic [RegionLines-1:0] pattern;
  } word_t;

  typedef struct packed {
    logic [IndexW-1:0]      index;
    logic                   confirmed;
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

  // Up to two accesses to one region, of which the first uncovered one may allocate
  typedef struct packed {
    lookup_t               lookup;         // the allocating access, in the region of the first
    logic                  opens;          // an uncovered access can allocate
    logic                  first_covered;
    logic [RegionOffW-1:0] first;          // offset of the first access
    logic                  two;
    logic [RegionOffW-1:0] second;         // offset of the second access
    logic [HashKeptW-1:0]  hash;
  } pair_t;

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

  function automatic logic [SlotW-1:0] encode(input logic [Regions-1:0] bits);
    logic [SlotW-1:0] result;
    result = '0;
    for (int r = 0; r < Regions; r++) if (bits[r]) result = result | SlotW'(r);
    return result;
  endfunction

  function automatic logic [IndexW-1:0] index_of(input logic [IndexHashW-1:0] hash,
                                                 input logic [RegionOffW-1:0] offset);
    return {hash, offset};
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
  logic [Regions-1:0][RegionLines-1:0] prior_q;  // matched prior pattern without bit t, else 0
  logic [AgePairs-1:0] older_q;  // bit (a, b) with a < b is set when a was used less recently

  // SWEEP STATE
  logic sweep_active_q;
  logic [IndexW-1:0] sweep_index_q;
  logic sweeping;

  // The flush cycle is the first cycle of the sweep.
  assign sweeping = sweep_active_q || cmd_i.flush;
  assign sweep_busy_o = sweeping;

  // STAGE 0: POP
  // Two accesses leave together only when they share a region, so the pop needs no table lookup
  // and at most one of a pair allocates. Dropped and discarded accesses always leave two a cycle.
  logic enable;
  logic train;
  logic same;
  logic [1:0] take;
  pair_t pair_s0;

  assign enable = settings_i.engine[EngSpatial].enable;
  assign train = enable && !sweeping;
  assign same = intake_i[0].addr[PaW-1:LineOffW+RegionOffW]
      == intake_i[1].addr[PaW-1:LineOffW+RegionOffW];

  assign take[0] = intake_valid_i[0];
  assign take[1] = intake_valid_i[0] && intake_valid_i[1] && (!train || same);
  assign intake_pop_o = take;

  // A covered first access cannot allocate, so the second one supplies the PC, page and level of
  // a pair's allocation. The select is the covered mark alone to keep the region compare off it.
  // Settings and levels are taken in the cycle in which the access leaves the intake FIFO.
  always_comb begin : p_pair
    logic [PcW-1:0] pc;
    logic gen;
    logic large_page;
    logic [RegionOffW-1:0] offset;
    logic [HashKeptW-1:0] hash;
    level_row_t row;
    logic adaptive;
    logic [LevelW-1:0] level;
    pc = intake_i[0].pc;
    gen = intake_i[0].gen;
    large_page = intake_i[0].large_page;
    offset = intake_i[0].addr[LineOffW+:RegionOffW];
    if (intake_i[0].covered) begin
      pc = intake_i[1].pc;
      gen = intake_i[1].gen;
      large_page = intake_i[1].large_page;
      offset = intake_i[1].addr[LineOffW+:RegionOffW];
    end
    hash = {PatternTagW'(pc_hash(pc) >> TagLow), IndexHashW'(pc_hash(pc))};
    adaptive = settings_i.engine[EngSpatial].adaptive;
    level = level_i[gen][EngSpatial];
    row = row_of(settings_i.engine[EngSpatial], level);
    pair_s0.opens = !intake_i[0].covered || (take[1] && !intake_i[1].covered);
    pair_s0.first_covered = intake_i[0].covered;
    pair_s0.first = intake_i[0].addr[LineOffW+:RegionOffW];
    pair_s0.two = take[1];
    pair_s0.second = intake_i[1].addr[LineOffW+:RegionOffW];
    pair_s0.hash = hash;
    pair_s0.lookup.line = {intake_i[0].addr[PaW-1:LineOffW+RegionOffW], offset};
    pair_s0.lookup.tag = hash[HashKeptW-1:IndexHashW];
    pair_s0.lookup.region_2m = settings_i.region_2m && large_page;
    pair_s0.lookup.distance = row.distance;
    pair_s0.lookup.limit = LimitW'({row.degree, 2'b00});
    pair_s0.lookup.fill = (row.l2_fill && (SpatialConf >= settings_i.l2_fill_threshold))
        ? FillL2 : FillLlc;
    pair_s0.lookup.sampled = adaptive && (level == '0);
    pair_s0.lookup.level0_shift = settings_i.level0_shift;
  end

  logic  valid_s1_q;
  pair_t pair_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage0_control
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= train && take[0];
    end
  end

  always_ff @(posedge clk_i) begin : p_stage0_data
    if (train && take[0]) pair_s1_q <= pair_s0;
  end

  // STAGE 1: TABLE COMPARE
  // The pair in stage 2 updates the table at the end of this cycle, so its region is compared
  // here too and stage 2 corrects the one entry that it allocated.
  logic valid_s2_q;
  pair_t pair_s2_q;
  logic [Regions-1:0] match_s1;
  logic [Regions-1:0] match_q;
  logic follows_q;  // stage 2 held the same region one cycle earlier

  for (genvar r = 0; r < Regions; r++) begin : g_match
    assign match_s1[r] = valid_q[r]
        && (generation_q[r].region == pair_s1_q.lookup.line[LineW-1:RegionOffW]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage1_control
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !cmd_i.flush;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage1_data
    if (valid_s1_q) begin
      pair_s2_q <= pair_s1_q;
      match_q <= match_s1;
      follows_q <= valid_s2_q && (pair_s2_q.lookup.line[LineW-1:RegionOffW]
          == pair_s1_q.lookup.line[LineW-1:RegionOffW]);
    end
  end

  // STAGE 2: REPLACEMENT CHOICE
  // The victim comes from the age matrix alone, beside the match correction.
  logic [Regions-1:0] oldest;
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
  end

  assign free = lowest(~valid_q);
  assign full = &valid_q;

  // STAGE 2: APPLY
  logic apply;
  logic [Regions-1:0] match;
  logic hit;
  logic [Regions-1:0] slot;
  logic alloc;
  logic evict;
  logic last_alloc_q;
  logic [Regions-1:0] last_slot_q;

  always_comb begin : p_apply
    match = match_q;
    if (last_alloc_q) match = (match_q & ~last_slot_q) | (follows_q ? last_slot_q : '0);
    apply = valid_s2_q && !cmd_i.flush;
    hit   = |match;
    slot  = hit ? match : (pair_s2_q.opens ? (full ? oldest : free) : '0);
    alloc = apply && !hit && pair_s2_q.opens;
    evict = alloc && full;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_last
    if (!rst_ni) begin
      last_alloc_q <= 1'b0;
      last_slot_q  <= '0;
    end else begin
      last_alloc_q <= alloc;
      last_slot_q  <= slot;
    end
  end

  // STAGE 2: TABLE WRITE
  // A covered first access has no effect on a region that the second one then allocates.
  logic [RegionLines-1:0] first_bit;
  logic [RegionLines-1:0] second_bit;
  logic [RegionLines-1:0] opened_bits;
  generation_t fresh;

  assign first_bit = RegionLines'(1) << pair_s2_q.first;
  assign second_bit = pair_s2_q.two ? RegionLines'(1) << pair_s2_q.second : '0;
  assign opened_bits = (pair_s2_q.first_covered ? '0 : first_bit) | second_bit;
  assign fresh = '{
          region: pair_s2_q.lookup.line[LineW-1:RegionOffW],
          hash: pair_s2_q.hash,
          offset: pair_s2_q.lookup.line[RegionOffW-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_table_control
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (cmd_i.flush) begin
      valid_q <= '0;
    end else if (alloc) begin
      valid_q <= valid_q | slot;
    end
  end

  always_ff @(posedge clk_i) begin : p_table_data
    for (int r = 0; r < Regions; r++) begin
      if (apply && slot[r]) begin
        footprint_q[r] <= alloc ? opened_bits : (footprint_q[r] | first_bit | second_bit);
      end
      if (alloc && slot[r]) generation_q[r] <= fresh;
    end
  end

  // The applied entry becomes the youngest.
  for (genvar a = 0; a < Regions; a++) begin : g_age_row
    for (genvar b = a + 1; b < Regions; b++) begin : g_age
      always_ff @(posedge clk_i or negedge rst_ni) begin : p_lru
        if (!rst_ni) begin
          older_q[age_bit(a, b)] <= 1'b1;
        end else if (apply && (slot[a] || slot[b])) begin
          older_q[age_bit(a, b)] <= slot[b];
        end
      end
    end
  end

  // STAGE 2: REPLACED GENERATION
  // The confirm of every entry is formed beside the age matrix and picked with the victim.
  logic [Regions-1:0] shared;
  write_t replaced;

  for (genvar r = 0; r < Regions; r++) begin : g_shared
    assign shared[r] = |(footprint_q[r] & prior_q[r]);
  end

  always_comb begin : p_replaced
    generation_t picked;
    logic [RegionLines-1:0] pattern;
    picked  = '0;
    pattern = '0;
    for (int r = 0; r < Regions; r++) begin
      if (oldest[r]) begin
        picked  = picked | generation_q[r];
        pattern = pattern | footprint_q[r];
      end
    end
    replaced.index = index_of(picked.hash[IndexHashW-1:0], picked.offset);
    replaced.confirmed = |(oldest & shared);
    replaced.tag = picked.hash[HashKeptW-1:IndexHashW];
    replaced.pattern = pattern;
  end

  // STAGE 3: PATTERN READ
  logic valid_s3_q;
  lookup_t lookup_s3_q;
  logic [IndexW-1:0] index_s3_q;
  logic [SlotW-1:0] slot_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage2_control
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= alloc;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage2_data
    if (alloc) begin
      lookup_s3_q <= pair_s2_q.lookup;
      index_s3_q <= index_of(pair_s2_q.hash[IndexHashW-1:0], pair_s2_q.lookup.line[RegionOffW-1:0]);
      slot_s3_q <= encode(full ? oldest : free);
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

  assign read = valid_s3_q && !cmd_i.flush;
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
      if ((BufferCountW'(b) < buffer_count_q) && (buffer_q[b].index == index_s3_q)) begin
        buffer_hit = 1'b1;
        buffer_word = '{
            valid: 1'b1,
            confirmed: buffer_q[b].confirmed,
            tag: buffer_q[b].tag,
            pattern: buffer_q[b].pattern
        };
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
    ram_write_word = '{
        valid: 1'b1,
        confirmed: buffer_q[0].confirmed,
        tag: buffer_q[0].tag,
        pattern: buffer_q[0].pattern
    };
    if (sweeping) begin
      ram_address = cmd_i.flush ? '0 : sweep_index_q;
      ram_write_word = '0;
    end else if (read) begin
      ram_address = index_s3_q;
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

  // STAGE 4: READ DATA
  logic valid_s4_q;
  lookup_t lookup_s4_q;
  logic [SlotW-1:0] slot_s4_q;
  logic buffer_hit_s4_q;
  word_t buffer_word_s4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage3_control
    if (!rst_ni) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage3_data
    if (read) begin
      lookup_s4_q <= lookup_s3_q;
      slot_s4_q <= slot_s3_q;
      buffer_hit_s4_q <= buffer_hit;
      buffer_word_s4_q <= buffer_word;
    end
  end

  logic valid_s5_q;
  lookup_t lookup_s5_q;
  logic [SlotW-1:0] slot_s5_q;
  logic buffer_hit_s5_q;
  word_t buffer_word_s5_q;
  word_t ram_word_s5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage4_control
    if (!rst_ni) begin
      valid_s5_q <= 1'b0;
    end else begin
      valid_s5_q <= valid_s4_q && !cmd_i.flush;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage4_data
    if (valid_s4_q) begin
      lookup_s5_q <= lookup_s4_q;
      slot_s5_q <= slot_s4_q;
      buffer_hit_s5_q <= buffer_hit_s4_q;
      buffer_word_s5_q <= buffer_word_s4_q;
      ram_word_s5_q <= ram_read_word;
    end
  end

  // STAGE 5: TRIGGER
  word_t word;
  logic matched;
  logic trigger;
  logic [OrderW-1:0] order;
  logic wants;
  logic suppress;
  logic push;
  logic [SampleW-1:0] sample_q;
  logic [SampleW-1:0] sample_next;

  assign word = buffer_hit_s5_q ? buffer_word_s5_q : ram_word_s5_q;
  assign matched = valid_s5_q && !cmd_i.flush && word.valid && (word.tag == lookup_s5_q.tag);
  assign trigger = matched && word.confirmed;
  assign order = order_of(word.pattern, lookup_s5_q.line[RegionOffW-1:0], lookup_s5_q.distance);
  assign wants = trigger && (order != '0);

  always_comb begin : p_sample
    logic [SampleW-1:0] mask;
    mask = ~({SampleW{1'b1}} << lookup_s5_q.level0_shift);
    suppress = lookup_s5_q.sampled && (sample_q != '0);
    sample_next = sample_q;
    if (wants && lookup_s5_q.sampled) sample_next = (sample_q + 1'b1) & mask;
    push = wants && !suppress;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample_count
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_next;
    end
  end

  // STAGE 5: PRIOR PATTERN
  // The read data reaches the entry three cycles after its allocation. An entry is replaced only
  // after every other entry was used since, so with four entries or more the prior is in place
  // before its generation can end. A flush in between clears the entry and stops the capture.
  logic capture;
  logic [RegionLines-1:0] trigger_bit;
  logic [RegionLines-1:0] prior;

  assign capture = valid_s5_q && !cmd_i.flush;
  assign trigger_bit = RegionLines'(1) << lookup_s5_q.line[RegionOffW-1:0];
  assign prior = matched ? word.pattern & ~trigger_bit : '0;

  always_ff @(posedge clk_i) begin : p_prior
    for (int r = 0; r < Regions; r++) begin
      if (capture && (slot_s5_q == SlotW'(r))) prior_q[r] <= prior;
    end
  end

  // STAGE 6: BURST PUSH
  logic push_q;
  logic [LineW-1:0] trigger_line_q;
  logic [OrderW-1:0] order_q;
  logic [LimitW-1:0] limit_q;
  logic region_2m_q;
  fill_e fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stage5_control
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push;
    end
  end

  always_ff @(posedge clk_i) begin : p_stage5_data
    if (push) begin
      trigger_line_q <= lookup_s5_q.line;
      order_q <= order;
      limit_q <= lookup_s5_q.limit;
      region_2m_q <= lookup_s5_q.region_2m;
      fill_q <= lookup_s5_q.fill;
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
      .push_i        (push_q),
      .trigger_line_i(trigger_line_q),
      .order_i       (order_q),
      .limit_i       (limit_q),
      .region_2m_i   (region_2m_q),
      .fill_i        (fill_q),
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
    assert ((Regions >= 4) && (IndexW > RegionOffW) && (IndexHashW <= TagLow)
            && ((Entries & (Entries - 1)) == 0) && (BufferDepth >= 1));
  end

  a_pop_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_pop_o[1] |-> intake_pop_o[0]);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (intake_pop_o & ~intake_valid_i) == 2'b00);

  a_pair_one_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_pop_o[1] && enable && !sweeping |-> same);

  logic touched;

  assign touched = apply && (hit || pair_s2_q.opens);

  a_slot_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) touched |-> $onehot(slot));

  a_covered_no_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply && !hit && !pair_s2_q.opens |-> slot == '0);

  a_covered_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc && pair_s2_q.first_covered |-> pair_s2_q.two);

  a_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(oldest));

  // The corrected match equals a compare against the table as it is now.
  logic [Regions-1:0] match_now;

  for (genvar r = 0; r < Regions; r++) begin : g_match_now
    assign match_now[r] = valid_q[r]
        && (generation_q[r].region == pair_s2_q.lookup.line[LineW-1:RegionOffW]);
  end

  a_forwarding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |-> match == match_now);

  a_no_sweep_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_s3_q && sweep_active_q));

  // The victim's prior pattern has been captured.
  logic [Regions-1:0] capture_due;

  assign capture_due = (valid_s3_q ? Regions'(1) << slot_s3_q : '0)
      | (valid_s4_q ? Regions'(1) << slot_s4_q : '0) | (valid_s5_q ? Regions'(1) << slot_s5_q : '0);

  a_prior_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict |-> (oldest & capture_due) == '0);

  a_capture_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |-> valid_q[slot_s5_q]);

  a_prior_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |-> !$isunknown(prior));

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
