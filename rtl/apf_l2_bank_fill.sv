// Fill buffer of an L2 bank, holding read data until its fill issues and finishes.
module apf_l2_bank_fill
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned Entries = Cfg.FillEntries,
    localparam int unsigned IndexW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned MshrW = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // READ DATA
    input  logic             data_valid_i,
    input  logic [MshrW-1:0] data_mshr_i,
    input  logic [DataW-1:0] data_i,
    input  logic             data_error_i,
    output logic             data_ready_o,

    // ENTRIES
    output logic [Entries-1:0][MshrW-1:0] entry_mshr_o,
    input  logic [Entries-1:0]            set_busy_i,    // an install of the entry's set in R or C
    input  logic                          wb_room_i,     // a write-back entry and a data slot free

    // ISSUE
    output logic              issue_valid_o,
    output logic [IndexW-1:0] issue_index_o,
    output logic [ MshrW-1:0] issue_mshr_o,
    output logic [ DataW-1:0] issue_data_o,
    output logic              issue_error_o,
    input  logic              issue_i,

    // FINISH
    input logic              finish_i,
    input logic [IndexW-1:0] finish_index_i,
    input logic              finish_wait_i,   // waits for a write-back entry, else leaves

    // STATUS
    output logic empty_o
);

  // STATE
  logic [Entries-1:0]              valid_q;
  logic [Entries-1:0]              busy_q;  // in the pipeline
  logic [Entries-1:0]              wait_q;  // for a write-back entry and a data slot
  logic [Entries-1:0]              error_q;
  logic [Entries-1:0][  MshrW-1:0] mshr_q;
  logic [Entries-1:0][  DataW-1:0] data_q;
  logic [Entries-1:0][Entries-1:0] older_q;  // row i: the entries older than i

  // FREE ENTRY
  logic                            any_free;
  logic [ IndexW-1:0]              free_index;

  always_comb begin
    any_free   = 1'b0;
    free_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        any_free   = 1'b1;
        free_index = IndexW'(i);
      end
    end
  end

  assign data_ready_o = any_free;

  logic write;
  assign write = data_valid_i && any_free;

  // OLDEST ELIGIBLE
  // An error fill installs nothing, so it is not held back by an install of its set.
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] oldest;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      eligible[i] = valid_q[i] && !busy_q[i] && (!wait_q[i] || wb_room_i) &&
                    (error_q[i] || !set_busy_i[i]);
    end
    for (int i = 0; i < Entries; i++) begin
      oldest[i] = eligible[i] && !(|(older_q[i] & eligible));
    end
  end

  always_comb begin
    issue_index_o = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        issue_index_o = IndexW'(i);
      end
    end
  end

  assign issue_valid_o = |eligible;
  assign issue_mshr_o  = mshr_q[issue_index_o];
  assign issue_data_o  = data_q[issue_index_o];
  assign issue_error_o = error_q[issue_index_o];
  assign entry_mshr_o  = mshr_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
      wait_q  <= '0;
      error_q <= '0;
      mshr_q  <= '0;
      older_q <= '0;
    end else begin
      if (finish_i) begin
        busy_q[finish_index_i] <= 1'b0;
        wait_q[finish_index_i] <= finish_wait_i;
        if (!finish_wait_i) begin
          valid_q[finish_index_i] <= 1'b0;
          for (int i = 0; i < Entries; i++) begin
            older_q[i][finish_index_i] <= 1'b0;
          end
        end
      end
      if (issue_i) begin
        busy_q[issue_index_o] <= 1'b1;
      end
      if (write) begin
        valid_q[free_index] <= 1'b1;
        busy_q[free_index] <= 1'b0;
        wait_q[free_index] <= 1'b0;
        error_q[free_index] <= data_error_i;
        mshr_q[free_index] <= data_mshr_i;
        older_q[free_index] <= valid_q & ~({{(Entries - 1) {1'b0}}, finish_i && !finish_wait_i}
                                           << finish_index_i);
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (write) begin
      data_q[free_index] <= data_i;
    end
  end

  assign empty_o = !(|valid_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> issue_valid_o);

  a_finish_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_i |-> valid_q[finish_index_i] && busy_q[finish_index_i]);

  a_ready_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_ready_o == !(&valid_q));
`endif

endmodule
