// Pending queue of checked prefetch candidates, ordered by confidence and then by age.
module apf_pending
  import apf_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumEntries = Cfg.PendingEntries,
    localparam int unsigned CountW = $clog2(NumEntries + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CONTROL
    input logic tick_i,
    input logic flush_i,
    input logic [AgeW-1:0] age_limit_i,

    // CANDIDATE
    input  logic    [     LineW-1:0] cand_line_i,
    input  logic    [     ConfW-1:0] cand_conf_i,
    input  fill_e                    cand_fill_i,
    input  engine_e                  cand_source_i,
    output logic    [NumEntries-1:0] hit_o,
    input  logic                     merge_i,
    input  logic                     insert_i,
    output logic                     full_o,
    output logic    [     ConfW-1:0] victim_conf_o,
    output engine_e                  victim_source_o,

    // HEAD
    output logic                head_valid_o,
    output logic    [LineW-1:0] head_line_o,
    output logic    [ConfW-1:0] head_conf_o,
    output fill_e               head_fill_o,
    output engine_e             head_source_o,
    input  logic                pop_i,

    // AGE OUT
    output logic [CountW-1:0] age_out_o
);

  localparam int unsigned FillW = $bits(fill_e);
  localparam int unsigned SourceW = $bits(engine_e);

  if (NumEntries < 1) begin : g_bad_entries
    $error("apf_pending needs at least one entry");
  end

  // ENTRIES
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0][NumEntries-1:0] older_q;  // [i][j] set when entry i was written before j
  logic [NumEntries-1:0][LineW-1:0] line_q;
  logic [NumEntries-1:0][ConfW-1:0] conf_q;
  logic [NumEntries-1:0][FillW-1:0] fill_q;
  logic [NumEntries-1:0][SourceW-1:0] source_q;
  logic [NumEntries-1:0][AgeW-1:0] age_q;

  // LOOKUP
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      hit_o[i] = valid_q[i] && line_q[i] == cand_line_i;
    end
  end

  // HEAD AND VICTIM
  // The head is the highest confidence and the oldest among equals. The
  // victim is the lowest confidence and again the oldest among equals.
  logic [NumEntries-1:0] head_sel;
  logic [NumEntries-1:0] victim_sel;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      head_sel[i]   = valid_q[i];
      victim_sel[i] = valid_q[i];
      for (int j = 0; j < NumEntries; j++) begin
        if (j != i && valid_q[j]) begin
          if (conf_q[j] > conf_q[i] || (conf_q[j] == conf_q[i] && older_q[j][i])) begin
            head_sel[i] = 1'b0;
          end
          if (conf_q[j] < conf_q[i] || (conf_q[j] == conf_q[i] && older_q[j][i])) begin
            victim_sel[i] = 1'b0;
          end
        end
      end
    end
  end

  logic [  LineW-1:0] head_line;
  logic [  ConfW-1:0] head_conf;
  logic [  FillW-1:0] head_fill;
  logic [SourceW-1:0] head_source;
  logic [  ConfW-1:0] victim_conf;
  logic [SourceW-1:0] victim_source;

  always_comb begin
    head_line     = '0;
    head_conf     = '0;
    head_fill     = '0;
    head_source   = '0;
    victim_conf   = '0;
    victim_source = '0;
    for (int i = 0; i < NumEntries; i++) begin
      head_line     = head_line | ({LineW{head_sel[i]}} & line_q[i]);
      head_conf     = head_conf | ({ConfW{head_sel[i]}} & conf_q[i]);
      head_fill     = head_fill | ({FillW{head_sel[i]}} & fill_q[i]);
      head_source   = head_source | ({SourceW{head_sel[i]}} & source_q[i]);
      victim_conf   = victim_conf | ({ConfW{victim_sel[i]}} & conf_q[i]);
      victim_source = victim_source | ({SourceW{victim_sel[i]}} & source_q[i]);
    end
  end

  assign head_valid_o    = |valid_q;
  assign head_line_o     = head_line;
  assign head_conf_o     = head_conf;
  assign head_fill_o     = fill_e'(head_fill);
  assign head_source_o   = engine_e'(head_source);
  assign victim_conf_o   = victim_conf;
  assign victim_source_o = engine_e'(victim_source);

  // AGE OUT
  // An entry leaves at the tick that brings it to the limit. A head popped in
  // that cycle is issued instead of being counted.
  logic [AgeW-1:0] age_last;
  logic [NumEntries-1:0] age_out;
  logic [NumEntries-1:0] popped;
  logic [NumEntries-1:0] leaving;

  assign age_last = age_limit_i - AgeW'(1);
  assign popped   = pop_i ? head_sel : '0;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      age_out[i] = tick_i && valid_q[i] && age_q[i] >= age_last && !popped[i];
    end
  end

  assign leaving = age_out | popped;

  always_comb begin
    age_out_o = '0;
    for (int i = 0; i < NumEntries; i++) begin
      age_out_o = age_out_o + CountW'(age_out[i]);
    end
  end

  // FREE SLOT
  // Slots emptied in this cycle count as free, so a pop makes room for the
  // candidate checked in the same cycle.
  logic [NumEntries-1:0] free;
  logic [NumEntries-1:0] first_free;
  logic [NumEntries-1:0] insert_sel;

  assign free   = ~valid_q | leaving;
  assign full_o = ~|free;

  always_comb begin
    first_free = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (free[i]) begin
        first_free    = '0;
        first_free[i] = 1'b1;
      end
    end
  end

  assign insert_sel = full_o ? victim_sel : first_free;

  // MERGE
  // A merge into an entry that leaves in the same cycle is dropped with it.
  logic [NumEntries-1:0] merge_sel;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      merge_sel[i] = merge_i && hit_o[i] && !leaving[i] && cand_conf_i > conf_q[i];
    end
  end

  // VALID BITS AND ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (insert_i && insert_sel[i]) begin
          valid_q[i] <= 1'b1;
        end else if (leaving[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
      for (int i = 0; i < NumEntries; i++) begin
        if (insert_i && insert_sel[i]) begin
          for (int j = 0; j < NumEntries; j++) begin
            older_q[i][j] <= 1'b0;
            if (j != i) begin
              older_q[j][i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ENTRY DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumEntries; i++) begin
      if (insert_i && insert_sel[i]) begin
        line_q[i]   <= cand_line_i;
        conf_q[i]   <= cand_conf_i;
        fill_q[i]   <= cand_fill_i;
        source_q[i] <= cand_source_i;
        age_q[i]    <= '0;
      end else begin
        if (merge_sel[i]) begin
          conf_q[i]   <= cand_conf_i;
          fill_q[i]   <= cand_fill_i;
          source_q[i] <= cand_source_i;
        end
        if (tick_i && age_q[i] != '1) begin
          age_q[i] <= age_q[i] + AgeW'(1);
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lines_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_o));

  a_head_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> $onehot(head_sel));

  a_victim_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> $onehot(victim_sel));

  a_pop_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  a_merge_or_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_i && insert_i));

  a_replace_higher :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   insert_i && full_o |-> cand_conf_i > victim_conf_o);

  a_insert_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_i |-> hit_o == '0);

  // Residence bound: an entry leaves at the latest after TickCycles times the
  // largest age limit in force since it was written.
  logic [NumEntries-1:0][AgeW+TickW:0] wait_q;
  logic [NumEntries-1:0][AgeW-1:0] limit_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      limit_max_q <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (insert_i && insert_sel[i] && !flush_i) begin
          wait_q[i]      <= '0;
          limit_max_q[i] <= age_limit_i;
        end else begin
          wait_q[i] <= wait_q[i] + 1'b1;
          if (age_limit_i > limit_max_q[i]) begin
            limit_max_q[i] <= age_limit_i;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NumEntries; i++) begin : g_bound
    a_residence_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[i] |-> 32'(wait_q[i]) < TickCycles * 32'(limit_max_q[i]));
  end
`endif

endmodule
