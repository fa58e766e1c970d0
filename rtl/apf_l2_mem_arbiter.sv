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
    // Valid marks a transfer, which needs a free fill buffer entry in every bank, because the
    // channel's ready must not depend on the ID.
    output logic       [NumBanks-1:0] bank_data_valid_o,
    output read_data_t                bank_data_o,        // to every bank, valid by ID
    input  logic       [NumBanks-1:0] bank_data_ready_i,  // a fill buffer entry is free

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

  if (BankW + EntryW > MemIdW) begin : g_bad_id
    $error("apf_l2_mem_arbiter needs MemIdW to hold a bank and an entry");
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

  // RESPONSES BY ID
  logic [BankW-1:0] data_bank;
  logic [BankW-1:0] ack_bank;

  assign data_bank = mem_data_i.id[EntryW+:BankW];
  assign ack_bank = mem_ack_i.id[EntryW+:BankW];

  assign mem_data_ready_o = &bank_data_ready_i;

  always_comb begin
    bank_data_valid_o = '0;
    bank_ack_valid_o = '0;
    bank_data_valid_o[data_bank] = mem_data_valid_i && mem_data_ready_o;
    bank_ack_valid_o[ack_bank] = mem_ack_valid_i;
  end

  assign bank_data_o = mem_data_i;
  assign bank_ack_o  = mem_ack_i;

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

  a_data_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_data_valid_o));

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

  // A hint carries ID zero, whatever its bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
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
