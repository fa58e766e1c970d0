// APB4 register slave holding the settings, status and counters of the prefetch engine.
module apf_regs
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the reset assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [ApbStrbW-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
    input logic [2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output settings_t settings_o,
    output cmd_t cmd_o,
    input logic [OutstandW-1:0] outstanding_i,
    input logic [NumEngines-1:0][LevelW-1:0] level_status_i,
    input logic sweep_busy_i,
    input train_events_t train_events_i,
    input burst_events_t [NumEngines-1:0] burst_events_i,
    input issue_events_t issue_events_i,
    input fb_events_t fb_events_i,
    input table_events_t [NumEngines-1:0] table_events_i,
    input epoch_stats_t epoch_stats_i
);

  // MAP
  localparam logic [ApbDataW-1:0] IdValue = 32'h4150_4601;
  localparam int unsigned NumRows = NumLevels + 1;  // static row, then levels 0..4
  localparam int unsigned NumEngineCounters = 9;
  localparam int unsigned NumGlobalCounters = 8;
  localparam int unsigned NumEpochGlobals = 3;  // EPMISS, EPPOLL, EPMESH

  typedef enum logic [5:0] {
    RegId       = 6'h00,
    RegHwcfg    = 6'h01,
    RegCtrl     = 6'h02,
    RegCmd      = 6'h03,
    RegStatus   = 6'h04,
    RegLevels   = 6'h05,
    RegIssue    = 6'h06,
    RegAge      = 6'h07,
    RegEpoch    = 6'h08,
    RegFbthr    = 6'h09,
    RegFbctl    = 6'h0A,
    RegMeshceil = 6'h0B,
    RegStride   = 6'h0C,
    RegStream   = 6'h0D
  } global_reg_e;

  typedef enum logic [2:0] {
    AreaGlobal        = 3'd0,
    AreaEngine        = 3'd1,
    AreaEngineCounter = 3'd2,
    AreaGlobalCounter = 3'd3,
    AreaEpoch         = 3'd4
  } area_e;

  typedef enum logic [1:0] {
    EpIssued  = 2'd0,
    EpUseful  = 2'd1,
    EpLate    = 2'd2,
    EpUseless = 2'd3
  } epoch_reg_e;

  typedef enum logic [1:0] {
    EpMiss = 2'd0,
    EpPoll = 2'd1,
    EpMesh = 2'd2
  } epoch_global_e;

  // RESET VALUES
  localparam level_row_t StaticReset = '{distance: 7'd16, degree: 4'd4, l2_fill: 1'b1};
  localparam level_row_t [NumRows-1:0] RowReset = '{
      '{distance: 7'd64, degree: 4'd8, l2_fill: 1'b1},
      '{distance: 7'd32, degree: 4'd6, l2_fill: 1'b1},
      '{distance: 7'd16, degree: 4'd4, l2_fill: 1'b1},
      '{distance: 7'd8, degree: 4'd2, l2_fill: 1'b1},
      '{distance: 7'd4, degree: 4'd1, l2_fill: 1'b1},
      StaticReset
  };
  // Both successors from degree 2, so level 1 of the correlation engine resets to one
  localparam level_row_t CorrLevel1Reset = '{distance: 7'd8, degree: 4'd1, l2_fill: 1'b1};
  localparam int unsigned Level0ShiftReset = 4;
  localparam logic [NumMesh-1:0][LevelW-1:0] MeshCeilingReset = '{3'd1, 3'd2, 3'd4, 3'd4};

  // FIELD CHECKS
  function automatic logic row_ok(input logic [DistW-1:0] distance, input logic [DegW-1:0] degree);
    return distance >= 1 && distance <= DistW'(MaxDistance) && degree >= 1 &&
           degree <= DegW'(MaxDegree);
  endfunction

  function automatic logic mesh_ok(input logic [ApbDataW-1:0] data);
    logic ok;
    ok = 1'b1;
    for (int m = 0; m < NumMesh; m++) begin
      if (data[4*m+:LevelW] > LevelW'(NumLevels - 1)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic [ApbDataW-1:0] word_of(input level_row_t row);
    return {15'd0, row.l2_fill, 4'd0, row.degree, 1'b0, row.distance};
  endfunction

  // STATE
  logic global_enable_q;
  logic [NumEngines-1:0] engine_enable_q;  // CTRL bits
  logic timeout_q;
  cmd_t cmd_q;
  settings_t settings_q;

  // DECODE
  area_e area;
  logic [1:0] block_engine;
  logic [1:0] counter_engine;
  logic [1:0] epoch_engine;
  logic [2:0] row_index;
  logic [3:0] counter_index;
  global_reg_e global_reg;
  epoch_reg_e epoch_reg;
  epoch_global_e epoch_global;
  logic epoch_global_area;

  assign area = area_e'(paddr_i[10:8]);
  assign block_engine = paddr_i[6:5];
  assign counter_engine = paddr_i[7:6];
  assign epoch_engine = paddr_i[5:4];
  assign row_index = paddr_i[4:2];
  assign counter_index = paddr_i[5:2];
  assign global_reg = global_reg_e'(paddr_i[7:2]);
  assign epoch_reg = epoch_reg_e'(paddr_i[3:2]);
  assign epoch_global = epoch_global_e'(paddr_i[3:2]);
  assign epoch_global_area = paddr_i[7:4] == 4'h4;

  level_row_t write_row;

  assign write_row = '{distance: pwdata_i[6:0], degree: pwdata_i[11:8], l2_fill: pwdata_i[16]};

  logic mapped;
  logic read_only;
  logic value_ok;

  always_comb begin
    mapped = 1'b0;
    if (paddr_i[1:0] == 2'b00 && !paddr_i[11]) begin
      unique case (area)
        AreaGlobal: mapped = !paddr_i[7] && paddr_i[6:2] <= 5'(RegStream);
        AreaEngine: mapped = !paddr_i[7] && row_index < 3'(NumRows);
        AreaEngineCounter: mapped = counter_index < 4'(NumEngineCounters);
        AreaGlobalCounter: mapped = paddr_i[7:2] < 6'(NumGlobalCounters);
        AreaEpoch:
        mapped = paddr_i[7:6] == 2'b00 || (epoch_global_area && paddr_i[3:2] < 2'(NumEpochGlobals));
        default: mapped = 1'b0;
      endcase
    end
  end

  always_comb begin
    read_only = 1'b1;
    value_ok  = 1'b1;
    unique case (area)
      AreaGlobal: begin
        read_only = 1'b0;
        unique case (global_reg)
          RegId, RegHwcfg, RegStatus, RegLevels: read_only = 1'b1;
          RegIssue: value_ok = pwdata_i[5:0] >= 6'd1 && pwdata_i[5:0] <= 6'(MaxInflight);
          RegAge: value_ok = pwdata_i[11:0] != '0 && pwdata_i[27:16] != '0;
          RegEpoch: value_ok = pwdata_i[16:0] >= 17'(MinEpoch) && pwdata_i[16:0] <= 17'(MaxEpoch);
          RegFbthr: value_ok = pwdata_i[15:8] <= pwdata_i[7:0];
          RegFbctl: value_ok = pwdata_i[9:0] != '0 && pwdata_i[31:16] != '0;
          RegMeshceil: value_ok = mesh_ok(pwdata_i);
          RegStride: value_ok = pwdata_i[1:0] != '0;
          RegStream:
          value_ok = pwdata_i[6:0] >= 7'd1 && pwdata_i[6:0] <= 7'(MaxDistance) && pwdata_i[9:8] != '0;
          default: value_ok = 1'b1;
        endcase
      end
      AreaEngine: begin
        read_only = 1'b0;
        value_ok  = row_ok(write_row.distance, write_row.degree);
      end
      default: read_only = 1'b1;
    endcase
  end

  // TRANSFER
  logic access;
  logic error;
  logic write;
  logic [ApbDataW-1:0] read_data;

  assign access = psel_i && penable_i && rst_ni;
  assign error = !mapped || (pwrite_i && (read_only || pstrb_i != '1 || !value_ok));
  assign write = access && pwrite_i && !error;

  // Ready follows the synchronously released reset, so that an access phase in the first
  // cycle after reset completes without a wait state.
  assign pready_o = rst_ni;
  assign pslverr_o = access && error;
  assign prdata_o = (access && !pwrite_i && !error) ? read_data : '0;

  // GLOBAL REGISTERS
  logic write_global;
  logic write_ctrl;

  assign write_global = write && area == AreaGlobal;
  assign write_ctrl   = write_global && global_reg == RegCtrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_enable_q <= 1'b1;
      engine_enable_q <= EnginesOnAtReset;
      settings_q.region_2m <= 1'b1;
    end else if (write_ctrl) begin
      global_enable_q <= pwdata_i[0];
      engine_enable_q <= pwdata_i[7:4];
      settings_q.region_2m <= pwdata_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q.cap <= OutstandW'(MaxInflight);
      settings_q.l2_fill_threshold <= ConfW'(1);
      settings_q.llc_sample <= SampleShiftW'(4);
      settings_q.age_limit <= AgeW'(32);
      settings_q.inflight_timeout <= AgeW'(256);
      settings_q.epoch_length <= EpochW'(4096);
      settings_q.accuracy_high <= FracW'(192);
      settings_q.accuracy_low <= FracW'(128);
      settings_q.lateness <= FracW'(32);
      settings_q.pollution <= FracW'(64);
      settings_q.min_samples <= MinSamplesW'(32);
      settings_q.level0_shift <= SampleShiftW'(Level0ShiftReset);
      settings_q.poll_clear_interval <= PollClearW'(1024);
      settings_q.mesh_ceiling <= MeshCeilingReset;
      settings_q.stride_conf_threshold <= ConfW'(1);
      settings_q.stream_window <= DistW'(8);
      settings_q.stream_confirmations <= ConfW'(2);
    end else if (write_global) begin
      unique case (global_reg)
        RegIssue: begin
          settings_q.cap <= pwdata_i[5:0];
          settings_q.l2_fill_threshold <= pwdata_i[9:8];
          settings_q.llc_sample <= pwdata_i[14:12];
        end
        RegAge: begin
          settings_q.age_limit <= pwdata_i[11:0];
          settings_q.inflight_timeout <= pwdata_i[27:16];
        end
        RegEpoch:  settings_q.epoch_length <= pwdata_i[16:0];
        RegFbthr: begin
          settings_q.accuracy_high <= pwdata_i[7:0];
          settings_q.accuracy_low <= pwdata_i[15:8];
          settings_q.lateness <= pwdata_i[23:16];
          settings_q.pollution <= pwdata_i[31:24];
        end
        RegFbctl: begin
          settings_q.min_samples <= pwdata_i[9:0];
          settings_q.level0_shift <= pwdata_i[14:12];
          settings_q.poll_clear_interval <= pwdata_i[31:16];
        end
        RegMeshceil: begin
          for (int m = 0; m < NumMesh; m++) settings_q.mesh_ceiling[m] <= pwdata_i[4*m+:LevelW];
        end
        RegStride: settings_q.stride_conf_threshold <= pwdata_i[1:0];
        RegStream: begin
          settings_q.stream_window <= pwdata_i[6:0];
          settings_q.stream_confirmations <= pwdata_i[9:8];
        end
        default:   ;
      endcase
    end
  end

  // ENGINE SETTINGS
  // The enable in the settings is the engine's own CTRL bit ANDed with the global enable.
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settings_q.engine[e].enable   <= EnginesOnAtReset[e];
        settings_q.engine[e].adaptive <= 1'b1;
      end else if (write_ctrl) begin
        settings_q.engine[e].enable   <= pwdata_i[4+e] && pwdata_i[0];
        settings_q.engine[e].adaptive <= pwdata_i[8+e];
      end
    end

    logic write_block;

    assign write_block = write && area == AreaEngine && block_engine == e;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settings_q.engine[e].static_row <= RowReset[0];
      end else if (write_block && row_index == '0) begin
        settings_q.engine[e].static_row <= write_row;
      end
    end

    for (genvar l = 0; l < NumLevels; l++) begin : g_level
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          settings_q.engine[e].rows[l] <= (e == EngCorr && l == 1) ? CorrLevel1Reset :
              RowReset[l+1];
        end else if (write_block && row_index == 3'(l + 1)) begin
          settings_q.engine[e].rows[l] <= write_row;
        end
      end
    end
  end

  // COMMANDS AND STICKY STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q.flush <= write_global && global_reg == RegCmd && pwdata_i[0];
      cmd_q.clear_counters <= write_global && global_reg == RegCmd && pwdata_i[1];
      cmd_q.clear_timeout <= write_global && global_reg == RegCmd && pwdata_i[2];
    end
  end

  // A timeout in the same cycle as the clear keeps the bit set, so no timeout is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= (issue_events_i.timeout != '0) || (timeout_q && !cmd_q.clear_timeout);
    end
  end

  assign cmd_o = cmd_q;

  // SETTINGS
  assign settings_o = settings_q;

  // COUNTERS
  logic [NumEngines-1:0][NumEngineCounters-1:0][CounterW-1:0] engine_count;
  logic [NumGlobalCounters-1:0][CounterW-1:0] global_count;

  apf_counters #(
      .Cfg              (Cfg),
      .NumEngineCounters(NumEngineCounters),
      .NumGlobalCounters(NumGlobalCounters)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (cmd_q.clear_counters),
      .train_events_i(train_events_i),
      .burst_events_i(burst_events_i),
      .issue_events_i(issue_events_i),
      .fb_events_i   (fb_events_i),
      .table_events_i(table_events_i),
      .engine_count_o(engine_count),
      .global_count_o(global_count)
  );

  // READ MUX
  logic [ApbDataW-1:0] levels_word;
  logic [ApbDataW-1:0] ctrl_word;

  always_comb begin
    levels_word = '0;
    for (int e = 0; e < NumEngines; e++) begin
      levels_word[4*e+:LevelW] = level_status_i[e];
    end
  end

  always_comb begin
    ctrl_word = ApbDataW'({engine_enable_q, 2'b00, settings_q.region_2m, global_enable_q});
    for (int e = 0; e < NumEngines; e++) begin
      ctrl_word[8+e] = settings_q.engine[e].adaptive;
    end
  end

  level_row_t engine_row;

  always_comb begin
    engine_row = settings_q.engine[block_engine].static_row;
    for (int l = 0; l < NumLevels; l++) begin
      if (row_index == 3'(l + 1)) engine_row = settings_q.engine[block_engine].rows[l];
    end
  end

  epoch_engine_t epoch_engine_stats;
  logic [EpochCountW-1:0] epoch_engine_word;

  assign epoch_engine_stats = epoch_stats_i.engine[epoch_engine];

  always_comb begin
    unique case (epoch_reg)
      EpIssued: epoch_engine_word = epoch_engine_stats.issued;
      EpUseful: epoch_engine_word = epoch_engine_stats.useful;
      EpLate:   epoch_engine_word = epoch_engine_stats.late;
      default:  epoch_engine_word = epoch_engine_stats.useless;
    endcase
  end

  always_comb begin
    read_data = '0;
    unique case (area)
      AreaGlobal: begin
        unique case (global_reg)
          RegId: read_data = IdValue;
          RegHwcfg: read_data = ApbDataW'({NumEngines{1'b1}});  // every engine present
          RegCtrl: read_data = ctrl_word;
          RegStatus: read_data = ApbDataW'({timeout_q, sweep_busy_i, 2'b00, outstanding_i});
          RegLevels: read_data = levels_word;
          RegIssue:
          read_data = ApbDataW'({
            settings_q.llc_sample, 2'b00, settings_q.l2_fill_threshold, 2'b00, settings_q.cap
          });
          RegAge: read_data = {4'd0, settings_q.inflight_timeout, 4'd0, settings_q.age_limit};
          RegEpoch: read_data = ApbDataW'(settings_q.epoch_length);
          RegFbthr:
          read_data = {
            settings_q.pollution,
            settings_q.lateness,
            settings_q.accuracy_low,
            settings_q.accuracy_high
          };
          RegFbctl:
          read_data = {
            settings_q.poll_clear_interval,
            1'b0,
            settings_q.level0_shift,
            2'b00,
            settings_q.min_samples
          };
          RegMeshceil: begin
            for (int m = 0; m < NumMesh; m++) begin
              read_data[4*m+:LevelW] = settings_q.mesh_ceiling[m];
            end
          end
          RegStride: read_data = ApbDataW'(settings_q.stride_conf_threshold);
          RegStream:
          read_data = ApbDataW'({settings_q.stream_confirmations, 1'b0, settings_q.stream_window});
          default: read_data = '0;  // CMD and unmapped
        endcase
      end
      AreaEngine: begin
        if (row_index < 3'(NumRows)) read_data = word_of(engine_row);
      end
      AreaEngineCounter: begin
        if (counter_index < 4'(NumEngineCounters)) begin
          read_data = engine_count[counter_engine][counter_index];
        end
      end
      AreaGlobalCounter: begin
        if (paddr_i[7:2] < 6'(NumGlobalCounters)) read_data = global_count[paddr_i[7:2]];
      end
      AreaEpoch: begin
        if (paddr_i[7:6] == 2'b00) begin
          read_data = ApbDataW'(epoch_engine_word);
        end else if (epoch_global_area) begin
          unique case (epoch_global)
            EpMiss:  read_data = ApbDataW'(epoch_stats_i.misses);
            EpPoll:  read_data = ApbDataW'(epoch_stats_i.pollution);
            EpMesh:  read_data = ApbDataW'(epoch_stats_i.mesh);
            default: read_data = '0;
          endcase
        end
      end
      default: read_data = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  a_pready_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o);

  a_slverr_access :
  assert property (@(posedge clk_i) pslverr_o |-> psel_i && penable_i && pready_o);

  a_prdata_idle :
  assert property (@(posedge clk_i) !(psel_i && penable_i) |-> prdata_o == '0);

  a_cmd_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o != '0 |=> cmd_o == '0 || $past(
      write_global && global_reg == RegCmd
  ));

  for (genvar e = 0; e < NumEngines; e++) begin : g_enable_check
    a_enable_and :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     settings_o.engine[e].enable == (engine_enable_q[e] && global_enable_q));
  end

  a_global_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   settings_o.cap >= 1 && settings_o.cap <= OutstandW'(MaxInflight) &&
                   settings_o.age_limit != '0 && settings_o.inflight_timeout != '0 &&
                   settings_o.epoch_length >= EpochW'(MinEpoch) &&
                   settings_o.epoch_length <= EpochW'(MaxEpoch) &&
                   settings_o.accuracy_low <= settings_o.accuracy_high &&
                   settings_o.min_samples != '0 && settings_o.poll_clear_interval != '0 &&
                   settings_o.stride_conf_threshold != '0);

  for (genvar m = 0; m < NumMesh; m++) begin : g_mesh_check
    a_mesh_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     settings_o.mesh_ceiling[m] <= LevelW'(NumLevels - 1));
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_row_check
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      level_row_t row;
      if (r == 0) begin : g_static
        assign row = settings_o.engine[e].static_row;
      end else begin : g_level
        assign row = settings_o.engine[e].rows[r-1];
      end

      a_row_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       row.distance >= 1 && row.distance <= DistW'(MaxDistance) &&
                       row.degree >= 1 && row.degree <= DegW'(MaxDegree) && !$isunknown(
          row
      ));
    end
  end
`endif

endmodule
