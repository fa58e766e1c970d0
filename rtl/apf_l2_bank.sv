// One bank of the L2: the six-stage pipeline, its arrays, queues and outcome decision.
module apf_l2_bank
  import apf_pkg::AgeW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter int unsigned Bank = 0,
    parameter type ReqT = l2_req_t,
    parameter type RspT = l2_rsp_t,
    parameter type PrefetchT = l2_prefetch_t,
    parameter type ObsT = l2_obs_t,
    parameter type EventT = l2_event_t,
    parameter type MemReadReqT = mem_read_req_t,
    parameter type MemWriteReqT = mem_write_req_t,
    parameter type MemReadDataT = mem_read_data_t,
    parameter type MemWriteAckT = mem_write_ack_t,
    localparam int unsigned EventCountW = $clog2(Cfg.EventEntries + 1),
    localparam int unsigned RemovedW = $clog2(Cfg.PrefetchEntries + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic pf_rst_ni,

    // SETTINGS
    input logic [PrefetchLimitW-1:0] prefetch_limit_i,
    input logic [          AgeW-1:0] prefetch_age_i,    // ticks
    input logic                      tick_i,            // one cycle in 16

    // FLUSH
    input  logic flush_i,      // busy, queued prefetches leave as drops
    input  logic walk_i,       // walk every set and way
    output logic walk_done_o,  // held until walk_i falls
    output logic idle_o,       // nothing queued, in the pipeline, retrying, filling or missing
    output logic wb_idle_o,    // every write-back entry has its ack

    // STATUS
    output logic sweep_busy_o,
    output logic drain_o,         // a fill done owed from before an engine reset
    output logic prefetch_held_o, // a prefetch whose fill done is not yet in the event FIFO

    // REQUESTS
    // Heads of the input queues, valid only when for this bank. Pop takes the head.
    input  logic [NumPorts-1:0] req_valid_i,
    input  ReqT  [NumPorts-1:0] req_i,
    output logic [NumPorts-1:0] req_pop_o,

    // PREFETCHES
    input  logic     prefetch_valid_i,  // taken at the port for this bank
    input  PrefetchT prefetch_i,
    output logic     prefetch_space_o,  // a free prefetch queue entry

    // RESPONSES
    output logic             rsp_valid_o,
    output logic [PortW-1:0] rsp_port_o,
    output RspT              rsp_o,
    input  logic             rsp_ready_i,

    // OBSERVATIONS
    output logic obs_valid_o,
    output ObsT  obs_o,

    // EVENTS
    // Fill done at index 0 ahead of evicted unused at index 1
    output logic  [MaxEventsPerOp-1:0] event_valid_o,
    output EventT [MaxEventsPerOp-1:0] event_o,
    output logic  [   EventCountW-1:0] event_reserved_o,  // held by the pipeline
    input  logic  [   EventCountW-1:0] event_open_i,      // neither full nor reserved

    // MEMORY
    output logic        mem_read_valid_o,
    output MemReadReqT  mem_read_o,
    input  logic        mem_read_ready_i,
    output logic        mem_write_valid_o,
    output MemWriteReqT mem_write_o,
    input  logic        mem_write_ready_i,
    input  logic        mem_data_valid_i,   // ID of this bank
    input  MemReadDataT mem_data_i,
    output logic        mem_data_ready_o,   // a free fill buffer entry
    input  logic        mem_ack_valid_i,    // ID of this bank
    input  MemWriteAckT mem_ack_i,

    // COUNTERS
    output l2_bank_count_t                count_o,
    output logic           [RemovedW-1:0] prefetch_removed_o  // by an engine reset
);

  // OUTPUTS
  assign walk_done_o = 1'b0;
  assign idle_o = 1'b1;
  assign wb_idle_o = 1'b1;
  assign sweep_busy_o = 1'b0;
  assign drain_o = 1'b0;
  assign prefetch_held_o = 1'b0;
  assign req_pop_o = '0;
  assign prefetch_space_o = 1'b0;
  assign rsp_valid_o = 1'b0;
  assign rsp_port_o = '0;
  assign rsp_o = '0;
  assign obs_valid_o = 1'b0;
  assign obs_o = '0;
  assign event_valid_o = '0;
  assign event_o = '0;
  assign event_reserved_o = '0;
  assign mem_read_valid_o = 1'b0;
  assign mem_read_o = '0;
  assign mem_write_valid_o = 1'b0;
  assign mem_write_o = '0;
  assign mem_data_ready_o = 1'b0;
  assign count_o = '0;
  assign prefetch_removed_o = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, pf_rst_ni, prefetch_limit_i, prefetch_age_i, tick_i,
                           flush_i, walk_i, req_valid_i, req_i, prefetch_valid_i, prefetch_i,
                           rsp_ready_i, event_open_i, mem_read_ready_i, mem_write_ready_i,
                           mem_data_valid_i, mem_data_i, mem_ack_valid_i, mem_ack_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
