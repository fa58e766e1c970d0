[tasks]
duplicate
tokens
progress
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 16
duplicate: depth 6
tokens: depth 6
progress: depth 6

[engines]
smtbmc bitwuzla

[script]
tokens: read_slang -DAPF_UNIQUE_FLIGHT -DFORMAL -DSYNTHESIS --top apf_issue_formal apf_pkg.sv apf_fifo.sv apf_pending.sv apf_inflight.sv apf_issue.sv apf_formal_pkg.sv apf_issue_props.sv apf_pending_props.sv apf_issue_bind.sv apf_issue_formal.sv
~tokens: read_slang -DFORMAL -DSYNTHESIS --top apf_issue_formal apf_pkg.sv apf_fifo.sv apf_pending.sv apf_inflight.sv apf_issue.sv apf_formal_pkg.sv apf_issue_props.sv apf_pending_props.sv apf_issue_bind.sv apf_issue_formal.sv
prep -top apf_issue_formal
flatten
duplicate: chformal -remove c:*f_token_helper* c:*f_residence* c:*f_age_helper* c:*f_load_below_cap* c:*f_outstanding_bound* c:*f_tokens_conserved* c:*f_output_*
tokens: chformal -remove c:*f_residence* c:*f_age_helper* c:*f_no_duplicate* c:*f_out_of_region*
progress: chformal -remove c:*u_issue_props.*

[files]
rtl/apf_pkg.sv
rtl/apf_fifo.sv
rtl/apf_pending.sv
rtl/apf_inflight.sv
rtl/apf_issue.sv
dv/formal/apf_formal_pkg.sv
dv/formal/apf_issue_props.sv
dv/formal/apf_pending_props.sv
dv/formal/apf_issue_bind.sv
dv/formal/apf_issue_formal.sv
