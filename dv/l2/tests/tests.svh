`include "l2_smoke.svh"
`include "l2_registers.svh"
`include "l2_same_line_reads.svh"
`include "l2_wb_hit_then_fill.svh"
`include "l2_read_meets_fill.svh"
`include "l2_flush_waiting_wb.svh"
`include "l2_late_merge_cap1.svh"
`include "l2_demand_fill_error.svh"
`include "l2_random.svh"
`include "l2_reset_mid_traffic.svh"
`include "l2_engine_reset_drain.svh"
`include "l2_flush_mid_traffic.svh"
`include "l2_first_cycle.svh"
`include "l2_figures.svh"
`include "l2_fill_targets_stalled.svh"
`include "l2_event_rate.svh"
`include "l2_dirty_sweep.svh"
`include "l2_install_slot.svh"
`include "l2_strides_banks.svh"
`include "l2_prefetch_marks.svh"
`include "l2_prefetch_age.svh"

task automatic run_test(input string name);
  case (name)
    "l2_smoke": test_l2_smoke();
    "l2_registers": test_l2_registers();
    "l2_same_line_reads": test_l2_same_line_reads();
    "l2_wb_hit_then_fill": test_l2_wb_hit_then_fill();
    "l2_read_meets_fill": test_l2_read_meets_fill();
    "l2_flush_waiting_wb": test_l2_flush_waiting_wb();
    "l2_late_merge_cap1": test_l2_late_merge_cap1();
    "l2_demand_fill_error": test_l2_demand_fill_error();
    "l2_reset_mid_traffic": test_l2_reset_mid_traffic();
    "l2_engine_reset_drain": test_l2_engine_reset_drain();
    "l2_retry_throughput": test_l2_retry_throughput();
    "l2_fill_targets_stalled": test_l2_fill_targets_stalled();
    "l2_event_rate": test_l2_event_rate();
    "l2_dirty_sweep": test_l2_dirty_sweep();
    "l2_install_slot": test_l2_install_slot();
    "l2_strides_banks": test_l2_strides_banks();
    "l2_wb_miss_evicts_prefetch": test_l2_wb_miss_evicts_prefetch();
    "l2_wb_hit_prefetched": test_l2_wb_hit_prefetched();
    "l2_flush_mid_traffic": test_l2_flush_mid_traffic();
    "l2_first_cycle": test_l2_first_cycle();
    "l2_hit_latency": test_l2_hit_latency();
    "l2_two_hits": test_l2_two_hits();
    "l2_misses_in_flight": test_l2_misses_in_flight();
    "l2_prefetch_age": test_l2_prefetch_age();
    "l2_random": test_l2_random();
    "l2_random_conflict": test_l2_random_conflict();
    "l2_random_errors": test_l2_random_errors();
    "l2_random_stall": test_l2_random_stall();
    default: test_fail($sformatf("no test named %s", name));
  endcase
endtask
