`verilator_config
// Count the design only, the testbench and bind monitors are not measured
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
