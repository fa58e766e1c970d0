// Round-robin arbiter of valid/ready inputs onto one registered valid/ready output.
module apf_l2_rr_arbiter #(
    parameter type T = logic,
    parameter int unsigned NumInputs = 4
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // INPUTS
    input  logic [NumInputs-1:0] valid_i,
    input  T     [NumInputs-1:0] data_i,
    output logic [NumInputs-1:0] ready_o,

    // OUTPUT
    output logic valid_o,
    output T     data_o,
    input  logic ready_i
);

  localparam int unsigned IndexW = (NumInputs > 1) ? $clog2(NumInputs) : 1;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(NumInputs - 1);

  // PICK
  // The input after the last one taken has the highest priority.
  logic [IndexW-1:0] last_q;
  logic [IndexW-1:0] pick;
  logic any;

  always_comb begin
    logic [IndexW-1:0] candidate;
    pick = last_q;
    any = 1'b0;
    candidate = last_q;
    for (int step = 0; step < NumInputs; step++) begin
      candidate = (candidate == LastIndex) ? '0 : candidate + IndexW'(1);
      if (!any && valid_i[candidate]) begin
        pick = candidate;
        any  = 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  // The register loads whenever it is empty or being taken, so one transfer a cycle passes.
  logic valid_q;
  T data_q;
  logic load;

  assign load = !valid_q || ready_i;

  always_comb begin
    ready_o = '0;
    ready_o[pick] = load && any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      last_q  <= LastIndex;
    end else if (load) begin
      valid_q <= any;
      if (any) last_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && any) begin
      data_q <= data_i[pick];
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ));

  a_one_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ready_o));

  a_taken_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_o & ~valid_i) == '0);

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && valid_i != '0 |-> ready_o != '0);

  for (genvar k = 0; k < NumInputs; k++) begin : g_input
    a_input_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[k] && !ready_o[k] |=> valid_i[k] && $stable(
        data_i[k]
    ));

    // A waiting input is taken within NumInputs loads
    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_i[k] && ready_i |-> ##[0:NumInputs-1] (ready_o[k] || !ready_i));
  end
`endif

endmodule
