// Prefetch queue of one L2 bank, with the age limit and the engine-reset drain.
module apf_l2_pfq
  import apf_pkg::AgeW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type PrefetchT = l2_prefetch_t,
    localparam int unsigned CountW = $clog2(Cfg.PrefetchEntries + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // SETTINGS
    input logic            tick_i,       // one cycle in 16
    input logic [AgeW-1:0] age_limit_i,  // ticks
    input logic            flush_i,      // busy, every head leaves as a drop
    input logic            discard_i,    // engine in reset, every entry is removed

    // PUSH
    input  logic     push_i,
    input  PrefetchT push_prefetch_i,
    output logic     space_o,          // a free entry

    // HEAD
    output logic     head_valid_o,
    output PrefetchT head_o,
    output logic     head_aged_o,   // at the age limit, or any age during a flush
    input  logic     pop_i,

    // STATUS
    output logic [CountW-1:0] removed_o,  // entries removed by an engine reset this cycle
    output logic              empty_o
);

  // OUTPUTS
  assign space_o = 1'b0;
  assign head_valid_o = 1'b0;
  assign head_o = '0;
  assign head_aged_o = 1'b0;
  assign removed_o = '0;
  assign empty_o = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, tick_i, age_limit_i, flush_i, discard_i, push_i,
                           push_prefetch_i, pop_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
