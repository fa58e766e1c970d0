// One-port RAM with read data in the cycle after the read.
module apf_ram_1p #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 39,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef APF_ASAP7
  // ASAP7 MACROS
  localparam int unsigned FlopBits = 4096;  // the flow's limit for an inferred memory
  localparam int unsigned TileDepth = 256;
  localparam int unsigned TileWidth = 128;

  // Neither macro is shallower than 256 words, so a shallower table is built in flops whatever its
  // width. The flops are written as registers, which keeps them out of the flow's memory inference.
  if (Depth * Width <= FlopBits || Depth < TileDepth) begin : g_flops
    logic [Depth-1:0][Width-1:0] storage_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < Depth; i++) begin
        if (req_i && we_i && addr_i == AddrW'(i)) begin
          storage_q[i] <= wdata_i;
        end
      end
      if (req_i && !we_i) begin
        rdata_o <= storage_q[addr_i];
      end
    end
  end else if (Depth == 2048 && Width <= 39) begin : g_pattern_macro
    logic [38:0] read_word;

    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (39'(wdata_i)),
        .rd_out (read_word)
    );

    assign rdata_o = read_word[Width-1:0];
  end else if (Depth % TileDepth == 0) begin : g_tiles
    // Tiles are stacked in banks of TileDepth words, and a row wider than a tile spans several
    // tiles of a bank side by side.
    localparam int unsigned Banks = Depth / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = $clog2(TileDepth);
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Columns-1:0][TileWidth-1:0] write_word;
    logic [Banks-1:0][Columns-1:0][TileWidth-1:0] read_word;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] read_bank_q;

    assign write_word = (Columns * TileWidth)'(wdata_i);
    assign bank = (Banks > 1) ? BankW'(addr_i >> RowW) : '0;

    for (genvar k = 0; k < Banks; k++) begin : g_bank
      for (genvar j = 0; j < Columns; j++) begin : g_tile
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && bank == BankW'(k)),
            .we_in  (we_i),
            .addr_in(addr_i[RowW-1:0]),
            .wd_in  (write_word[j]),
            .rd_out (read_word[k][j])
        );
      end
    end

    // The bank of the last read picks the output, as the macros hold their data
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    assign rdata_o = Width'(read_word[read_bank_q]);
  end else begin : g_no_macro
    $error("apf_ram_1p has no ASAP7 mapping for this size");
  end
`else
  // BEHAVIORAL MODEL
  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      storage_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_o <= storage_q[addr_i];
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> addr_i < AddrW'(Depth - 1) || addr_i == AddrW'(Depth - 1));

  a_write_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
