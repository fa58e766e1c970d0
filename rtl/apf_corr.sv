// Temporal correlation engine with a direct-mapped successor table in one-port SRAM.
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
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned History = Cfg.CorrHistory;
  localparam int unsigned SlotW = $clog2(History);
  localparam int unsigned FillW = $clog2(History + 1);
  localparam int unsigned FillCompareW = (FillW > DistW) ? FillW : DistW;
  localparam int unsigned SampleW = (1 << SampleShiftW) - 1;
  localparam int unsigned TagLow = 12;

  if (Entries < 2 || Entries > 4096 || (Entries & (Entries - 1)) != 0) begin : g_bad_entries
    $error("apf_corr needs a power-of-two CorrEntries from 2 to 4096");
  end
  if (History < 2 || (History & (History - 1)) != 0) begin : g_bad_history
    $error("apf_corr needs a power-of-two CorrHistory of at least 2");
  end

  // TYPES
  typedef struct packed {
    logic                valid;
    logic [CorrTagW-1:0] tag;
    logic [LineW-1:0]    succ0;        // most recent successor
    logic                succ1_valid;
    logic [LineW-1:0]    succ1;        // previous different successor
  } entry_t;

  typedef struct packed {
    logic [IndexW-1:0]   index;
    logic [CorrTagW-1:0] tag;
  } key_t;

  typedef struct packed {
    logic [LineW-1:0]        line;
    key_t                    key;
    logic                    adjacent;      // distance 1, trained from the held entry
    logic                    pair;          // degree 2 or more
    fill_e                   fill;
    logic                    sampled;       // adaptive at level 0
    logic [SampleShiftW-1:0] level0_shift;
  } access_t;

  typedef struct packed {
    access_t access;
    logic    train;  // the history held at least distance lines
    key_t    past;   // key of P
    logic    same;   // P and M share an index
  } work_t;

  // FUNCTIONS
  function automatic key_t key_of(input logic [LineW-1:0] line);
    return '{index: IndexW'(corr_hash(line)), tag: line[TagLow+CorrTagW-1:TagLow]};
  endfunction

  function automatic entry_t trained(input entry_t stored, input logic [CorrTagW-1:0] tag,
                                     input logic [LineW-1:0] line);
    entry_t result;
    result = stored;
    if (stored.valid && (stored.tag == tag)) begin
      if (stored.succ0 != line) begin
        result.succ1 = stored.succ0;
        result.succ1_valid = 1'b1;
        result.succ0 = line;
      end
    end else begin
      result = '{valid: 1'b1, tag: tag, succ0: line, succ1_valid: 1'b0, succ1: '0};
    end
    return result;
  endfunction


  // TABLE SWEEP
  // A flush restarts the sweep at entry 0 in the flush cycle and ends every access in the pipeline,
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
      if (sweep_index_q == IndexW'(Entries - 1)) sweep_q <= 1'b0;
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

  // P is looked up at exit, so its index can go into the port register for the first slot.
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
  // because each drives every tile of the table, so a slot is chosen in the cycle before it. A
  // flush cannot stop the slot already chosen, which is harmless as the sweep writes every entry
  // after it.
  logic ram_req_q;
  logic ram_we_q;
  logic [IndexW-1:0] ram_addr_q;
  entry_t ram_wdata_q;
  logic far_slot_q;  // the slot is a far write, whose data is formed in the slot
  logic ram_req;
  logic ram_we;
  logic [IndexW-1:0] ram_addr;
  entry_t ram_wdata;
  logic far_slot;
  entry_t ram_rdata;
  entry_t read_data_q;  // raw read data, for the prediction and the far write
  entry_t held_q;  // entry of the last line in the history, with that access's write applied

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
  // Entry(P) returns one cycle before its write, so the write is formed in its slot from the
  // registered read data. When P already has M as its newest successor the entry is unchanged
  // and the slot is left idle, so only the request depends on the 46-bit compare.
  logic   far_hit;
  logic   far_changed;
  entry_t far_wdata;

  assign far_hit = read_data_q.valid && (read_data_q.tag == work_s3_q.past.tag);
  assign far_changed = !far_hit || (read_data_q.succ0 != work_s3_q.access.line);

  always_comb begin : p_far_write
    far_wdata.valid = 1'b1;
    far_wdata.tag = work_s3_q.past.tag;
    far_wdata.succ0 = work_s3_q.access.line;
    far_wdata.succ1_valid = far_hit;
    far_wdata.succ1 = read_data_q.succ0;
  end

  logic   table_req;
  entry_t table_wdata;

  assign table_req   = ram_req_q && (!far_slot_q || far_changed);
  assign table_wdata = far_slot_q ? far_wdata : ram_wdata_q;

  apf_ram_1p #(
      .Depth(Entries),
      .Width($bits(entry_t))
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
  // cycle as that access's own write. A write to M's index then replaces the read data in the held
  // entry, which the next access trains from at distance 1.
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
  logic hit;
  logic pair;
  logic suppress;
  logic push;
  logic [SampleW-1:0] sample_q;

  assign predict = (live_s3 && work_s3_q.access.adjacent) || live_s4;
  assign predicted = live_s4 ? access_s4_q : work_s3_q.access;
  assign hit = read_data_q.valid && (read_data_q.tag == predicted.key.tag);
  assign pair = predicted.pair && read_data_q.succ1_valid
      && (read_data_q.succ1 != read_data_q.succ0);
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
      .first_i     (read_data_q.succ0),
      .second_i    (read_data_q.succ1),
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

  // A new entry keeps the old succ0 in succ1, which is harmless behind a clear valid bit.
  entry_t far_reference;

  assign far_reference = trained(read_data_q, work_s3_q.past.tag, work_s3_q.access.line);

  a_far_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_far && !far_changed |-> far_reference == read_data_q);

  a_far_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_far && far_changed |->
                   far_reference.valid && far_wdata.valid
                   && (far_reference.tag == far_wdata.tag)
                   && (far_reference.succ0 == far_wdata.succ0)
                   && (far_reference.succ1_valid == far_wdata.succ1_valid)
                   && (!far_wdata.succ1_valid || (far_reference.succ1 == far_wdata.succ1)));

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
                   predict && hit && read_data_q.succ1_valid |->
                   read_data_q.succ1 != read_data_q.succ0);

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
