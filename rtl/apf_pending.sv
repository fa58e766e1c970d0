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
    input  logic    [LineW-1:0] cand_line_i,
    input  logic    [ConfW-1:0] cand_conf_i,
    input  fill_e               cand_fill_i,
    input  engine_e             cand_source_i,
    output logic                hit_o,
    input  logic                merge_i,
    input  logic                insert_i,
    output logic                full_o,
    output logic    [ConfW-1:0] victim_conf_o,
    output engine_e             victim_source_o,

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
  localparam int unsigned NumSlots = NumEntries + 1;

  if (NumEntries < 1) begin : g_bad_entries
    $error("apf_pending needs at least one entry");
  end

  // SLOTS
  // One slot more than the queue holds is built, so at least one slot is free
  // at the start of every cycle. The checked candidate is written into the
  // lowest free slot in every cycle and the insert decision only sets its
  // valid bit, which keeps the wide data enables off the check path. A
  // replacement clears the victim's valid bit instead of writing over it.
  logic [NumSlots-1:0] valid_q;
  logic [NumSlots-1:0][NumSlots-1:0] older_q;  // [i][j] set when slot i was written before j
  logic [NumSlots-1:0][LineW-1:0] line_q;
  logic [NumSlots-1:0][ConfW-1:0] conf_q;
  logic [NumSlots-1:0][FillW-1:0] fill_q;
  logic [NumSlots-1:0][SourceW-1:0] source_q;
  logic [NumSlots-1:0][AgeW-1:0] next_age_q;  // age after the next tick, saturating

  // LOOKUP
  logic [NumSlots-1:0] hit;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      hit[i] = valid_q[i] && line_q[i] == cand_line_i;
    end
  end

  assign hit_o = |hit;

  // HEAD AND VICTIM
  // The head is the highest confidence and the oldest among equals. The
  // victim is the lowest confidence and again the oldest among equals.
  logic [NumSlots-1:0] head_sel;
  logic [NumSlots-1:0] victim_sel;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      head_sel[i]   = valid_q[i];
      victim_sel[i] = valid_q[i];
      for (int j = 0; j < NumSlots; j++) begin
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
    for (int i = 0; i < NumSlots; i++) begin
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
  logic [NumSlots-1:0] age_out;
  logic [NumSlots-1:0] popped;
  logic [NumSlots-1:0] leaving;

  assign popped = pop_i ? head_sel : '0;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      age_out[i] = tick_i && valid_q[i] && next_age_q[i] >= age_limit_i && !popped[i];
    end
  end

  assign leaving = age_out | popped;

  always_comb begin
    age_out_o = '0;
    for (int i = 0; i < NumSlots; i++) begin
      age_out_o = age_out_o + CountW'(age_out[i]);
    end
  end

  // FREE SLOT
  // Entries leaving in this cycle count as gone, so a pop makes room for the
  // candidate checked in the same cycle.
  logic [  CountW-1:0] occupied;
  logic [NumSlots-1:0] write_slot;

  always_comb begin
    occupied = '0;
    for (int i = 0; i < NumSlots; i++) begin
      occupied = occupied + CountW'(valid_q[i]);
    end
  end

  assign full_o = occupied == CountW'(NumEntries) && !(|leaving);

  always_comb begin
    write_slot = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        write_slot    = '0;
        write_slot[i] = 1'b1;
      end
    end
  end

  // MERGE
  // A merge into an entry that leaves in the same cycle is dropped with it.
  logic [NumSlots-1:0] merge_sel;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      merge_sel[i] = merge_i && hit[i] && !leaving[i] && cand_conf_i > conf_q[i];
    end
  end

  // VALID BITS AND ORDER
  logic [NumSlots-1:0] replaced;

  assign replaced = (insert_i && full_o) ? victim_sel : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < NumSlots; i++) begin
        if (insert_i && write_slot[i]) begin
          valid_q[i] <= 1'b1;
        end else if (leaving[i] || replaced[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
      for (int i = 0; i < NumSlots; i++) begin
        if (write_slot[i]) begin
          for (int j = 0; j < NumSlots; j++) begin
            older_q[i][j] <= 1'b0;
            if (j != i) begin
              older_q[j][i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // SLOT DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumSlots; i++) begin
      if (write_slot[i]) begin
        line_q[i]     <= cand_line_i;
        conf_q[i]     <= cand_conf_i;
        fill_q[i]     <= cand_fill_i;
        source_q[i]   <= cand_source_i;
        next_age_q[i] <= AgeW'(1);
      end else begin
        if (merge_sel[i]) begin
          conf_q[i]   <= cand_conf_i;
          fill_q[i]   <= cand_fill_i;
          source_q[i] <= cand_source_i;
        end
        if (tick_i && next_age_q[i] != '1) begin
          next_age_q[i] <= next_age_q[i] + AgeW'(1);
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lines_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));

  a_spare_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied <= CountW'(NumEntries));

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_i |-> !hit_o);

  // Residence bound: an entry leaves at the latest after TickCycles times the
  // largest age limit in force since it was written.
  logic [NumSlots-1:0][AgeW+TickW:0] wait_q;
  logic [NumSlots-1:0][AgeW-1:0] limit_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      limit_max_q <= '0;
    end else begin
      for (int i = 0; i < NumSlots; i++) begin
        if (insert_i && write_slot[i] && !flush_i) begin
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

  for (genvar i = 0; i < NumSlots; i++) begin : g_bound
    a_residence_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[i] |-> 32'(wait_q[i]) < TickCycles * 32'(limit_max_q[i]));
  end
`endif

endmodule
