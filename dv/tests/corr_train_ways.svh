// The number of accesses on lines seen once that, queued ahead of keys key accesses, keep the
// intake FIFO busy across the hits after them, so that the next access leaves right after the
// last key. The plan starts from the current lane with the FIFO empty, and every engine access
// takes two slots.
function automatic int ct_backlog_count(input int keys, input int hits);
  for (int count = 0; count <= 3 * CtIntakeDepth; count++) begin
    longint fifo[$];
    longint next_leave = 0;
    longint port = 0;
    int lane = ct_lane;
    int total = count + keys + hits + 1;
    bit full = 0;
    bit prompt = 0;
    for (int k = 0; k < total; k++) begin
      if (k < count + keys || k == total - 1) begin
        longint leave = port + 4 > next_leave ? port + 4 : next_leave;
        while (fifo.size() > 0 && fifo[0] <= port + 3) void'(fifo.pop_front());
        if (fifo.size() >= CtIntakeDepth) full = 1;
        prompt = leave == next_leave;
        fifo.push_back(leave);
        next_leave = leave + 2;
      end
      if (lane == 1) begin
        lane = 0;
        port++;
      end else lane = 1;
    end
    if (!full && prompt) return count;
  end
  test_fail($sformatf("no backlog bridges %0d hits", hits));
  return 0;
endfunction

// A line followed by itself at distance 1: with the engine idle between accesses, and right
// after the access ahead on a held entry and on a new one. Then four lines 2^32 lines apart,
// which share one entry, one right after the other, so that each prediction reads the entry
// the access ahead has just written, and a walk whose lines repeat at exactly the distance.
// Probes after a flood of the recent-issue filter show both successors.
task automatic ct_self();
  string where = "line followed by itself";
  logic [LineW-1:0] a = ct_key();
  logic [LineW-1:0] b = ct_key();
  logic [LineW-1:0] c = ct_key();
  logic [LineW-1:0] walk[$];
  int far = CorrHistoryDepth < 40 ? CorrHistoryDepth : 40;
  int idle[4];
  int held[4];
  int fresh[4];
  int aliased[5];
  int walked[$];
  int unused;

  for (int i = 0; i < far; i++) walk.push_back(ct_key());
  ct_begin();
  foreach (idle[i]) begin
    ct_send(i < 3 ? a : ct_once(), idle[i]);
    ct_gap(12);
  end
  ct_flood();
  ct_probe(a, unused);
  ct_gap(30);

  ct_clear(a);
  ct_backlog(ct_backlog_count(1, RecentLineDepth));
  foreach (held[i]) ct_send(i < 3 ? a : ct_once(), held[i]);
  ct_gap(30);
  ct_flood();
  ct_probe(a, unused);
  ct_gap(30);

  ct_backlog(ct_backlog_count(1, RecentLineDepth));
  foreach (fresh[i]) ct_send(i < 3 ? b : ct_once(), fresh[i]);
  ct_gap(30);
  foreach (aliased[i]) ct_step(i < 4 ? c + LineW'(i) * CtAlias : ct_once(), 1, aliased[i]);
  ct_gap(30);
  ct_flood();
  ct_probe(b, unused);
  ct_probe(c, unused);
  ct_quiet();

  // every access names itself as its successor
  ct_reg(reg_eng_static(EngCorr), row(far, 2, 1));
  ct_begin();
  for (int pass = 0; pass < 3; pass++)
    foreach (walk[i]) begin
      int index;
      ct_step(walk[i], far, index);
      walked.push_back(index);
    end
  ct_quiet();
  ct_reg(reg_eng_static(EngCorr), row(1, 2, 1));
  ct_check(where);

  ct_expect_write(where, idle[1], 0, 1);
  ct_expect_write(where, idle[2], 0, 0);
  ct_expect_write(where, idle[3], 0, 0);
  ct_expect_prompt(where, held[1]);
  ct_expect_prompt(where, held[3]);
  for (int i = 1; i < 4; i++) ct_expect_write(where, held[i], 0, 0);
  ct_expect_prompt(where, fresh[1]);
  ct_expect_prompt(where, fresh[3]);
  for (int i = 1; i < 4; i++) ct_expect_write(where, fresh[i], 0, i == 1);
  for (int i = 1; i < 5; i++) begin
    ct_expect_prompt(where, aliased[i]);
    ct_expect_write(where, aliased[i], 0, i == 1);
  end
  for (int k = far; k < walked.size(); k++) begin
    if (far > RecentLineDepth) ct_expect_prompt(where, walked[k]);
    ct_expect_outcome(where, walked[k], CtApplied, far);
    ct_expect_write(where, walked[k], 0, k < 2 * far);
  end
endtask

// Lines A and B at distance 1 on rows of their own, on one way-0 row and on one way-1 row.
// Where a row is shared, B's training write of A lands on a row that B has just read, and the
// access after B must find A there when it places B. A probe of A then shows whether A kept its
// entry. On the way-1 row, other lines hold the way-0 rows of A and B, so A takes way 1 and B
// replaces the holder of its way-0 row. Then A and B in turn, with a third line that takes A's
// successor once, and pairs of lines on one row walked at a larger distance, so that the line D
// places back alternates between two lines.
task automatic ct_alternate();
  string where = "alternating lines";
  int pair = RecentLineDepth / 2 + 4 < CorrHistoryDepth ? RecentLineDepth / 2 + 4 :
      CorrHistoryDepth;
  logic [LineW-1:0] a[2][3];  // [0] placed after one line, [1] in turn
  logic [LineW-1:0] b[2][3];
  logic [LineW-1:0] holders[2][2];
  logic [LineW-1:0] lines[$];
  logic [LineW-1:0] swapped[$];
  int placed[3];  // B's write of A
  int after_b[3];
  int probed[3];
  int unused;
  int near[3][10];
  int walked[$];
  int passes[6] = '{0, 0, 0, 1, 0, 0};  // walk the swapped order in the fourth pass

  // every key line first, so that no line seen once takes their rows
  ct_flush_table();
  for (int kind = 0; kind < 2; kind++)
    for (int share = 0; share < 3; share++) begin
      a[kind][share] = ct_key();
      b[kind][share] = share == 0 ? ct_key() : ct_partner(a[kind][share], share - 1);
    end
  foreach (holders[kind]) begin
    holders[kind][0] = ct_partner(a[kind][2], 0);
    holders[kind][1] = ct_partner(b[kind][2], 0);
  end
  for (int i = 0; i < 2 * pair; i++)
    lines.push_back(i % 2 == 0 ? ct_key() : ct_partner(lines[i-1], (i / 2) % 2));

  ct_begin();
  foreach (holders[kind]) foreach (holders[kind][i]) ct_step(holders[kind][i], 1, unused);
  ct_step(ct_once(), 1, unused);
  ct_gap(30);
  for (int share = 0; share < 3; share++) begin
    ct_step(a[0][share], 1, unused);
    ct_step(b[0][share], 1, placed[share]);
    ct_step(ct_once(), 1, after_b[share]);
    ct_probe(a[0][share], probed[share]);
    if (share == 2) ct_probe(holders[0][1], unused);
    ct_gap(30);
  end

  for (int share = 0; share < 3; share++) begin
    logic [LineW-1:0] c = ct_once();
    logic [LineW-1:0] order[10] = '{
        a[1][share],
        b[1][share],
        a[1][share],
        b[1][share],
        a[1][share],
        b[1][share],
        a[1][share],
        c,
        a[1][share],
        b[1][share]
    };
    ct_backlog(ct_backlog_count(2, RecentLineDepth - 1));
    foreach (order[i]) ct_send(order[i], near[share][i]);
    ct_gap(30);
  end
  ct_flood();
  for (int share = 0; share < 3; share++) ct_probe(a[1][share], unused);
  ct_quiet();

  // Pairs share one row, the way taking turns. Line i is followed D places later by line
  // i + D, and in the swapped order the first half trades places within its pairs.
  swapped = lines;
  for (int i = 0; i + 1 < pair; i += 2) begin
    swapped[i]   = lines[i+1];
    swapped[i+1] = lines[i];
  end
  ct_reg(reg_eng_static(EngCorr), row(pair, 2, 1));
  ct_begin();
  foreach (passes[p])
    for (int i = 0; i < 2 * pair; i++) begin
      int index;
      ct_step(passes[p] ? swapped[i] : lines[i], pair, index);
      walked.push_back(index);
    end
  ct_quiet();
  ct_reg(reg_eng_static(EngCorr), row(1, 2, 1));
  ct_check(where);

  // ways of A and B: own rows 0 and 0, way-0 row 0 and 1, way-1 row 1 and 0
  for (int share = 0; share < 3; share++) begin
    int way_a = share == 2 ? 1 : 0;
    int way_b = share == 1 ? 1 : 0;
    ct_expect_prompt(where, placed[share]);
    ct_expect_prompt(where, after_b[share]);
    ct_expect_write(where, placed[share], way_a, 1);
    ct_expect_write(where, after_b[share], way_b, 1);
    ct_require(ct_exit_of(where, probed[share]).candidates > 0, where, "A kept its entry");
    if (share > 0)
      ct_require(ct_exits[after_b[share]].valid0 && ct_exits[after_b[share]].valid1 == (share == 2),
                 where, "A, and on the way-1 row the holder, beside B");
    ct_expect_prompt(where, near[share][1]);
    ct_expect_prompt(where, near[share][2]);
    ct_expect_prompt(where, near[share][3]);
    ct_expect_write(where, near[share][1], way_a, 1);
    ct_expect_write(where, near[share][2], way_b, 1);
    ct_expect_write(where, near[share][3], way_a, 0);
    ct_expect_write(where, near[share][4], way_b, 0);
  end
  for (int k = 2 * pair; k < walked.size(); k++) begin
    ct_expect_prompt(where, walked[k]);
    ct_expect_outcome(where, walked[k], CtApplied, pair);
  end
endtask

// Allocation and the age rule at distance 1, on lines that share both rows of Q1. The first
// lines after a flush find an empty history. Each replacement is followed by a probe of the line
// that a wrong choice would have replaced.
task automatic ct_ages(input logic [LineW-1:0] old_lines[$]);
  string where = "allocation and ages";
  logic [LineW-1:0] q1, q2, q3, q4, w, z, y, v, x, r;
  int after_flush[$];
  int first, second, beside, renewed, third, fourth, tie_0, tie_1, tie, wrap_0, wrap_1, wrap;
  int forward_hit, forward_renewed, forward_first, forward_second;
  int probes [$];
  int index;
  int unused;

  ct_flush_table();
  ct_begin();
  foreach (old_lines[i]) begin
    ct_send(old_lines[i], index);
    ct_gap(12);
    after_flush.push_back(index);
    ct_reserved[corr_key(0, old_lines[i])] = 1;
    ct_reserved[corr_key(1, old_lines[i])] = 1;
  end

  q1 = ct_key();
  q2 = ct_sharer(q1);
  q3 = ct_sharer(q1);
  q4 = ct_sharer(q1);
  w  = ct_sharer(q1);
  z  = ct_sharer(q1);
  y  = ct_sharer(q1);
  v  = ct_sharer(q1);
  x  = ct_sharer(q1);
  r  = ct_key(-1, corr_row_of(1, q1));  // Q1's way-1 row, a free way-0 row

  // invalid ways: way 0 first, way 1 beside a valid way 0, way 0 beside a valid way 1
  ct_step(q1, 1, unused);
  ct_step(ct_once(), 1, first);
  ct_step(q2, 1, unused);
  ct_step(ct_once(), 1, second);
  ct_step(r, 1, unused);
  ct_step(ct_once(), 1, beside);
  ct_probe(q1, index);
  probes.push_back(index);
  ct_probe(q2, index);
  probes.push_back(index);
  ct_probe(r, index);
  probes.push_back(index);

  // Q1 renewed, so Q3 replaces Q2 in way 1. Q1 and then Q3 are probed, so Q4 replaces Q1.
  ct_step(q1, 1, unused);
  ct_step(ct_once(), 1, renewed);
  ct_step(q3, 1, unused);
  ct_step(ct_once(), 1, third);
  ct_probe(q1, index);
  probes.push_back(index);
  ct_probe(q3, index);
  probes.push_back(index);
  ct_step(q4, 1, unused);
  ct_step(ct_once(), 1, fourth);
  ct_probe(q3, index);
  probes.push_back(index);

  // Q4 and Q3 trained 256 writes apart: W finds equal ages and replaces way 1
  ct_step(q4, 1, unused);
  ct_step(ct_once(), 1, tie_0);
  for (int i = 0; i < 254; i++) ct_step(ct_once(), 1, unused);
  ct_step(q3, 1, unused);
  ct_step(ct_once(), 1, tie_1);
  ct_step(w, 1, unused);
  ct_step(ct_once(), 1, tie);

  // Q4 trained 262 writes before Z and W 240: Q4 reads 6 and W is replaced
  ct_step(q4, 1, index);
  probes.push_back(index);
  ct_step(ct_once(), 1, wrap_0);
  for (int i = 0; i < 20; i++) ct_step(ct_once(), 1, unused);
  ct_step(w, 1, unused);
  ct_step(ct_once(), 1, wrap_1);
  for (int i = 0; i < 238; i++) ct_step(ct_once(), 1, unused);
  ct_step(z, 1, unused);
  ct_step(ct_once(), 1, wrap);

  // Y's training write renews Q4 in the entry Y has just read, and the next access must see
  // that when it places Y, so Z in way 1 is the older. Then the access after X must see V,
  // which X has just placed in way 1, and replace Q4.
  ct_step(q4, 1, index);
  probes.push_back(index);
  ct_step(y, 1, forward_hit);
  ct_step(ct_once(), 1, forward_renewed);
  ct_probe(q4, index);
  probes.push_back(index);
  ct_step(v, 1, unused);
  ct_step(x, 1, forward_first);
  ct_step(ct_once(), 1, forward_second);
  ct_probe(v, index);
  probes.push_back(index);
  ct_quiet();
  ct_check(where);

  foreach (after_flush[i]) begin
    ct_exit_t info = ct_exit_of(where, after_flush[i]);
    ct_require(info.outcome == CtApplied && info.trained == (i > 0), where,
               "the history after the flush");
  end
  foreach (probes[i])
    ct_require(ct_exit_of(where, probes[i]).candidates > 0, where,
               "the probed line kept its entry");
  ct_expect_write(where, first, 0, 1);
  ct_expect_write(where, second, 1, 1);
  ct_expect_write(where, beside, 0, 1);
  ct_require(ct_exits[beside].valid1 && !ct_exits[beside].valid0, where, "way 1 valid beside R");
  ct_expect_write(where, renewed, 0, 0);
  ct_expect_write(where, third, 1, 1);
  ct_require(ct_exits[third].age1 > ct_exits[third].age0, where, "Q2 older than Q1");
  ct_expect_write(where, fourth, 0, 1);
  ct_require(ct_exits[fourth].age0 > ct_exits[fourth].age1, where, "Q1 older than Q3");
  ct_expect_write(where, tie_0, 0, 0);
  ct_expect_write(where, tie_1, 1, 0);
  ct_expect_write(where, tie, 1, 1);
  ct_require(
      ct_exits[tie].age0 == ct_exits[tie].age1 &&
             ct_exits[tie].true_age0 == ct_exits[tie].true_age1 + 256,
      where, "stamps 256 writes apart");
  ct_expect_write(where, wrap_0, 0, 0);
  ct_expect_write(where, wrap_1, 1, 0);
  ct_expect_write(where, wrap, 1, 1);
  ct_require(
      ct_exits[wrap].true_age0 == 262 && ct_exits[wrap].true_age1 == 240 &&
             ct_exits[wrap].age0 == 6,
      where, "ages 262 and 240");
  ct_expect_prompt(where, forward_hit);
  ct_expect_prompt(where, forward_renewed);
  ct_expect_write(where, forward_hit, 0, 0);
  ct_expect_write(where, forward_renewed, 1, 1);
  ct_require(ct_exits[forward_renewed].age0 == 1, where, "Q4 renewed by the access ahead");
  ct_expect_prompt(where, forward_first);
  ct_expect_prompt(where, forward_second);
  ct_expect_write(where, forward_first, 1, 1);
  ct_expect_write(where, forward_second, 0, 1);
  ct_require(ct_exits[forward_second].age1 == 1, where, "V placed by the access ahead");
endtask

task automatic test_corr_train_ways();
  logic [LineW-1:0] old_lines[$];
  ct_setup();
  ct_self();
  ct_alternate();
  for (int i = 0; i < 2; i++) old_lines.push_back(ct_plan[ct_plan.size()-1-2*i].line);
  ct_ages(old_lines);
  ct_finish();
endtask
