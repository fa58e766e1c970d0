`ifndef APF_MODEL_DPI_SVH
`define APF_MODEL_DPI_SVH
`define APF_MODEL_COUNTER_PRELOAD

// LIFECYCLE
import "DPI-C" function void apf_model_reset();

// PORT EVENTS OF ONE CYCLE
import "DPI-C" function int apf_model_apb_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strb
);
import "DPI-C" function int apf_model_apb_read(
  input  int unsigned addr,
  output int unsigned data
);
import "DPI-C" function void apf_model_train(
  input int lane,
  input longint unsigned pc,
  input longint unsigned addr,
  input int kind,
  input int large_page
);
import "DPI-C" function int apf_model_issue(
  input longint unsigned line,
  input int fill,
  input int source,
  input int conf
);
import "DPI-C" function void apf_model_feedback(
  input int kind,
  input longint unsigned line,
  input int source,
  input int victim_valid,
  input longint unsigned victim_line
);
import "DPI-C" function void apf_model_mesh(input int level);
import "DPI-C" function void apf_model_end_cycle();

// CHECKING
import "DPI-C" function void apf_model_set_exact(input int on);
import "DPI-C" function string apf_model_last_error();
import "DPI-C" function int apf_model_outstanding_candidates();

// QUERIES
import "DPI-C" function int apf_model_level(input int engine);
import "DPI-C" function int unsigned apf_model_counter(input int unsigned addr);
import "DPI-C" function int apf_model_counter_preload(
  input int unsigned addr,
  input int unsigned value
);

`endif
