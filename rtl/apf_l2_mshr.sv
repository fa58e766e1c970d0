// MSHR file of one L2 bank, with read targets, fill-done debts and the prefetch limit.
module apf_l2_mshr
  import apf_pkg::LineW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned MshrW = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // SETTINGS
    input logic [PrefetchLimitW-1:0] prefetch_limit_i,
    input logic                      discard_i,         // engine in reset, every debt is discarded

    // COMPARE
    // Line of the op in C. The result covers the updates of the ops in D, E and F, the one in D
    // in the same cycle.
    input  logic [  LineW-1:0] compare_line_i,
    output logic               compare_match_o,
    output logic [  MshrW-1:0] compare_index_o,
    output logic               compare_filling_o,
    output logic               compare_full_o,      // holds Targets targets
    output logic               compare_prefetch_o,
    output logic [SourceW-1:0] compare_source_o,

    // DECIDE
    // Both count the allocations and late merges of the ops in E and F.
    output logic             free_valid_o,
    output logic [MshrW-1:0] free_index_o,
    output logic             prefetch_room_o, // prefetch MSHRs below the limit

    // UPDATE
    // Decided by the op in D, made at the end of its F
    input logic                       update_valid_i,
    input mshr_update_e               update_op_i,
    input logic         [  MshrW-1:0] update_index_i,
    input logic         [  LineW-1:0] update_line_i,
    input l2_target_t                 update_target_i,
    input logic         [SourceW-1:0] update_source_i,

    // FILL
    // A fill marks its MSHR at the end of its A and reads the entry in its F.
    input  logic                         fill_mark_i,
    input  logic       [      MshrW-1:0] fill_mark_index_i,
    input  logic       [      MshrW-1:0] finish_index_i,
    output l2_target_t [Cfg.Targets-1:0] finish_targets_o,
    output logic       [Cfg.Targets-1:0] finish_target_valid_o,
    output logic                         finish_prefetch_o,      // installs the line marked
    output logic                         finish_debt_o,          // owes a fill done to send
    output logic                         finish_discarded_o,     // owes a discarded fill done
    output logic       [    SourceW-1:0] finish_source_o,

    // ENTRIES
    output logic [Cfg.Mshrs-1:0]            valid_o,
    output logic [Cfg.Mshrs-1:0][LineW-1:0] line_o,

    // MEMORY READ
    output logic                  read_valid_o,
    output logic      [LineW-1:0] read_line_o,
    output logic      [MshrW-1:0] read_index_o,
    output mem_kind_e             read_kind_o,   // the kind when the request is taken
    input  logic                  read_ready_i,

    // STATUS
    output logic any_free_o,
    output logic debt_o,  // some MSHR owes a fill done
    output logic discarded_o  // some MSHR owes a discarded fill done
);

  // OUTPUTS
  assign compare_match_o = 1'b0;
  assign compare_index_o = '0;
  assign compare_filling_o = 1'b0;
  assign compare_full_o = 1'b0;
  assign compare_prefetch_o = 1'b0;
  assign compare_source_o = '0;
  assign free_valid_o = 1'b0;
  assign free_index_o = '0;
  assign prefetch_room_o = 1'b0;
  assign finish_targets_o = '0;
  assign finish_target_valid_o = '0;
  assign finish_prefetch_o = 1'b0;
  assign finish_debt_o = 1'b0;
  assign finish_discarded_o = 1'b0;
  assign finish_source_o = '0;
  assign valid_o = '0;
  assign line_o = '0;
  assign read_valid_o = 1'b0;
  assign read_line_o = '0;
  assign read_index_o = '0;
  assign read_kind_o = MemDemand;
  assign any_free_o = 1'b0;
  assign debt_o = 1'b0;
  assign discarded_o = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, prefetch_limit_i, discard_i, compare_line_i,
                           update_valid_i, update_op_i, update_index_i, update_line_i,
                           update_target_i, update_source_i, fill_mark_i, fill_mark_index_i,
                           finish_index_i, read_ready_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
