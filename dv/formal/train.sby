[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top apf_train_formal apf_pkg.sv apf_fifo.sv apf_train.sv apf_formal_pkg.sv apf_train_props.sv apf_train_bind.sv apf_train_formal.sv
prep -top apf_train_formal

[files]
rtl/apf_pkg.sv
rtl/apf_fifo.sv
rtl/apf_train.sv
dv/formal/apf_formal_pkg.sv
dv/formal/apf_train_props.sv
dv/formal/apf_train_bind.sv
dv/formal/apf_train_formal.sv
