// Temporal correlation engine with a skewed two-way successor table in one-port SRAM.
module apf_corr
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // The assertions sample the reset in their disable clause.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // INTAKE
    input  logic intake_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine reads only its own fields out of the shared access, settings and levels.
    input  obs_t intake_i,
    output logic intake_ready_o,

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

    // TABLE
    output table_events_t table_events_o,
    output logic          sweep_busy_o
);

  // GEOMETRY
  localparam int unsigned Entries = Cfg.CorrEntries;
  localparam int unsigned Rows = Entries / CorrWays;  // entries of each way
  localparam int unsigned IndexW = $clog2(Rows);
  localparam int unsigned History = Cfg.CorrHistory;
  localparam int unsigned SlotW = $clog2(History);
  localparam int unsigned FillW = $clog2(History + 1);
  localparam int unsigned FillCompareW = (FillW > DistW) ? FillW : DistW;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam int unsigned FoldShift = 5;  // second term of the way-0 fold

  if (Entries < 4 || Entries > 4096 || (Entries & (Entries - 1)) != 0) begin : g_bad_entries
    $error("apf_corr needs a power-of-two CorrEntries from 4 to 4096");
  end
  if (CorrWays != 2) begin : g_bad_ways
    $error("apf_corr is written for two ways");
  end
  if (History < 2 || (History & (History - 1)) != 0) begin : g_bad_history
    $error("apf_corr needs a power-of-two CorrHistory of at least 2");
  end
  if (CorrDigitSum != CorrMultiplier) begin : g_bad_digits
    $error("apf_corr hash digits do not sum to CorrMultiplier");
  end

  // TYPES
  // One SRAM row
  typedef struct packed {
    logic                  valid;
    logic [CorrTagW-1:0]   tag;
    logic [LineW-1:0]      succ0;        // most recent successor
    logic                  succ1_valid;
    logic [LineW-1:0]      succ1;        // previous different successor
    logic [CorrStampW-1:0] stamp;        // training count of the last write
  } entry_t;

  // The entries a line can use, one in each way
  typedef struct packed {entry_t [CorrWays-1:0] way;} ways_t;

  typedef struct packed {
    logic [IndexW-1:0]   index;
    logic [CorrTagW-1:0] tag;
  } key_t;

  typedef key_t [CorrWays-1:0] keys_t;

  typedef struct packed {
    logic [LineW-1:0]        line;
    keys_t                   keys;
    logic                    adjacent;      // distance 1, trained from the held entries
    logic                    pair;          // degree 2 or more
    fill_e                   fill;
    logic                    sampled;       // adaptive at level 0
    logic [SampleShiftW-1:0] level0_shift;
  } access_t;

  typedef struct packed {
    access_t access;
    logic                train;  // the history held at least distance lines
    keys_t               past;   // keys of P
    logic [CorrWays-1:0] same;   // P and M share the entry of a way
  } work_t;

  typedef struct packed {
    logic   way;
    entry_t entry;
  } update_t;

  // FUNCTIONS
  // A reduced table keeps the low index bits and the full tags
  function automatic keys_t keys_of(input logic [LineW-1:0] line);
    logic [CorrProductW-1:0] low;
    logic [CorrProductW-1:0] hash;
    logic [IndexW-1:0] fold;
    keys_t keys;
    low = line[CorrProductW-1:0];
    hash = corr_hash(line);
    fold = IndexW'(low[CorrHashW-1:0] ^ CorrHashW'(low >> FoldShift)
        ^ CorrHashW'(low >> CorrHashW) ^ CorrHashW'(low >> (2 * CorrHashW)));
    keys[0] = '{index: fold, tag: low[CorrProductW-1:CorrHashW]};
    keys[1] = '{index: IndexW'(hash[CorrProductW-1:CorrTagW]), tag: hash[CorrTagW-1:0]};
    return keys;
  endfunction

  function automatic logic [CorrWays-1:0] way_hits(input ways_t entries, input keys_t keys);
    logic [CorrWays-1:0] result;
    for (int w = 0; w < CorrWays; w++) begin
      result[w] = entries.way[w].valid && (entries.way[w].tag == keys[w].tag);
    end
    return result;
  endfunction

  // Way 0 was trained longer ago than way 1, counted back from the training count
  function automatic logic older_first(input ways_t entries, input logic [CorrStampW-1:0] count);
    logic [CorrWays-1:0][CorrStampW-1:0] age;
    for (int w = 0; w < CorrWays; w++) age[w] = count - entries.way[w].stamp;
    return age[0] > age[1];
  endfunction

  // Way of a training write of P: its own entry, way 0 first, else the invalid or older way, way 1
  // on a tie
  function automatic logic way_of(input logic [CorrWays-1:0] match, input ways_t entries,
                                  input logic older);
    if (|match) return !match[0];
    if (!entries.way[0].valid) return 1'b0;
    if (!entries.way[1].valid) return 1'b1;
    return !older;
  endfunction

  // Entry written for P in the way chosen: a new entry, or P's own entry with the line as its
  // most recent successor
  function automatic entry_t written_entry(input entry_t entry, input logic hit,
                                           input logic repeated, input logic [CorrTagW-1:0] tag,
                                           input logic [LineW-1:0] line,
                                           input logic [CorrStampW-1:0] count);
    entry_t result;
    result = entry;
    if (!hit) begin
      result = '{valid: 1'b1, tag: tag, succ0: line, succ1_valid: 1'b0, succ1: '0, stamp: '0};
    end else if (!repeated) begin
      result.succ1 = entry.succ0;
      result.succ1_valid = 1'b1;
      result.succ0 = line;
    end
    result.stamp = count;
    return result;
  endfunction

  // Training write of P from the entries and keys alone
  function automatic update_t update_of(input ways_t entries, input keys_t keys,
                                        input logic [LineW-1:0] line,
                                        input logic [CorrStampW-1:0] count, input logic older);
    update_t result;
    logic [CorrWays-1:0] match;
    match = way_hits(entries, keys);
    result.way = way_of(match, entries, older);
    result.entry = written_entry(entries.way[result.way], |match,
                                 entries.way[result.way].succ0 == line, keys[result.way].tag,
                                 line, count);
    return result;
  endfunction

  // TABLE SWEEP
  // A flush restarts the sweep at row 0 in the flush cycle and ends every access in the pipeline,
  // so nothing else asks for the ports while it runs.
  logic flush;
  logic sweep_q;
  logic [IndexW-1:0] sweep_index_q;
  logic sweeping;

  assign flush = cmd_i.flush;
  assign sweeping = sweep_q || flush;
  assign sweep_busy_o = sweeping;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sweep
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (flush) begin
      sweep_q <= 1'b1;
      sweep_index_q <= IndexW'(1);
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == IndexW'(Rows - 1)) sweep_q <= 1'b0;
    end
  end

  // HISTORY
  keys_t [History-1:0] history_q;
  logic [SlotW-1:0] newest_q;  // slot of the most recent line
  logic [FillW-1:0] filled_q;

  // STAGE 0: EXIT
  // The next access may leave one cycle after a dropped or discarded one, two after one applied
  // at distance 1 and three after one applied at a larger distance.
  engine_cfg_t engine;
  level_row_t row;
  logic [LevelW-1:0] level;
  logic [1:0] wait_q;
  logic pop;
  logic apply;
  work_t work_s0;

  assign engine = settings_i.engine[EngCorr];
  assign level = level_i[intake_i.gen][EngCorr];
  assign row = row_of(engine, level);

  assign pop = intake_valid_i && (wait_q == '0);
  assign apply = pop && !sweeping && engine.enable;
  assign intake_ready_o = pop;

  assign table_events_o.sweep_drop = {1'b0, pop && sweeping};
  assign table_events_o.pattern_drop = 1'b0;

  // The keys of P are kept in the history, so only M is hashed here.
  always_comb begin : p_access
    logic [SlotW-1:0] slot;
    work_s0.access.line = line_of(intake_i.addr);
    work_s0.access.keys = keys_of(work_s0.access.line);
    work_s0.access.adjacent = row.distance <= DistW'(1);
    work_s0.access.pair = row.degree >= DegW'(2);
    work_s0.access.fill = (row.l2_fill && (CorrConf >= settings_i.l2_fill_threshold))
        ? FillL2 : FillLlc;
    work_s0.access.sampled = engine.adaptive && (level == '0);
    work_s0.access.level0_shift = settings_i.level0_shift;
    slot = newest_q - SlotW'(row.distance - 1'b1);
    // A distance longer than the history never trains, so the compare keeps every distance bit.
    work_s0.train = FillCompareW'(filled_q) >= FillCompareW'(row.distance);
    work_s0.past = history_q[slot];
    for (int w = 0; w < CorrWays; w++) begin
      work_s0.same[w] = work_s0.past[w].index == work_s0.access.keys[w].index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wait
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (pop) begin
      wait_q <= !apply ? 2'd0 : (work_s0.access.adjacent ? 2'd1 : 2'd2);
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // PIPELINE
  // An adjacent access reads M in slot 1, writes P in slot 2 and predicts in stage 3. A far access
  // reads P in slot 1, reads M in slot 2, writes P in slot 3 and predicts in stage 4. Reading P
  // first leaves a full cycle between its read data register and the write.
  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  logic valid_s4_q;
  logic live_s1;
  logic live_s2;
  logic live_s3;
  logic live_s4;
  work_t work_s1_q;
  work_t work_s2_q;
  work_t work_s3_q;
  // The last stages read only part of the access.
  /* verilator lint_off UNUSEDSIGNAL */
  access_t access_s4_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign live_s1 = valid_s1_q && !flush;
  assign live_s2 = valid_s2_q && !flush;
  assign live_s3 = valid_s3_q && !flush;
  assign live_s4 = valid_s4_q && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_valid
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
    end else begin
      valid_s1_q <= apply;
      valid_s2_q <= live_s1;
      valid_s3_q <= live_s2;
      valid_s4_q <= live_s3 && !work_s3_q.access.adjacent;
    end
  end

  always_ff @(posedge clk_i) begin : p_stages
    if (apply) work_s1_q <= work_s0;
    if (valid_s1_q) work_s2_q <= work_s1_q;
    if (valid_s2_q) work_s3_q <= work_s2_q;
    if (valid_s3_q) access_s4_q <= work_s3_q.access;
  end

  // Stage 1 pushes M, so the next access looks P up after the push.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_history_control
    if (!rst_ni) begin
      newest_q <= '0;
      filled_q <= '0;
    end else if (flush) begin
      newest_q <= '0;
      filled_q <= '0;
    end else if (live_s1) begin
      newest_q <= newest_q + 1'b1;
      if (filled_q != FillW'(History)) filled_q <= filled_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : p_history_data
    if (live_s1) history_q[newest_q+1'b1] <= work_s1_q.access.keys;
  end

  // TRAINING COUNT
  logic train_slot_q;  // the slot is a training write
  logic [CorrStampW-1:0] count_q;
  logic [CorrStampW-1:0] count_next;

  assign count_next = flush ? '0 : count_q + CorrStampW'(train_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_count
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  // SRAM PORTS
  // Requests, write enable, addresses and the write data of an adjacent write come from
  // registers, because each drives every macro of a way, so a slot is chosen in the cycle before
  // it. A flush cannot stop the slot already chosen, which is harmless as the sweep writes every
  // row after it.
  logic [CorrWays-1:0] ram_req_q;
  logic ram_we_q;
  logic [CorrWays-1:0][IndexW-1:0] ram_addr_q;
  entry_t ram_wdata_q;
  logic far_slot_q;  // the slot is a far write, whose data is formed in the slot
  logic [CorrWays-1:0] ram_req;
  logic ram_we;
  logic [CorrWays-1:0][IndexW-1:0] ram_addr;
  entry_t ram_wdata;
  logic far_slot;
  logic train_slot;
  ways_t ram_rdata;
  ways_t read_data_q;  // raw read data, for the prediction and the far write
  ways_t held_q;  // entries of the last line in the history, with that access's write applied

  // ADJACENT WRITE
  // The held entries are registered with their tag compare against the keys of their own line,
  // which are P's keys when the next access trains at distance 1, and with their age compare
  // against the count of that access's write slot. Only the successor compare waits for the
  // slot, beside the way select, so the way that selects the write data comes from registers.
  logic [CorrWays-1:0] held_match_q;
  logic held_older_q;
  logic [CorrWays-1:0] held_repeated;
  update_t adjacent_write;

  for (genvar w = 0; w < CorrWays; w++) begin : g_held_repeated
    assign held_repeated[w] = held_q.way[w].succ0 == work_s1_q.access.line;
  end

  assign adjacent_write.way = way_of(held_match_q, held_q, held_older_q);
  assign adjacent_write.entry = written_entry(
      held_q.way[adjacent_write.way], |held_match_q, held_repeated[adjacent_write.way],
      work_s1_q.past[adjacent_write.way].tag, work_s1_q.access.line, count_q);

  always_comb begin : p_slot
    ram_req    = '0;
    ram_we     = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    far_slot   = 1'b0;
    train_slot = 1'b0;
    if (sweeping) begin
      ram_req = '1;
      ram_we  = 1'b1;
      for (int w = 0; w < CorrWays; w++) ram_addr[w] = flush ? '0 : sweep_index_q;
    end else if (apply) begin
      ram_req = {CorrWays{work_s0.access.adjacent || work_s0.train}};
      for (int w = 0; w < CorrWays; w++) begin
        ram_addr[w] = work_s0.access.adjacent ? work_s0.access.keys[w].index
            : work_s0.past[w].index;
      end
    end else if (live_s1 && work_s1_q.access.adjacent) begin
      ram_req[adjacent_write.way] = work_s1_q.train;
      ram_we = 1'b1;
      for (int w = 0; w < CorrWays; w++) ram_addr[w] = work_s1_q.past[w].index;
      ram_wdata  = adjacent_write.entry;
      train_slot = work_s1_q.train;
    end else if (live_s1) begin
      ram_req = '1;
      for (int w = 0; w < CorrWays; w++) ram_addr[w] = work_s1_q.access.keys[w].index;
    end else if (live_s2 && !work_s2_q.access.adjacent) begin
      ram_req = {CorrWays{work_s2_q.train}};
      ram_we  = 1'b1;
      for (int w = 0; w < CorrWays; w++) ram_addr[w] = work_s2_q.past[w].index;
      far_slot   = 1'b1;
      train_slot = work_s2_q.train;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_slot_control
    if (!rst_ni) begin
      ram_req_q    <= '0;
      ram_we_q     <= 1'b0;
      far_slot_q   <= 1'b0;
      train_slot_q <= 1'b0;
    end else begin
      ram_req_q    <= ram_req;
      ram_we_q     <= ram_we;
      far_slot_q   <= far_slot;
      train_slot_q <= train_slot;
    end
  end

  always_ff @(posedge clk_i) begin : p_slot_data
    ram_addr_q  <= ram_addr;
    ram_wdata_q <= ram_wdata;
  end

  // FAR WRITE
  // The entries of P return one cycle before the write. That cycle compares them with P's keys,
  // ages and line and registers the way, so the write slot forms the entry and enables only the
  // way chosen from registers alone.
  logic [CorrWays-1:0] past_match;  // in the cycle P's entries return
  logic [CorrWays-1:0] past_repeated;
  logic far_way_q;
  logic far_hit_q;
  logic [CorrWays-1:0] far_repeated_q;
  update_t far_write;
  logic [CorrWays-1:0] table_req;
  entry_t table_wdata;

  assign past_match = way_hits(ram_rdata, work_s2_q.past);
  for (genvar w = 0; w < CorrWays; w++) begin : g_past_repeated
    assign past_repeated[w] = ram_rdata.way[w].succ0 == work_s2_q.access.line;
  end

  assign far_write.way = far_way_q;
  assign far_write.entry = written_entry(
      read_data_q.way[far_way_q], far_hit_q, far_repeated_q[far_way_q],
      work_s3_q.past[far_way_q].tag, work_s3_q.access.line, count_q);

  for (genvar w = 0; w < CorrWays; w++) begin : g_way
    assign table_req[w] = ram_req_q[w] && (!far_slot_q || (far_way_q == w));

    apf_ram_1p #(
        .Depth(Rows),
        .Width($bits(entry_t))
    ) u_table (
        .clk_i  (clk_i),
        .req_i  (table_req[w]),
        .we_i   (ram_we_q),
        .addr_i (ram_addr_q[w]),
        .wdata_i(table_wdata),
        .rdata_o(ram_rdata.way[w])
    );
  end

  assign table_wdata = far_slot_q ? far_write.entry : ram_wdata_q;

  // READ DATA
  // The read of M returns in stage 2 for an adjacent access and in stage 3 for a far one, the same
  // cycle as that access's own write. A write to one of M's entries then replaces the read data
  // in the held entries, which the next access trains from at distance 1. The entry written
  // holds P's tag and the slot's count, so its compares with M's keys and the next count need
  // neither the read data nor the write data.
  logic write_adjacent;
  logic write_far;
  logic read_q;
  logic capture;
  logic capture_far;
  logic [CorrWays-1:0] capture_write;
  keys_t line_keys;  // keys of M, in a capture cycle
  keys_t line_past;  // keys of P, in a capture cycle
  logic [CorrWays-1:0] line_match;
  ways_t held_next;
  logic [CorrWays-1:0] held_match;
  logic [CorrWays-1:0][CorrStampW-1:0] held_age;  // at the next slot's count

  assign write_adjacent = valid_s2_q && work_s2_q.access.adjacent && work_s2_q.train;
  assign write_far = valid_s3_q && !work_s3_q.access.adjacent && work_s3_q.train;
  assign capture_far = valid_s3_q && !work_s3_q.access.adjacent;
  assign capture = (valid_s2_q && work_s2_q.access.adjacent) || capture_far;
  assign line_keys = capture_far ? work_s3_q.access.keys : work_s2_q.access.keys;
  assign line_past = capture_far ? work_s3_q.past : work_s2_q.past;
  assign line_match = way_hits(ram_rdata, line_keys);

  for (genvar w = 0; w < CorrWays; w++) begin : g_capture
    assign capture_write[w] = table_req[w]
        && ((write_adjacent && work_s2_q.same[w]) || (write_far && work_s3_q.same[w]));
    assign held_next.way[w] = capture_write[w] ? table_wdata : ram_rdata.way[w];
    assign held_match[w] = capture_write[w] ? (line_past[w].tag == line_keys[w].tag)
        : line_match[w];
    assign held_age[w] = capture_write[w] ? count_next - count_q
        : count_next - ram_rdata.way[w].stamp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_read_control
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= (|ram_req_q) && !ram_we_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_read_data
    if (read_q) begin
      read_data_q <= ram_rdata;
      far_way_q <= way_of(past_match, ram_rdata, older_first(ram_rdata, count_next));
      far_hit_q <= |past_match;
      far_repeated_q <= past_repeated;
    end
    if (capture) begin
      held_q <= held_next;
      held_match_q <= held_match;
      held_older_q <= held_age[0] > held_age[1];
    end
  end

  // PREDICTION
  logic predict;
  /* verilator lint_off UNUSEDSIGNAL */
  access_t predicted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CorrWays-1:0] match;
  logic hit;
  // Entry of M, way 0 first. Its valid bit, tag and stamp are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair;
  logic suppress;
  logic push;
  logic [SampleW-1:0] sample_q;

  assign predict = (live_s3 && work_s3_q.access.adjacent) || live_s4;
  assign predicted = live_s4 ? access_s4_q : work_s3_q.access;
  assign match = way_hits(read_data_q, predicted.keys);
  assign hit = |match;
  assign found = read_data_q.way[!match[0]];
  assign pair = predicted.pair && found.succ1_valid && (found.succ1 != found.succ0);
  assign suppress = predicted.sampled && (sample_q != '0);
  assign push = predict && hit && !suppress;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sample
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (predict && hit && predicted.sampled) begin
      sample_q <= (sample_q + 1'b1) & ~({SampleW{1'b1}} << predicted.level0_shift);
    end
  end

  // BURST FIFO
  logic dropped;

  apf_corr_burst #(
      .Depth(Cfg.BurstDepth)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (engine.enable),
      .flush_i     (flush),
      .tick_i      (tick_i),
      .age_limit_i (settings_i.age_limit),
      .push_i      (push),
      .first_i     (found.succ0),
      .second_i    (found.succ1),
      .pair_i      (pair),
      .fill_i      (predicted.fill),
      .cand_valid_o(cand_valid_o),
      .cand_o      (cand_o),
      .cand_ready_i(cand_ready_i),
      .drop_o      (dropped),
      .age_out_o   (events_o.burst_age_out)
  );

  assign events_o.burst_drop = {1'b0, dropped};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [2:0] slot_users;

  assign slot_users = 3'(apply) + 3'(live_s1) + 3'(live_s2 && !work_s2_q.access.adjacent);

  a_one_slot_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_users <= 3'd1);

  a_sweep_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweeping |-> slot_users == '0);

  a_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_adjacent || write_far) && !$past(
      flush
  ) |-> train_slot_q && ram_we_q && (far_slot_q == write_far));

  // The far write follows its read, and the compares registered with the read data give the
  // write that the entries and keys give in the slot.
  a_far_read_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni) far_slot_q && train_slot_q |-> $past(
      read_q
  ) && (far_write == update_of(
      read_data_q, work_s3_q.past, work_s3_q.access.line, count_q, older_first(read_data_q, count_q)
  )));

  // The compares registered with the held entries are those of the next training write at
  // distance 1, whose P is the line of the held entries and whose slot has the count they took.
  a_adjacent_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_s1 && work_s1_q.access.adjacent && work_s1_q.train |-> adjacent_write
                   == update_of(held_q, work_s1_q.past, work_s1_q.access.line, count_q,
                                older_first(held_q, count_q)));

  a_held_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   capture |=> held_match_q == way_hits(held_q, $past(line_keys)));

  a_held_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   capture |=> held_older_q == older_first(held_q, $past(count_next)));

  a_no_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_adjacent && write_far));

  // A training write changes exactly one way, and a read takes both.
  a_one_way_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_slot_q |-> $onehot(table_req));

  a_read_both_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|ram_req_q) && !ram_we_q |-> &ram_req_q);

  a_written_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_slot_q |-> table_wdata.valid && (table_wdata.stamp == count_q));

  // A far write that finds P keeps its entry where it is.
  logic [CorrWays-1:0] far_match;
  logic far_hit;

  assign far_match = way_hits(read_data_q, work_s3_q.past);
  assign far_hit   = |far_match;

  a_far_hit_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_far && far_hit |-> far_match[far_write.way]
                   && (table_wdata.tag == work_s3_q.past[far_write.way].tag));

  // A line is allocated only when neither way holds it, which only the full tables can tell
  // apart from aliasing in the dropped index bits.
  if (IndexW == CorrHashW) begin : g_one_way
    a_one_way_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) predict |-> !(&match));

    a_one_way_trained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_far |-> !(&far_match));
  end

  // The digit tree against a plain multiply, and the fold against its definition
  logic [CorrProductW-1:0] product;
  logic [CorrProductW-1:0] low;
  key_t product_key;
  key_t fold_key;

  assign product = work_s0.access.line[CorrProductW-1:0] * CorrMultiplier;
  assign low = work_s0.access.line[CorrProductW-1:0];
  assign product_key = '{
          index: IndexW'(product[CorrProductW-1:CorrTagW]),
          tag: product[CorrTagW-1:0]
      };
  assign fold_key = '{
          index: IndexW'(low[10:0] ^ low[15:5] ^ low[21:11] ^ {1'b0, low[31:22]}),
          tag: low[31:11]
      };

  a_key_is_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_valid_i |-> work_s0.access.keys[1] == product_key);

  a_key_is_fold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_valid_i |-> work_s0.access.keys[0] == fold_key);

  a_one_prediction :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(live_s4 && live_s3 && work_s3_q.access.adjacent));

  a_read_data_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) predict |-> $past(read_q));

  a_pop_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |=> !pop);

  a_far_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply && !work_s0.access.adjacent |=> ##1 !pop);

  a_ready_is_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_ready_o |-> intake_valid_i);

  a_distance_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply |-> row.distance inside {[1 : MaxDistance]});

  // After an update the two successors differ, so a recorded pair never repeats a line.
  a_successors_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   predict && hit && found.succ1_valid |-> found.succ1 != found.succ0);

  // A burst holds at least succ0 of a valid entry of M, and succ1 only when that is recorded.
  a_push_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |->
                   found.valid && (found.tag == predicted.keys[!match[0]].tag)
                   && (!pair || found.succ1_valid));

  a_push_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !$isunknown(found.succ0));

  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_adjacent || write_far |-> !$isunknown(
      {table_req, table_wdata}
  ));

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {intake_ready_o, sweep_busy_o, table_events_o, events_o}
  ));
`endif

endmodule
