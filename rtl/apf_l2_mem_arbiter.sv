// Memory-side arbiter between the L2 banks and the four memory channels.
module apf_l2_mem_arbiter
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type read_req_t = mem_read_req_t,
    parameter type write_req_t = mem_write_req_t,
    parameter type read_data_t = mem_read_data_t,
    parameter type write_ack_t = mem_write_ack_t,
    localparam int unsigned NumBanks = Cfg.Banks
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions also sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // BANK READ REQUESTS
    input  logic      [NumBanks-1:0] bank_read_valid_i,
    input  read_req_t [NumBanks-1:0] bank_read_i,
    output logic      [NumBanks-1:0] bank_read_ready_o,

    // BANK WRITE REQUESTS
    input  logic       [NumBanks-1:0] bank_write_valid_i,
    input  write_req_t [NumBanks-1:0] bank_write_i,
    output logic       [NumBanks-1:0] bank_write_ready_o,

    // BANK READ DATA
    output logic       [NumBanks-1:0] bank_data_valid_o,  // a transfer into the fill buffer
    output read_data_t [NumBanks-1:0] bank_data_o,
    input  logic       [NumBanks-1:0] bank_data_ready_i,  // a fill buffer entry is free
    input  logic                      data_hold_i,        // post-reset sweep

    // BANK WRITE ACKS
    output logic       [NumBanks-1:0] bank_ack_valid_o,
    output write_ack_t                bank_ack_o,

    // MEMORY
    output logic       mem_read_valid_o,
    output read_req_t  mem_read_o,
    input  logic       mem_read_ready_i,
    output logic       mem_write_valid_o,
    output write_req_t mem_write_o,
    input  logic       mem_write_ready_i,
    input  logic       mem_data_valid_i,
    input  read_data_t mem_data_i,
    output logic       mem_data_ready_o,
    input  logic       mem_ack_valid_i,
    input  write_ack_t mem_ack_i
);

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned EntryW = $clog2((Cfg.Mshrs > Cfg.WbEntries) ? Cfg.Mshrs : Cfg.WbEntries);
  localparam int unsigned Slots = Cfg.LandingEntries;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  if (BankW + EntryW > MemIdW) begin : g_bad_id
    $error("apf_l2_mem_arbiter needs MemIdW to hold a bank and an entry");
  end

  if (Slots < 1) begin : g_bad_slots
    $error("apf_l2_mem_arbiter needs a landing slot");
  end

  // REQUEST CHANNELS
  apf_l2_rr_arbiter #(
      .T        (read_req_t),
      .NumInputs(NumBanks)
  ) u_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bank_read_valid_i),
      .data_i (bank_read_i),
      .ready_o(bank_read_ready_o),
      .valid_o(mem_read_valid_o),
      .data_o (mem_read_o),
      .ready_i(mem_read_ready_i)
  );

  apf_l2_rr_arbiter #(
      .T        (write_req_t),
      .NumInputs(NumBanks)
  ) u_write (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bank_write_valid_i),
      .data_i (bank_write_i),
      .ready_o(bank_write_ready_o),
      .valid_o(mem_write_valid_o),
      .data_o (mem_write_o),
      .ready_i(mem_write_ready_i)
  );

  // WRITE ACKS BY ID
  logic [BankW-1:0] ack_bank;

  assign ack_bank = mem_ack_i.id[EntryW+:BankW];

  always_comb begin
    bank_ack_valid_o = '0;
    bank_ack_valid_o[ack_bank] = mem_ack_valid_i;
  end

  assign bank_ack_o = mem_ack_i;

  // READ DATA LANDING
  // Ready depends only on a free slot, so a bank with a full fill buffer holds back no other bank.
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][BankW-1:0] slot_bank_q;
  logic [Slots-1:0][Slots-1:0] slot_older_q;  // row i: the slots older than i
  read_data_t [Slots-1:0] slot_data_q;

  logic [BankW-1:0] data_bank;
  logic take;
  logic land;
  logic [SlotW-1:0] free_index;
  logic [NumBanks-1:0][Slots-1:0] waiting;
  logic [NumBanks-1:0][Slots-1:0] oldest;
  logic [NumBanks-1:0] drain;
  logic [NumBanks-1:0] bypass;
  logic [Slots-1:0] drained;

  assign data_bank = mem_data_i.id[EntryW+:BankW];
  assign mem_data_ready_o = !data_hold_i && !(&slot_valid_q);
  assign take = mem_data_valid_i && mem_data_ready_o;

  always_comb begin
    free_index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!slot_valid_q[i]) begin
        free_index = SlotW'(i);
      end
    end
  end

  always_comb begin
    drained = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < Slots; i++) begin
        waiting[b][i] = slot_valid_q[i] && slot_bank_q[i] == BankW'(b);
      end
      for (int i = 0; i < Slots; i++) begin
        oldest[b][i] = waiting[b][i] && !(|(slot_older_q[i] & waiting[b]));
      end
      drain[b]  = bank_data_ready_i[b] && |waiting[b];
      bypass[b] = take && data_bank == BankW'(b) && bank_data_ready_i[b] && !(|waiting[b]);
      if (drain[b]) begin
        drained = drained | oldest[b];
      end
    end
  end

  assign land = take && !(|bypass);

  // Oldest landed beat of each bank, else the beat of the cycle
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_data_o[b] = drain[b] ? '0 : mem_data_i;
      for (int i = 0; i < Slots; i++) begin
        if (drain[b] && oldest[b][i]) begin
          bank_data_o[b] = bank_data_o[b] | slot_data_q[i];
        end
      end
    end
  end

  assign bank_data_valid_o = drain | bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_bank_q  <= '0;
      slot_older_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_q & ~drained;
      for (int i = 0; i < Slots; i++) begin
        slot_older_q[i] <= slot_older_q[i] & ~drained;
      end
      if (land) begin
        slot_valid_q[free_index] <= 1'b1;
        slot_bank_q[free_index]  <= data_bank;
        slot_older_q[free_index] <= slot_valid_q & ~drained;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      slot_data_q[free_index] <= mem_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_read_valid_o && !mem_read_ready_i |=> mem_read_valid_o && $stable(
      mem_read_o
  ));

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_write_valid_o && !mem_write_ready_i |=> mem_write_valid_o && $stable(
      mem_write_o
  ));

  a_bypass_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bypass));

  a_land_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land |-> !(&slot_valid_q));

  a_take_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> land != (|bypass));

  int unsigned slot_count;
  int unsigned slot_count_next;
  logic [Slots-1:0] same_id;

  assign slot_count = $countones(slot_valid_q);
  assign slot_count_next = slot_count + 32'(land) - $countones(drained);

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      same_id[i] = slot_valid_q[i] && slot_data_q[i].id == mem_data_i.id;
    end
  end

  a_slots_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 slot_count == $past(slot_count_next));

  // Read data for an ID already landed would be a second copy
  a_take_new_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> same_id == '0);

  a_ack_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_ack_valid_o));

  a_data_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_data_valid_i |-> !$isunknown(
      mem_data_i.id
  ));

  a_ack_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_ack_valid_i |-> !$isunknown(
      mem_ack_i.id
  ));

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    a_slot_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_valid_q[i] |-> slot_data_q[i].id[EntryW+:BankW] == slot_bank_q[i]);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_data_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_data_valid_o[b] |-> bank_data_o[b].id[EntryW+:BankW] == BankW'(b));

    a_data_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_data_valid_o[b] |-> bank_data_ready_i[b]);

    a_drain_one_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drain[b] |-> $onehot(oldest[b]));

    // A hint carries ID zero, whatever its bank
    a_read_id_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_read_valid_i[b] |-> (bank_read_i[b].kind == MemLlcHint) ?
                     bank_read_i[b].id == '0 : bank_read_i[b].id[EntryW+:BankW] == BankW'(b));

    a_write_id_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_write_valid_i[b] |-> bank_write_i[b].id[EntryW+:BankW] == BankW'(b));
  end
`endif

endmodule
