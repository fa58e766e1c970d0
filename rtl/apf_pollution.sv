// Pollution filter of victim lines, tested by the demand misses of both lanes.
module apf_pollution
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [  NumLanes-1:0]            miss_i,
    input  logic [  NumLanes-1:0][LineW-1:0] miss_line_i,
    input  logic                             insert_i,
    input  logic [     LineW-1:0]            insert_line_i,
    input  logic                             epoch_clear_i,
    input  logic [PollClearW-1:0]            interval_i,
    output logic [  NumLanes-1:0]            hit_o
);

  localparam int unsigned HashW = $bits(line_hash('0));
  localparam int unsigned IndexW = $clog2(Cfg.PollutionBits);  // low bits of the line hash
  localparam int unsigned RowW = IndexW / 2;
  localparam int unsigned ColumnW = IndexW - RowW;
  localparam int unsigned Rows = 2 ** RowW;
  localparam int unsigned Columns = 2 ** ColumnW;

  if (Cfg.PollutionBits < 4 || IndexW > HashW || 2 ** IndexW != Cfg.PollutionBits) begin : g_bad_bits
    $error("apf_pollution needs a power of two from 4 to 2^HashW bits");
  end

  typedef logic [Rows-1:0] row_hot_t;
  typedef logic [Columns-1:0] column_hot_t;

  // The bits are kept as a row-by-column array so that every write enable is
  // one AND of a row decode and a column decode.
  logic [Rows-1:0][Columns-1:0] bits_q;
  logic [Rows-1:0][Columns-1:0] bits_d;
  logic [PollClearW-1:0] inserts_q;
  logic [PollClearW-1:0] inserts_d;

  // INDEX
  logic [NumLanes-1:0][RowW-1:0] miss_row;
  logic [NumLanes-1:0][ColumnW-1:0] miss_column;
  logic [RowW-1:0] insert_row;
  logic [ColumnW-1:0] insert_column;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      {miss_row[l], miss_column[l]} = IndexW'(line_hash(miss_line_i[l]));
    end
    {insert_row, insert_column} = IndexW'(line_hash(insert_line_i));
  end

  // TEST
  // A later lane on the bit of an earlier miss never counts, because the
  // earlier miss either took the hit or found the bit clear.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      hit_o[l] = miss_i[l] && bits_q[miss_row[l]][miss_column[l]];
      for (int j = 0; j < l; j++) begin
        if (miss_i[j] && miss_row[j] == miss_row[l] && miss_column[j] == miss_column[l]) begin
          hit_o[l] = 1'b0;
        end
      end
    end
  end

  // CLEAR RULES
  // The count is compared with at least rather than equal so that an interval
  // written below the current count clears at the end of the same cycle.
  logic [PollClearW:0] inserts_after;
  logic clear_all;

  assign inserts_after = {1'b0, inserts_q} + (PollClearW + 1)'(insert_i);
  assign clear_all = epoch_clear_i || inserts_after >= {1'b0, interval_i};

  always_comb begin
    inserts_d = inserts_q;
    if (clear_all) begin
      inserts_d = '0;
    end else if (insert_i) begin
      inserts_d = inserts_q + 1'b1;
    end
  end

  // UPDATE
  // Every miss clears its own bit, whether or not it hit, which keeps the
  // read mux out of the write path.
  row_hot_t [NumLanes-1:0] miss_row_hot;
  column_hot_t [NumLanes-1:0] miss_column_hot;
  row_hot_t insert_row_hot;
  column_hot_t insert_column_hot;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      miss_row_hot[l] = miss_i[l] ? row_hot_t'(1) << miss_row[l] : '0;
      miss_column_hot[l] = column_hot_t'(1) << miss_column[l];
    end
    insert_row_hot = insert_i ? row_hot_t'(1) << insert_row : '0;
    insert_column_hot = column_hot_t'(1) << insert_column;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    column_hot_t clear_mask;
    column_hot_t set_mask;

    always_comb begin
      clear_mask = '0;
      for (int l = 0; l < NumLanes; l++) begin
        if (miss_row_hot[l][r]) begin
          clear_mask |= miss_column_hot[l];
        end
      end
      set_mask = insert_row_hot[r] ? insert_column_hot : '0;
    end

    assign bits_d[r] = clear_all ? '0 : (bits_q[r] & ~clear_mask) | set_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      inserts_q <= '0;
    end else begin
      bits_q <= bits_d;
      inserts_q <= inserts_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff reads the reset beside the async flops
  a_hit_is_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hit_o & ~miss_i) == '0);

  a_clear_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_all |=> bits_q == '0);

  logic hit_bit_next;
  assign hit_bit_next = bits_d[miss_row[0]][miss_column[0]];

  a_hit_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o[0] && !insert_i |-> !hit_bit_next);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
