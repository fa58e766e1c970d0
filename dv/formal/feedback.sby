[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top apf_feedback_formal apf_pkg.sv apf_pollution.sv apf_feedback.sv apf_formal_pkg.sv apf_feedback_props.sv apf_feedback_bind.sv apf_feedback_formal.sv
prep -top apf_feedback_formal

[files]
rtl/apf_pkg.sv
rtl/apf_pollution.sv
rtl/apf_feedback.sv
dv/formal/apf_formal_pkg.sv
dv/formal/apf_feedback_props.sv
dv/formal/apf_feedback_bind.sv
dv/formal/apf_feedback_formal.sv
