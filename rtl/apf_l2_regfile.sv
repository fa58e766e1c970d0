// L2 register file with one read and one bit-masked write port.
module apf_l2_regfile #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 63,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    // READ
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [Width-1:0] read_data_o,  // cycle after the read

    // WRITE
    input logic             write_i,
    input logic [AddrW-1:0] write_addr_i,
    input logic [Width-1:0] write_data_i,
    input logic [Width-1:0] write_mask_i   // bits to write
);

`ifdef APF_ASAP7
  // ASAP7 MACROS
  localparam int unsigned FlopBits = 4096;  // the flow's limit for an inferred memory
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam bit UseFlops = Depth * Width <= FlopBits || Depth < TileDepth;

  if (UseFlops) begin : g_flops
    // Written as registers, which keeps them out of the flow's memory inference
    logic [Depth-1:0][Width-1:0] storage_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < Depth; i++) begin
        if (write_i && write_addr_i == AddrW'(i)) begin
          storage_q[i] <= (storage_q[i] & ~write_mask_i) | (write_data_i & write_mask_i);
        end
      end
      if (read_i) begin
        read_data_o <= storage_q[read_addr_i];
      end
    end
  end else if (Depth % TileDepth == 0) begin : g_tiles
    localparam int unsigned Banks = Depth / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TiledW = Columns * TileWidth;
    localparam int unsigned RowW = $clog2(TileDepth);
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [TiledW-1:0] write_word;
    logic [TiledW-1:0] write_mask;
    logic [Banks-1:0][TiledW-1:0] read_word;
    logic [BankW-1:0] read_bank;
    logic [BankW-1:0] write_bank;
    logic [BankW-1:0] read_bank_q;

    // Padding bits are never written
    assign write_word = TiledW'(write_data_i);
    assign write_mask = TiledW'(write_mask_i);
    assign read_bank  = (Banks > 1) ? BankW'(read_addr_i >> RowW) : '0;
    assign write_bank = (Banks > 1) ? BankW'(write_addr_i >> RowW) : '0;

    for (genvar k = 0; k < Banks; k++) begin : g_bank
      for (genvar j = 0; j < Columns; j++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i && read_bank == BankW'(k)),
            .wen_in   (write_i && write_bank == BankW'(k)),
            .raddr_in (read_addr_i[RowW-1:0]),
            .waddr_in (write_addr_i[RowW-1:0]),
            .wdata_in (write_word[j*TileWidth+:TileWidth]),
            .wmask_in (write_mask[j*TileWidth+:TileWidth]),
            .rdata_out(read_word[k][j*TileWidth+:TileWidth])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign read_data_o = read_word[read_bank_q][Width-1:0];
  end else begin : g_no_macro
    $error("apf_l2_regfile has no ASAP7 mapping for this size");
  end
`else
  // BEHAVIORAL MODEL
  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      storage_q[write_addr_i] <= (storage_q[write_addr_i] & ~write_mask_i) |
          (write_data_i & write_mask_i);
    end
  end

  // A read of the row being written returns the old row, as the macro model does
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= storage_q[read_addr_i];
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_range :
  assert property (@(posedge clk_i)
                   read_i |-> read_addr_i < AddrW'(Depth - 1) || read_addr_i == AddrW'(Depth - 1));

  a_write_range :
  assert property (@(posedge clk_i)
                   write_i |-> write_addr_i < AddrW'(Depth - 1) ||
                   write_addr_i == AddrW'(Depth - 1));

  a_read_known :
  assert property (@(posedge clk_i) read_i |-> !$isunknown(read_addr_i));

  a_write_known :
  assert property (@(posedge clk_i) write_i |-> !$isunknown({write_addr_i, write_mask_i}));
`endif

endmodule
