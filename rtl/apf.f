rtl/apf_pkg.sv
rtl/apf_fifo.sv
rtl/apf_ram_1p.sv
rtl/apf_burst.sv
rtl/apf_train.sv
rtl/apf_stride_plan.sv
rtl/apf_stride.sv
rtl/apf_stream.sv
rtl/apf_spatial_burst.sv
rtl/apf_spatial.sv
rtl/apf_corr_burst.sv
rtl/apf_corr.sv
rtl/apf_pending.sv
rtl/apf_inflight.sv
rtl/apf_issue.sv
rtl/apf_pollution.sv
rtl/apf_feedback.sv
rtl/apf_counters.sv
rtl/apf_regs.sv
rtl/apf_top.sv
