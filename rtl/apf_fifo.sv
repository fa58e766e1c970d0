// Flop FIFO that takes several pushes and shows its oldest entries for pops.
module apf_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 8,
    parameter int unsigned NumPush = 2,
    parameter int unsigned NumPop = 1,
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
    output logic [NumPop-1:0] valid_o,  // k-th oldest entry present
    output T     [NumPop-1:0] data_o,
    input  logic [NumPop-1:0] pop_i,    // pop k only together with every older one
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [CountW:0] DepthCount = (CountW + 1)'(Depth);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  if (Depth < 1 || NumPush < 1) begin : g_bad_params
    $error("apf_fifo needs Depth and NumPush of at least 1");
  end

  if (NumPop < 1 || NumPop > 2 || NumPop > Depth) begin : g_bad_pop
    $error("apf_fifo shows one or two entries, at most Depth");
  end

  function automatic logic [PtrW-1:0] next_slot(input logic [PtrW-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + PtrW'(1);
  endfunction

  // STATE
  T [Depth-1:0] storage_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;

  // POP COUNT
  logic [NumPop-1:0] pop_taken;
  logic [CountW-1:0] num_popped;

  assign pop_taken = pop_i & valid_o;

  always_comb begin
    num_popped = '0;
    for (int k = 0; k < NumPop; k++) begin
      num_popped = num_popped + CountW'(pop_taken[k]);
    end
  end

  // SPACE CHECK
  // Pushes are taken in port order while space remains, and pops of the same
  // cycle count as space. Every outcome is formed from the count alone, so the
  // pops only drive the final select.
  logic [NumPop:0][NumPush-1:0] fits;

  always_comb begin
    logic [CountW:0] used;
    used = {1'b0, count_q};
    for (int k = 0; k < NumPush; k++) begin
      for (int n = 0; n <= NumPop; n++) begin
        fits[n][k] = used < DepthCount + (CountW + 1)'(n);
      end
      used = used + {{CountW{1'b0}}, push_i[k]};
    end
  end

  assign accepted_o = push_i & fits[num_popped];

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
  logic [PtrW-1:0] read_ptr_d;

  always_comb begin
    read_ptr_d = read_ptr_q;
    for (int k = 0; k < NumPop; k++) begin
      if (pop_taken[k]) begin
        read_ptr_d = next_slot(read_ptr_d);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_q + num_accepted - num_popped;
    end
  end

  // OLDEST ENTRIES
  always_comb begin
    logic [PtrW-1:0] position;
    position = read_ptr_q;
    for (int k = 0; k < NumPop; k++) begin
      valid_o[k] = count_q > CountW'(k);
      data_o[k]  = storage_q[position];
      position   = next_slot(position);
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & ~valid_o) == '0);

  for (genvar k = 1; k < NumPop; k++) begin : g_pop_order
    a_pop_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[k] |-> pop_i[k-1]);
  end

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
