// One-port L2 array, whole-row writes, read data in the cycle after the read.
module apf_l2_ram_1p #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 592,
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
  localparam int unsigned NarrowestTile = 32;
  localparam int unsigned ShortTileDepth = 64;
  localparam int unsigned ShortTileWidth = 256;
  localparam bit UseFlops = Depth * Width <= FlopBits || Depth < ShortTileDepth;

  // Columns are cut greedily from 256, 128, 64 and 32 bits, so a 592-bit tag row takes
  // 256 + 256 + 64 + 32 and wastes 16 bits rather than the 48 of five 128-bit tiles.
  function automatic int unsigned column_width(input int unsigned remaining);
    if (remaining >= 256) return 256;
    if (remaining >= 128) return 128;
    if (remaining >= 64) return 64;
    return NarrowestTile;
  endfunction

  function automatic int unsigned num_columns();
    int unsigned remaining;
    int unsigned count;
    remaining = Width;
    count = 0;
    while (remaining > 0) begin
      remaining = (remaining > column_width(remaining)) ? remaining - column_width(remaining) : 0;
      count++;
    end
    return count;
  endfunction

  function automatic int unsigned column_offset(input int unsigned column);
    int unsigned offset;
    offset = 0;
    for (int unsigned c = 0; c < column; c++) begin
      offset += column_width(Width - offset);
    end
    return offset;
  endfunction

  if (UseFlops) begin : g_flops
    // Written as registers, which keeps them out of the flow's memory inference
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
  end else if (Depth % TileDepth == 0) begin : g_tiles
    localparam int unsigned Banks = Depth / TileDepth;
    localparam int unsigned Columns = num_columns();
    localparam int unsigned TiledW = column_offset(Columns);
    localparam int unsigned RowW = $clog2(TileDepth);
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [TiledW-1:0] write_word;
    logic [Banks-1:0][TiledW-1:0] read_word;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] read_bank_q;

    assign write_word = TiledW'(wdata_i);
    assign bank = (Banks > 1) ? BankW'(addr_i >> RowW) : '0;

    for (genvar k = 0; k < Banks; k++) begin : g_bank
      logic select;

      assign select = req_i && bank == BankW'(k);

      for (genvar j = 0; j < Columns; j++) begin : g_column
        localparam int unsigned Offset = column_offset(j);
        localparam int unsigned ColumnW = column_width(Width - Offset);

        if (ColumnW == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(addr_i[RowW-1:0]),
              .wd_in  (write_word[Offset+:256]),
              .rd_out (read_word[k][Offset+:256])
          );
        end else if (ColumnW == 128) begin : g_128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(addr_i[RowW-1:0]),
              .wd_in  (write_word[Offset+:128]),
              .rd_out (read_word[k][Offset+:128])
          );
        end else if (ColumnW == 64) begin : g_64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(addr_i[RowW-1:0]),
              .wd_in  (write_word[Offset+:64]),
              .rd_out (read_word[k][Offset+:64])
          );
        end else begin : g_32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(addr_i[RowW-1:0]),
              .wd_in  (write_word[Offset+:32]),
              .rd_out (read_word[k][Offset+:32])
          );
        end
      end
    end

    // The macros hold their data, so the bank of the last read picks the output
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    assign rdata_o = read_word[read_bank_q][Width-1:0];
  end else if (Depth % ShortTileDepth == 0) begin : g_short_tiles
    // Only fakeram7_64x256 comes 64 words deep, so a short row is cut into 256-bit columns
    localparam int unsigned Banks = Depth / ShortTileDepth;
    localparam int unsigned Columns = (Width + ShortTileWidth - 1) / ShortTileWidth;
    localparam int unsigned TiledW = Columns * ShortTileWidth;
    localparam int unsigned RowW = $clog2(ShortTileDepth);
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    logic [TiledW-1:0] write_word;
    logic [Banks-1:0][TiledW-1:0] read_word;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] read_bank_q;

    assign write_word = TiledW'(wdata_i);
    assign bank = (Banks > 1) ? BankW'(addr_i >> RowW) : '0;

    for (genvar k = 0; k < Banks; k++) begin : g_bank
      for (genvar j = 0; j < Columns; j++) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && bank == BankW'(k)),
            .we_in  (we_i),
            .addr_in(addr_i[RowW-1:0]),
            .wd_in  (write_word[j*ShortTileWidth+:ShortTileWidth]),
            .rd_out (read_word[k][j*ShortTileWidth+:ShortTileWidth])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank;
      end
    end

    assign rdata_o = read_word[read_bank_q][Width-1:0];
  end else begin : g_no_macro
    $error("apf_l2_ram_1p has no ASAP7 mapping for this size");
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
  assert property (@(posedge clk_i)
                   req_i |-> addr_i < AddrW'(Depth - 1) || addr_i == AddrW'(Depth - 1));

  a_control_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
