dv/formal/apf_issue_props.sv
dv/formal/apf_pending_props.sv
dv/formal/apf_feedback_props.sv
dv/formal/apf_train_props.sv
dv/formal/apf_burst_props.sv
dv/formal/apf_spatial_burst_props.sv
dv/formal/apf_issue_bind.sv
dv/formal/apf_feedback_bind.sv
dv/formal/apf_train_bind.sv
dv/formal/apf_burst_bind.sv
