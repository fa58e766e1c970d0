// Write-back entries and data slots of one L2 bank, held from a dirty eviction to the write ack.
module apf_l2_wb
  import apf_pkg::LineW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned WbW = (Cfg.WbEntries > 1) ? $clog2(Cfg.WbEntries) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // COMPARE
    // Line of the op in C. The result covers the allocations of the ops in D, E and F, the one
    // in D in the same cycle.
    input  logic [LineW-1:0] compare_line_i,
    output logic             compare_match_o,
    output logic [  WbW-1:0] compare_index_o,

    // DECIDE
    // An entry and a data slot free, counting those that the ops in E and F take
    output logic           free_valid_o,
    output logic [WbW-1:0] free_index_o,

    // ALLOCATE
    // Decided by the op in D, made at the end of its F with the victim data that D read
    input logic             alloc_i,
    input logic [  WbW-1:0] alloc_index_i,
    input logic [LineW-1:0] alloc_line_i,
    input logic [DataW-1:0] alloc_data_i,   // in F

    // ENTRIES
    output logic [Cfg.WbEntries-1:0]            valid_o,
    output logic [Cfg.WbEntries-1:0][LineW-1:0] line_o,

    // MEMORY WRITE
    output logic             write_valid_o,
    output logic [LineW-1:0] write_line_o,
    output logic [  WbW-1:0] write_index_o,
    output logic [DataW-1:0] write_data_o,
    input  logic             write_ready_i,

    // WRITE ACK
    input logic           ack_valid_i,
    input logic [WbW-1:0] ack_index_i,

    // STATUS
    output logic room_o,  // an entry and a data slot are free
    output logic empty_o
);

  // OUTPUTS
  assign compare_match_o = 1'b0;
  assign compare_index_o = '0;
  assign free_valid_o = 1'b0;
  assign free_index_o = '0;
  assign valid_o = '0;
  assign line_o = '0;
  assign write_valid_o = 1'b0;
  assign write_line_o = '0;
  assign write_index_o = '0;
  assign write_data_o = '0;
  assign room_o = 1'b0;
  assign empty_o = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, compare_line_i, alloc_i, alloc_index_i, alloc_line_i,
                           alloc_data_i, write_ready_i, ack_valid_i, ack_index_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
