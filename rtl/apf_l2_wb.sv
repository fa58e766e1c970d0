// Write-back entries and data slots of one L2 bank, held from a dirty eviction to the write ack.
module apf_l2_wb
  import apf_pkg::LineW;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    localparam int unsigned WbW = (Cfg.WbEntries > 1) ? $clog2(Cfg.WbEntries) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // COMPARE
    // Line of the op in C. The result covers the allocations of the ops in D, E and F, the one
    // in D in the same cycle.
    input  logic [LineW-1:0] compare_line_i,
    output logic             compare_match_o,
    output logic [  WbW-1:0] compare_index_o,

    // DECIDE
    // An entry and a data slot free, counting those that the ops in E and F take
    output logic           free_valid_o,
    output logic [WbW-1:0] free_index_o,

    // ALLOCATE
    // Decided by the op in D, made at the end of its F with the victim data that D read
    input logic             alloc_i,
    input logic [  WbW-1:0] alloc_index_i,
    input logic [LineW-1:0] alloc_line_i,
    input logic [DataW-1:0] alloc_data_i,   // in F

    // ENTRIES
    output logic [Cfg.WbEntries-1:0]            valid_o,
    output logic [Cfg.WbEntries-1:0][LineW-1:0] line_o,

    // MEMORY WRITE
    output logic             write_valid_o,
    output logic [LineW-1:0] write_line_o,
    output logic [  WbW-1:0] write_index_o,
    output logic [DataW-1:0] write_data_o,
    input  logic             write_ready_i,

    // WRITE ACK
    input logic           ack_valid_i,
    input logic [WbW-1:0] ack_index_i,

    // STATUS
    output logic room_o,  // an entry and a data slot are free
    output logic empty_o
);

  localparam int unsigned Entries = Cfg.WbEntries;
  localparam int unsigned Slots = Cfg.WbDataSlots;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam int unsigned ClaimW = SlotCountW + 1;  // slots held and two allocations in flight
  localparam logic [WbW-1:0] LastIndex = WbW'(Entries - 1);

  if (Slots < 1 || Slots > Entries) begin : g_bad_slots
    $error("apf_l2_wb needs between one data slot and one per entry");
  end

  // ALLOCATION PIPELINE
  // An allocation decided in D is made at the end of F, when the victim data arrives.
  logic alloc_e_q;
  logic alloc_f_q;
  logic [WbW-1:0] alloc_index_e_q;
  logic [WbW-1:0] alloc_index_f_q;
  logic [LineW-1:0] alloc_line_e_q;
  logic [LineW-1:0] alloc_line_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_e_q <= 1'b0;
      alloc_f_q <= 1'b0;
    end else begin
      alloc_e_q <= alloc_i;
      alloc_f_q <= alloc_e_q;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_index_e_q <= alloc_index_i;
    alloc_line_e_q  <= alloc_line_i;
    alloc_index_f_q <= alloc_index_e_q;
    alloc_line_f_q  <= alloc_line_e_q;
  end

  logic [Entries-1:0] alloc_d_entry;
  logic [Entries-1:0] alloc_e_entry;
  logic [Entries-1:0] alloc_f_entry;

  always_comb begin
    alloc_d_entry = '0;
    alloc_e_entry = '0;
    alloc_f_entry = '0;
    alloc_d_entry[alloc_index_i] = alloc_i;
    alloc_e_entry[alloc_index_e_q] = alloc_e_q;
    alloc_f_entry[alloc_index_f_q] = alloc_f_q;
  end

  // DATA SLOTS
  // The allocation in F takes the lowest free slot. The decision in D made sure that one is free.
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0][DataW-1:0] slot_data_q;
  logic [SlotW-1:0] slot_pick;
  logic slot_any;
  logic [SlotCountW-1:0] slots_busy;

  always_comb begin
    slot_pick = '0;
    slot_any  = 1'b0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_pick = SlotW'(s);
        slot_any  = 1'b1;
      end
    end
  end

  always_comb begin
    slots_busy = '0;
    for (int s = 0; s < Slots; s++) begin
      slots_busy = slots_busy + SlotCountW'(slot_busy_q[s]);
    end
  end

  // ENTRIES
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][LineW-1:0] line_q;
  logic [Entries-1:0] holding_q;  // data slot held until the memory takes the write
  logic [Entries-1:0][SlotW-1:0] slot_q;
  logic [Entries-1:0] write_taken;
  logic [Entries-1:0] ack_entry;

  always_comb begin
    ack_entry = '0;
    ack_entry[ack_index_i] = ack_valid_i;
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]   <= 1'b0;
        holding_q[i] <= 1'b0;
      end else begin
        if (alloc_f_entry[i]) begin
          valid_q[i]   <= 1'b1;
          holding_q[i] <= 1'b1;
        end
        if (write_taken[i]) begin
          holding_q[i] <= 1'b0;
        end
        if (ack_entry[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_f_entry[i]) begin
        line_q[i] <= alloc_line_f_q;
        slot_q[i] <= slot_pick;
      end
    end
  end

  // MEMORY WRITE
  // Entries holding data are sent round robin. A write that is not taken stays on the channel.
  logic [WbW-1:0] write_last_q;
  logic [WbW-1:0] write_pick;
  logic write_any;
  logic write_held_q;
  logic [WbW-1:0] write_held_index_q;
  logic write_done;
  logic [Slots-1:0] slot_freed;

  always_comb begin
    logic [WbW-1:0] candidate;
    write_pick = write_last_q;
    write_any  = 1'b0;
    candidate  = write_last_q;
    for (int step = 0; step < Entries; step++) begin
      candidate = (candidate == LastIndex) ? '0 : candidate + WbW'(1);
      if (!write_any && holding_q[candidate]) begin
        write_pick = candidate;
        write_any  = 1'b1;
      end
    end
  end

  assign write_valid_o = write_held_q || write_any;
  assign write_index_o = write_held_q ? write_held_index_q : write_pick;
  assign write_line_o = line_q[write_index_o];
  assign write_data_o = slot_data_q[slot_q[write_index_o]];
  assign write_done = write_valid_o && write_ready_i;

  always_comb begin
    write_taken = '0;
    write_taken[write_index_o] = write_done;
    slot_freed = '0;
    slot_freed[slot_q[write_index_o]] = write_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_last_q <= LastIndex;
      write_held_q <= 1'b0;
      write_held_index_q <= '0;
    end else begin
      write_held_q <= write_valid_o && !write_ready_i;
      write_held_index_q <= write_index_o;
      if (write_done) begin
        write_last_q <= write_index_o;
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_busy_q[s] <= 1'b0;
      end else if (alloc_f_q && slot_pick == SlotW'(s)) begin
        slot_busy_q[s] <= 1'b1;
      end else if (slot_freed[s]) begin
        slot_busy_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_f_q && slot_pick == SlotW'(s)) begin
        slot_data_q[s] <= alloc_data_i;
      end
    end
  end

  // COMPARE
  // Registered entries and the allocations of the ops in F, E and D. An ack is not forwarded.
  logic [Entries-1:0] hit;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      hit[i] = valid_q[i] && line_q[i] == compare_line_i;
    end
    if (alloc_i && alloc_line_i == compare_line_i) begin
      hit = hit | alloc_d_entry;
    end
    if (alloc_e_q && alloc_line_e_q == compare_line_i) begin
      hit = hit | alloc_e_entry;
    end
    if (alloc_f_q && alloc_line_f_q == compare_line_i) begin
      hit = hit | alloc_f_entry;
    end
  end

  always_comb begin
    compare_index_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (hit[i]) begin
        compare_index_o = compare_index_o | WbW'(i);
      end
    end
  end

  assign compare_match_o = |hit;

  // DECIDE
  // The op in D counts the entries and slots that the ops in E and F take.
  logic [Entries-1:0] taken;
  logic [ ClaimW-1:0] slots_claimed;

  assign taken = valid_q | alloc_e_entry | alloc_f_entry;
  assign slots_claimed = ClaimW'(slots_busy) + ClaimW'(alloc_e_q) + ClaimW'(alloc_f_q);

  always_comb begin
    free_valid_o = 1'b0;
    free_index_o = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        free_valid_o = 1'b1;
        free_index_o = WbW'(i);
      end
    end
    free_valid_o = free_valid_o && slots_claimed < ClaimW'(Slots);
  end

  // STATUS
  assign valid_o = valid_q;
  assign line_o  = line_q;
  assign room_o  = !(&valid_q) && slots_busy < SlotCountW'(Slots);
  assign empty_o = !(|valid_q) && !alloc_e_q && !alloc_f_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_compare_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i |-> free_valid_o && !taken[alloc_index_i]);

  a_alloc_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_f_q |-> slot_any);

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_o && !write_ready_i |=> write_valid_o && $stable(
      {write_index_o, write_line_o, write_data_o}
  ));

  a_write_holding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_o |-> valid_q[write_index_o] && holding_q[write_index_o]);

  // An ack names an entry whose write the memory has taken
  a_ack_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ack_valid_i |-> valid_q[ack_index_i] && !holding_q[ack_index_i]);

  a_slots_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      holding_q
  ) == int'(slots_busy));

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {compare_match_o, free_valid_o, write_valid_o, valid_o, room_o, empty_o}
  ));

  for (genvar i = 0; i < Entries; i++) begin : g_entry_checks
    a_holding_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     holding_q[i] |-> valid_q[i] && slot_busy_q[slot_q[i]]);

    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_line_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));

      a_slot_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(holding_q[i] && holding_q[j] && slot_q[i] == slot_q[j]));
    end
  end
`endif

endmodule
