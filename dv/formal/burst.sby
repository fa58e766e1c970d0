[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top apf_burst_formal apf_pkg.sv apf_burst.sv apf_spatial_burst.sv apf_formal_pkg.sv apf_burst_props.sv apf_spatial_burst_props.sv apf_burst_bind.sv apf_burst_formal.sv
prep -top apf_burst_formal

[files]
rtl/apf_pkg.sv
rtl/apf_burst.sv
rtl/apf_spatial_burst.sv
dv/formal/apf_formal_pkg.sv
dv/formal/apf_burst_props.sv
dv/formal/apf_spatial_burst_props.sv
dv/formal/apf_burst_bind.sv
dv/formal/apf_burst_formal.sv
