// Flop FIFO that takes several pushes and gives one pop a cycle.
module apf_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 8,
    parameter int unsigned NumPush = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // PUSH
    input  logic [NumPush-1:0] push_i,
    input  T     [NumPush-1:0] data_i,
    output logic [NumPush-1:0] accepted_o,

    // POP
    output logic              valid_o,
    output T                  data_o,
    input  logic              pop_i,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [CountW:0] DepthCount = (CountW + 1)'(Depth);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  if (Depth < 1 || NumPush < 1) begin : g_bad_params
    $error("apf_fifo needs Depth and NumPush of at least 1");
  end

  function automatic logic [PtrW-1:0] next_slot(input logic [PtrW-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + PtrW'(1);
  endfunction

  // STATE
  T [Depth-1:0] storage_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  // SPACE CHECK
  // Pushes are taken in port order while space remains, and a pop of the same
  // cycle counts as space. Both outcomes are formed from the count alone, so
  // pop_i only drives the final select.
  logic pop_taken;
  logic [NumPush-1:0] fits_plain;
  logic [NumPush-1:0] fits_with_pop;

  assign pop_taken = pop_i && valid_o;

  always_comb begin
    logic [CountW:0] used;
    used = {1'b0, count_q};
    for (int k = 0; k < NumPush; k++) begin
      fits_plain[k]    = used < DepthCount;
      fits_with_pop[k] = used <= DepthCount;
      used             = used + {{CountW{1'b0}}, push_i[k]};
    end
  end

  assign accepted_o = push_i & (pop_taken ? fits_with_pop : fits_plain);

  // WRITE SLOTS
  logic [NumPush-1:0][PtrW-1:0] slot;
  logic [PtrW-1:0] write_ptr_d;
  logic [CountW-1:0] num_accepted;

  always_comb begin
    logic [PtrW-1:0] position;
    position     = write_ptr_q;
    num_accepted = '0;
    for (int k = 0; k < NumPush; k++) begin
      slot[k] = position;
      if (accepted_o[k]) begin
        position     = next_slot(position);
        num_accepted = num_accepted + CountW'(1);
      end
    end
    write_ptr_d = position;
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Depth; j++) begin
      for (int k = 0; k < NumPush; k++) begin
        if (accepted_o[k] && slot[k] == PtrW'(j)) begin
          storage_q[j] <= data_i[k];
        end
      end
    end
  end

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      if (pop_taken) begin
        read_ptr_q <= next_slot(read_ptr_q);
      end
      count_q <= count_q + num_accepted - CountW'(pop_taken);
    end
  end

  assign valid_o = count_q != '0;
  assign data_o  = storage_q[read_ptr_q];
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, count_q} <= DepthCount);

  a_accept_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accepted_o & ~push_i) == '0);

  for (genvar k = 1; k < NumPush; k++) begin : g_order
    a_accept_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     accepted_o[k] |-> (push_i[k-1:0] & ~accepted_o[k-1:0]) == '0);
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_o, accepted_o}));
`endif

endmodule
