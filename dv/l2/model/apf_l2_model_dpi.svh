`ifndef APF_L2_MODEL_DPI_SVH
`define APF_L2_MODEL_DPI_SVH

// LIFECYCLE
import "DPI-C" function void apf_l2_model_reset(input longint unsigned seed);
import "DPI-C" function void apf_l2_model_l2_reset();
import "DPI-C" function void apf_l2_model_initial_line(
  input  longint unsigned line,
  output bit [511:0]      data
);
import "DPI-C" function int apf_l2_model_end_cycle();

// HANDSHAKES
import "DPI-C" function int apf_l2_model_request(
  input int              port,
  input int              op,
  input int unsigned     id,
  input longint unsigned addr,
  input longint unsigned pc,
  input int              large_page,
  input bit [511:0]      data
);
import "DPI-C" function int apf_l2_model_response(
  input int          port,
  input int          op,
  input int unsigned id,
  input bit [511:0]  data,
  input int          error
);
import "DPI-C" function int apf_l2_model_prefetch(
  input longint unsigned line,
  input int              fill,
  input int              source,
  input int              conf
);
import "DPI-C" function int apf_l2_model_memory_read(
  input longint unsigned line,
  input int unsigned     id,
  input int              kind
);
import "DPI-C" function int apf_l2_model_memory_write(
  input longint unsigned line,
  input int unsigned     id,
  input bit [511:0]      data
);
import "DPI-C" function int apf_l2_model_read_data(
  input int unsigned id,
  input bit [511:0]  data,
  input int          error
);
import "DPI-C" function int apf_l2_model_write_ack(input int unsigned id);
import "DPI-C" function int apf_l2_model_train(
  input int              lane,
  input longint unsigned pc,
  input longint unsigned addr,
  input int              kind,
  input int              large_page
);
import "DPI-C" function int apf_l2_model_feedback(
  input int              kind,
  input longint unsigned line,
  input int              source,
  input int              victim_valid,
  input longint unsigned victim_line
);
import "DPI-C" function int apf_l2_model_apb_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strb,
  input int          slverr
);
import "DPI-C" function int apf_l2_model_apb_read(
  input int unsigned addr,
  input int unsigned data,
  input int          slverr
);

// LEVELS OF THE CYCLE
import "DPI-C" function int apf_l2_model_prefetch_ready(input int ready);
import "DPI-C" function void apf_l2_model_engine_reset();

// CHECKING
import "DPI-C" function int apf_l2_model_final_check();
import "DPI-C" function string apf_l2_model_last_error();
import "DPI-C" function int apf_l2_model_errors();

`endif
