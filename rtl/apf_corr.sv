// Temporal correlation engine with a two-way successor table in one-port SRAM.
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
  localparam int unsigned Sets = Entries / CorrWays;
  localparam int unsigned IndexW = $clog2(Sets);
  localparam int unsigned History = Cfg.CorrHistory;
  localparam int unsigned SlotW = $clog2(History);
  localparam int unsigned FillW = $clog2(History + 1);
  localparam int unsigned FillCompareW = (FillW > DistW) ? FillW : DistW;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;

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
  typedef struct packed {
    logic                valid;
    logic [CorrTagW-1:0] tag;
    logic [LineW-1:0]    succ0;        // most recent successor
    logic                succ1_valid;
    logic [LineW-1:0]    succ1;        // previous different successor
  } entry_t;

  // One SRAM row
  typedef struct packed {
    entry_t [CorrWays-1:0] way;
    logic                  mru;  // way written last
  } set_t;

  typedef struct packed {
    logic [IndexW-1:0]   index;
    logic [CorrTagW-1:0] tag;
  } key_t;

  typedef struct packed {
    logic [LineW-1:0]        line;
    key_t                    key;
    logic                    adjacent;      // distance 1, trained from the held set
    logic                    pair;          // degree 2 or more
    fill_e                   fill;
    logic                    sampled;       // adaptive at level 0
    logic [SampleShiftW-1:0] level0_shift;
  } access_t;

  typedef struct packed {
    access_t access;
    logic    train;  // the history held at least distance lines
    key_t    past;   // key of P
    logic    same;   // P and M share a set
  } work_t;

  // FUNCTIONS
  // A reduced table keeps the low index bits and the full tag
  function automatic key_t key_of(input logic [LineW-1:0] line);
    logic [CorrProductW-1:0] hash;
    hash = corr_hash(line);
    return '{index: IndexW'(hash[CorrProductW-1:CorrTagW]), tag: hash[CorrTagW-1:0]};
  endfunction

  function automatic logic [CorrWays-1:0] way_hits(input entry_t [CorrWays-1:0] ways,
                                                   input logic [CorrTagW-1:0] tag);
    logic [CorrWays-1:0] result;
    for (int w = 0; w < CorrWays; w++) begin
      result[w] = ways[w].valid && (ways[w].tag == tag);
    end
    return result;
  endfunction

  // Way a training write takes: the hit, else an invalid way, else the one that is not mru
  function automatic logic chosen_way(input set_t stored, input logic [CorrWays-1:0] match);
    logic way;
    if (|match) begin
      way = !match[0];
    end else if (stored.way[0].valid && stored.way[1].valid) begin
      way = !stored.mru;
    end else begin
      way = stored.way[0].valid;
    end
    return way;
  endfunction

  function automatic set_t trained(input set_t stored, input logic [CorrTagW-1:0] tag,
                                   input logic [LineW-1:0] line);
    set_t result;
    logic [CorrWays-1:0] match;
    logic way;
    match = way_hits(stored.way, tag);
    way = chosen_way(stored, match);
    result = stored;
    result.mru = way;
    if (!(|match)) begin
      result.way[way] = '{valid: 1'b1, tag: tag, succ0: line, succ1_valid: 1'b0, succ1: '0};
    end else if (stored.way[way].succ0 != line) begin
      result.way[way].succ1 = stored.way[way].succ0;
      result.way[way].succ1_valid = 1'b1;
      result.way[way].succ0 = line;
    end
    return result;
  endfunction

  // TABLE SWEEP
  // A flush restarts the sweep at set 0 in the flush cycle and ends every access in the pipeline,
  // so nothing else asks for the port while it runs.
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
      if (sweep_index_q == IndexW'(Sets - 1)) sweep_q <= 1'b0;
    end
  end

  // HISTORY
  key_t [History-1:0] history_q;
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

  // P's key is kept in the history, so only M's is hashed here.
  always_comb begin : p_access
    logic [SlotW-1:0] slot;
    work_s0.access.line = line_of(intake_i.addr);
    work_s0.access.key = key_of(work_s0.access.line);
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
    work_s0.same = work_s0.past.index == work_s0.access.key.index;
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
    if (live_s1) history_q[newest_q+1'b1] <= work_s1_q.access.key;
  end

  // SRAM PORT
  // Request, write enable, address and the write data of an adjacent write come from registers,
  // because each drives every macro of the table, so a slot is chosen in the cycle before it. A
  // flush cannot stop the slot already chosen, which is harmless as the sweep writes every set
  // after it.
  logic ram_req_q;
  logic ram_we_q;
  logic [IndexW-1:0] ram_addr_q;
  set_t ram_wdata_q;
  logic far_slot_q;  // the slot is a far write, whose data is formed in the slot
  logic ram_req;
  logic ram_we;
  logic [IndexW-1:0] ram_addr;
  set_t ram_wdata;
  logic far_slot;
  set_t ram_rdata;
  set_t read_data_q;  // raw read data, for the prediction and the far write
  set_t held_q;  // set of the last line in the history, with that access's write applied

  always_comb begin : p_slot
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    far_slot  = 1'b0;
    if (sweeping) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = flush ? '0 : sweep_index_q;
    end else if (apply) begin
      ram_req  = work_s0.access.adjacent || work_s0.train;
      ram_addr = work_s0.access.adjacent ? work_s0.access.key.index : work_s0.past.index;
    end else if (live_s1) begin
      ram_req   = !work_s1_q.access.adjacent || work_s1_q.train;
      ram_we    = work_s1_q.access.adjacent;
      ram_addr  = work_s1_q.access.adjacent ? work_s1_q.past.index : work_s1_q.access.key.index;
      ram_wdata = trained(held_q, work_s1_q.past.tag, work_s1_q.access.line);
    end else if (live_s2 && !work_s2_q.access.adjacent) begin
      ram_req  = work_s2_q.train;
      ram_we   = 1'b1;
      ram_addr = work_s2_q.past.index;
      far_slot = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_slot_control
    if (!rst_ni) begin
      ram_req_q  <= 1'b0;
      ram_we_q   <= 1'b0;
      far_slot_q <= 1'b0;
    end else begin
      ram_req_q  <= ram_req;
      ram_we_q   <= ram_we;
      far_slot_q <= far_slot;
    end
  end

  always_ff @(posedge clk_i) begin : p_slot_data
    ram_addr_q  <= ram_addr;
    ram_wdata_q <= ram_wdata;
  end

  // FAR WRITE
  // Set(P) returns one cycle before its write, so the write is formed in its slot from the
  // registered read data. When P already has M as its newest successor in the mru way the set is
  // unchanged and the slot is left idle, so only the request depends on the 46-bit compares.
  logic [CorrWays-1:0] far_match;
  logic [CorrWays-1:0] far_repeat;  // the way already has M as its newest successor
  logic far_hit;
  logic far_way;
  logic far_changed;
  set_t far_wdata;

  assign far_match = way_hits(read_data_q.way, work_s3_q.past.tag);
  assign far_hit   = |far_match;
  assign far_way   = chosen_way(read_data_q, far_match);
  assign far_wdata = trained(read_data_q, work_s3_q.past.tag, work_s3_q.access.line);

  for (genvar w = 0; w < CorrWays; w++) begin : g_far_repeat
    assign far_repeat[w] = read_data_q.way[w].succ0 == work_s3_q.access.line;
  end

  assign far_changed = !far_hit || !far_repeat[far_way] || (read_data_q.mru != far_way);

  logic table_req;
  set_t table_wdata;

  assign table_req   = ram_req_q && (!far_slot_q || far_changed);
  assign table_wdata = far_slot_q ? far_wdata : ram_wdata_q;

  apf_ram_1p #(
      .Depth(Sets),
      .Width($bits(set_t))
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (table_req),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(table_wdata),
      .rdata_o(ram_rdata)
  );

  // READ DATA
  // The read of M returns in stage 2 for an adjacent access and in stage 3 for a far one, the same
  // cycle as that access's own write. A write to M's set then replaces the read data in the held
  // set, which the next access trains from at distance 1. The write carries the whole row, both ways
  // and mru, so it can stand for the read.
  logic write_adjacent;
  logic write_far;
  logic read_q;
  logic capture;
  logic capture_write;

  assign write_adjacent = valid_s2_q && work_s2_q.access.adjacent && work_s2_q.train;
  assign write_far = valid_s3_q && !work_s3_q.access.adjacent && work_s3_q.train;
  assign capture = (valid_s2_q && work_s2_q.access.adjacent)
      || (valid_s3_q && !work_s3_q.access.adjacent);
  assign capture_write = (write_adjacent && work_s2_q.same)
      || (write_far && work_s3_q.same && far_changed);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_read_control
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_req_q && !ram_we_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_read_data
    if (read_q) read_data_q <= ram_rdata;
    if (capture) held_q <= capture_write ? table_wdata : ram_rdata;
  end

  // PREDICTION
  logic predict;
  /* verilator lint_off UNUSEDSIGNAL */
  access_t predicted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CorrWays-1:0] match;
  logic hit;
  // Way of M, way 0 first. Its valid bit and tag were matched already.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair;
  logic suppress;
  logic push;
  logic [SampleW-1:0] sample_q;

  assign predict = (live_s3 && work_s3_q.access.adjacent) || live_s4;
  assign predicted = live_s4 ? access_s4_q : work_s3_q.access;
  assign match = way_hits(read_data_q.way, predicted.key.tag);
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
  ) |-> ram_req_q && ram_we_q && (far_slot_q == write_far));

  a_no_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_adjacent && write_far));

  a_far_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_far && !far_changed |-> far_wdata == read_data_q);

  // Every row written for training keeps its tags apart and names a valid way as mru.
  a_written_tags_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_adjacent || write_far) && table_req |->
                   !(table_wdata.way[0].valid && table_wdata.way[1].valid
                     && (table_wdata.way[0].tag == table_wdata.way[1].tag)));

  a_written_mru_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_adjacent || write_far) && table_req |->
                   table_wdata.way[table_wdata.mru].valid);

  // A read row is swept or was written as above.
  a_read_tags_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   predict || write_far |->
                   !(read_data_q.way[0].valid && read_data_q.way[1].valid
                     && (read_data_q.way[0].tag == read_data_q.way[1].tag)));

  a_read_mru_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   predict || write_far |->
                   !(|{read_data_q.way[0].valid, read_data_q.way[1].valid})
                   || read_data_q.way[read_data_q.mru].valid);

  a_held_mru_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   live_s1 && work_s1_q.access.adjacent && work_s1_q.train |->
                   !(|{held_q.way[0].valid, held_q.way[1].valid})
                   || held_q.way[held_q.mru].valid);

  // The digit tree against a plain multiply
  logic [CorrProductW-1:0] product;
  key_t product_key;

  assign product = work_s0.access.line[CorrProductW-1:0] * CorrMultiplier;
  assign product_key = '{
          index: IndexW'(product[CorrProductW-1:CorrTagW]),
          tag: product[CorrTagW-1:0]
      };

  a_key_is_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_valid_i |-> work_s0.access.key == product_key);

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

  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_adjacent || write_far |-> !$isunknown(
      table_wdata
  ));

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {intake_ready_o, sweep_busy_o, table_events_o, events_o}
  ));
`endif

endmodule
