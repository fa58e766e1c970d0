// Retry queue of one L2 bank, each entry waiting on its recorded blocker.
module apf_l2_retry
  import apf_pkg::LineW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type ReqT = l2_req_t,
    localparam int unsigned Entries = Cfg.RetryWaiting + PipeStages,
    localparam int unsigned RetryW = $clog2(Entries),
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned MshrW = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1,
    localparam int unsigned WbW = (Cfg.WbEntries > 1) ? $clog2(Cfg.WbEntries) : 1,
    localparam int unsigned BlockerW = (MshrW > WbW) ? ((MshrW > RetryW) ? MshrW : RetryW) :
                                       ((WbW > RetryW) ? WbW : RetryW)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // RESERVE
    // An op from a port reserves an entry at A and holds it to the end of its F.
    input  logic reserve_i,
    output logic room_o,     // an entry neither valid nor reserved

    // ISSUE
    // Oldest eligible entry. An install is passed over while an install of its set is in R or C.
    input  logic [       1:0]           busy_set_valid_i,
    input  logic [       1:0][SetW-1:0] busy_set_i,
    output logic                        issue_valid_o,
    output logic [RetryW-1:0]           issue_index_o,
    output op_e                         issue_op_o,        // read, write-back or install
    output logic [ PortW-1:0]           issue_port_o,
    output ReqT                         issue_req_o,
    input  logic                        issue_i,           // marked in the pipeline at A

    // COMPARE
    // Line of the op in C. The result covers the writes of the ops in D, E and F, the one in D in
    // the same cycle.
    input  logic [ LineW-1:0] compare_line_i,
    output logic              compare_match_o,         // waiting or in the pipeline
    output logic              compare_install_o,       // a write-back install in the pipeline
    output logic [RetryW-1:0] compare_install_index_o,

    // UPDATE
    // Decided by the op in D, made at the end of its F with the request carried to F
    input logic                         update_valid_i,
    input retry_update_e                update_op_i,
    input logic          [  RetryW-1:0] update_index_i,          // own entry of a queue op
    input logic          [   LineW-1:0] update_line_i,
    input blocker_e                     update_blocker_i,
    input logic          [BlockerW-1:0] update_blocker_index_i,
    input op_e                          write_op_i,              // in F
    input logic          [   PortW-1:0] write_port_i,            // in F
    input ReqT                          write_req_i,             // in F

    // BLOCKERS
    input logic [    Cfg.Mshrs-1:0]            mshr_valid_i,
    input logic [    Cfg.Mshrs-1:0][LineW-1:0] mshr_line_i,
    input logic                                mshr_any_free_i,
    input logic [Cfg.WbEntries-1:0]            wb_valid_i,
    input logic [Cfg.WbEntries-1:0][LineW-1:0] wb_line_i,
    input logic                                wb_room_i,        // an entry and a data slot

    // STATUS
    output logic empty_o
);

  // OUTPUTS
  assign room_o = 1'b0;
  assign issue_valid_o = 1'b0;
  assign issue_index_o = '0;
  assign issue_op_o = OpRead;
  assign issue_port_o = '0;
  assign issue_req_o = '0;
  assign compare_match_o = 1'b0;
  assign compare_install_o = 1'b0;
  assign compare_install_index_o = '0;
  assign empty_o = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, reserve_i, busy_set_valid_i, busy_set_i, issue_i,
                           compare_line_i, update_valid_i, update_op_i, update_index_i,
                           update_line_i, update_blocker_i, update_blocker_index_i, write_op_i,
                           write_port_i, write_req_i, mshr_valid_i, mshr_line_i, mshr_any_free_i,
                           wb_valid_i, wb_line_i, wb_room_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
