// Decide stage of an L2 bank: the outcome of an op and its new state row.
module apf_l2_bank_decide
  import apf_pkg::AccHit;
  import apf_pkg::AccMiss;
  import apf_pkg::AccPfHit;
  import apf_l2_pkg::*;
#(
    parameter l2_cfg_t Cfg = L2DefaultCfg,
    parameter type OpT = logic,
    parameter type CompareT = logic,
    localparam int unsigned Ways = Cfg.Ways,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned StateW = Ways * StateBitsPerWay + Ways - 1
) (
    // OP IN D
    // Only the fields that decide are read, and the data, lines and rows pass by in the bank.
    /* verilator lint_off UNUSEDSIGNAL */
    input OpT      op_i,
    input CompareT compare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    stale_i,    // prefetch taken before an engine reset

    // ROOM
    // Counting the MSHRs, write-back entries and hints that the ops in E and F take
    input logic mshr_free_valid_i,
    input logic mshr_prefetch_room_i,
    input logic wb_free_valid_i,
    input logic hint_free_i,

    // DECISION
    output l2_decision_t              decision_o,
    output logic                      state_write_o,
    output logic         [StateW-1:0] row_o,
    output logic                      victim_dirty_o  // a valid dirty victim
);

  // Tree pseudo-LRU: each parent on the path points away from the touched way. Parent p of leaf
  // Ways + w at level l is {1, w} >> (l + 1), and bit l of w says which child the path took.
  function automatic logic [StateW-1:0] touch(input logic [StateW-1:0] row,
                                              input logic [WayW-1:0] way);
    logic [StateW-1:0] result;
    logic [WayW:0] leaf;
    logic [WayW:0] parent;
    result = row;
    leaf   = {1'b1, way};
    for (int level = 0; level < WayW; level++) begin
      parent = leaf >> (level + 1);
      result[3*Ways+int'(parent)-1] = !way[level];
    end
    return result;
  endfunction

  logic [Ways-1:0] d_valid, d_dirty, d_marked;
  logic victim_valid, victim_dirty, victim_marked;

  logic hit_marked;

  assign d_valid = compare_i.row[Ways-1:0];
  assign d_dirty = compare_i.row[2*Ways-1:Ways];
  assign d_marked = compare_i.row[3*Ways-1:2*Ways];
  assign victim_valid = d_valid[compare_i.victim_way];
  assign victim_dirty = victim_valid && d_dirty[compare_i.victim_way];
  assign victim_marked = victim_valid && d_marked[compare_i.victim_way];
  assign hit_marked = d_marked[compare_i.hit_way];

  always_comb begin
    l2_decision_t dec;
    logic [StateW-1:0] row;
    logic [WayW-1:0] hit_way, victim_way;
    row = compare_i.row;
    state_write_o = 1'b0;
    row_o = row;
    hit_way = compare_i.hit_way;
    victim_way = compare_i.victim_way;
    dec = '0;
    dec.outcome = OutNone;
    dec.blocker = BlockNone;
    dec.victim_line = compare_i.victim_line;
    dec.victim_source = compare_i.victim_source;
    dec.use_source = compare_i.hit_source;
    dec.obs_kind = AccMiss;

    case (op_i.op)
      OpRead: begin
        if (compare_i.wb_match) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockWbEntry;
        end else if (compare_i.install_match) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockInstall;
        end else if (compare_i.mshr_match) begin
          if (compare_i.mshr_filling || compare_i.mshr_full) begin
            dec.outcome = OutRetry;
            dec.blocker = BlockMshr;
          end else begin
            dec.outcome = OutMerge;
            dec.late_merge = compare_i.mshr_prefetch;
            dec.use_source = compare_i.mshr_source;
          end
          dec.obs_kind = compare_i.mshr_prefetch ? AccPfHit : AccMiss;
        end else if (compare_i.hit) begin
          dec.outcome = OutHit;
          dec.first_use = hit_marked;
          dec.obs_kind = hit_marked ? AccPfHit : AccHit;
          state_write_o = 1'b1;
          row_o = touch(row, hit_way);
          row_o[2*Ways+int'(hit_way)] = 1'b0;
        end else if (mshr_free_valid_i) begin
          dec.outcome = OutMiss;
        end else begin
          dec.outcome = OutRetry;
          dec.blocker = BlockNoMshr;
        end
        dec.observe = !op_i.retried;
      end

      OpWriteBack, OpInstall: begin
        if (compare_i.wb_match) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockWbEntry;
        end else if (compare_i.install_match) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockInstall;
        end else if (compare_i.mshr_match) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockMshr;
        end else if (compare_i.hit) begin
          // The prefetch mark and source stay, because a write-back is no demand use
          dec.outcome = OutHit;
          state_write_o = 1'b1;
          row_o = touch(row, hit_way);
          row_o[Ways+int'(hit_way)] = 1'b1;
        end else if (op_i.op == OpWriteBack) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockNone;
        end else if (victim_dirty && !wb_free_valid_i) begin
          dec.outcome = OutRetry;
          dec.blocker = BlockNoWb;
        end else begin
          dec.outcome = OutInstall;
          state_write_o = 1'b1;
          row_o = touch(row, victim_way);
          row_o[int'(victim_way)] = 1'b1;
          row_o[Ways+int'(victim_way)] = 1'b1;
          row_o[2*Ways+int'(victim_way)] = 1'b0;
          dec.victim_evict = victim_valid;
          dec.victim_unused = victim_marked;
        end
      end

      OpPrefetch: begin
        if (stale_i || compare_i.hit || compare_i.mshr_match || compare_i.wb_match) begin
          dec.outcome = OutDrop;
        end else if (op_i.llc) begin
          dec.outcome = hint_free_i ? OutHint : OutDrop;
        end else if (compare_i.retry_match || !mshr_prefetch_room_i || !mshr_free_valid_i) begin
          dec.outcome = OutDrop;
        end else begin
          dec.outcome = OutMiss;
        end
      end

      OpFill: begin
        if (op_i.error) begin
          dec.outcome = OutError;
        end else if (victim_dirty && !wb_free_valid_i) begin
          dec.outcome = OutWait;
        end else begin
          dec.outcome = OutInstall;
          state_write_o = 1'b1;
          row_o = touch(row, victim_way);
          row_o[int'(victim_way)] = 1'b1;
          row_o[Ways+int'(victim_way)] = 1'b0;
          row_o[2*Ways+int'(victim_way)] = compare_i.mshr_prefetch;
          dec.victim_evict = victim_valid;
          dec.victim_unused = victim_marked;
        end
      end

      OpDrop: begin
        dec.outcome = OutDrop;
      end

      OpWalk: begin
        if (victim_dirty && !wb_free_valid_i) begin
          dec.outcome = OutWait;
        end else if (victim_valid) begin
          dec.outcome = OutInstall;
          state_write_o = 1'b1;
          row_o[int'(victim_way)] = 1'b0;
          row_o[Ways+int'(victim_way)] = 1'b0;
          row_o[2*Ways+int'(victim_way)] = 1'b0;
          dec.victim_evict = 1'b1;
          dec.victim_unused = victim_marked;
        end
      end

      default: begin
      end
    endcase

    if (!op_i.valid) begin
      state_write_o = 1'b0;
      dec = '0;
      dec.outcome = OutNone;
      dec.blocker = BlockNone;
      dec.obs_kind = AccMiss;
    end
    decision_o = dec;
  end

  assign victim_dirty_o = victim_dirty;

endmodule
