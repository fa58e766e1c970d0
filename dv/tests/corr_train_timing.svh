// Distance 1, 2 and CtFar in turn, each access right after the one ahead. The static row carries
// 1 and CtFar and the level rows carry 2, so a change to or from 2 is a CTRL write of the mode
// and one between 1 and CtFar a write of the static row. Each write lands between the two exits,
// in the cycle of the first one in odd passes and in the cycle before the second in even ones.
// Lines come in threes whose first two share a row, the way taking turns.
task automatic ct_distances();
  string where = "distance changes";
  int pattern[12] = '{1, 2, 1, CtFar, 1, 2, 2, 1, CtFar, CtFar, 1, 1};
  // longer than the recent-line filter, and than the recent-issue filter so that every pass
  // shows its predictions
  int longest = RecentLineDepth > RecentIssueDepth ? RecentLineDepth : RecentIssueDepth;
  int count = 12 * ((longest + 12) / 12);
  logic [LineW-1:0] chain[$];
  int index[$];
  int distance[$];
  int pass_of[$];

  for (int i = 0; i < count; i++)
    chain.push_back(i % 3 == 1 ? ct_partner(chain[i-1], (i / 3) % 2) : ct_key());
  ct_begin();
  for (int pass = 0; pass < 5; pass++)
    foreach (chain[i]) begin
      int k;
      ct_step(chain[i], pattern[i%12], k);
      index.push_back(k);
      distance.push_back(pattern[i%12]);
      pass_of.push_back(pass);
    end

  for (int j = 1; j < index.size(); j++) begin
    longint leave = ct_plan[index[j]].cycle + 4;
    longint leave_ahead = ct_plan[index[j-1]].cycle + 4;
    longint when = pass_of[j] % 2 ? leave_ahead : leave - 1;
    if (distance[j] == distance[j-1]) continue;
    if (distance[j] == 2 || distance[j-1] == 2)
      ct_write_at(when, RegCtrl, distance[j] == 2 ? ct_on | ctrl_adaptive(EngCorr) : ct_on);
    else ct_write_at(when, reg_eng_static(EngCorr), row(distance[j], 2, 1));
  end
  ct_quiet();
  ct_check(where);

  for (int j = 1; j < index.size(); j++) begin
    ct_expect_prompt(where, index[j]);
    ct_expect_outcome(where, index[j], CtApplied, distance[j]);
  end
endtask

// The engine disabled between two trained accesses: after a pass with the engine idle between
// accesses, and then in the cycle in which an access leaves (it still trains and enters the
// history) or in the cycle before (it is discarded), at distance 1 and 2. The lines around the
// disable are new, so no candidate is waiting in the queues.
task automatic ct_disable();
  string where = "disable and enable";
  logic [LineW-1:0] chain[$];
  int variant_distance[3] = '{1, 2, 1};
  int variant_offset[3] = '{0, 0, -1};
  int off_index[$];
  int on_index;
  int unused;
  int tight[3][6];
  int after[3];

  ct_flush_table();
  for (int i = 0; i < RecentLineDepth + 8; i++) chain.push_back(ct_key());
  ct_begin();
  ct_walk(chain, 4);
  ct_quiet();
  ct_reg(RegCtrl, ct_on & ~ctrl_enable(EngCorr));
  ct_begin();
  for (int i = 0; i < chain.size() / 2; i++) begin
    int k;
    ct_send(chain[i], k);
    ct_gap(4);
    off_index.push_back(k);
  end
  ct_quiet();
  ct_reg(RegCtrl, ct_on);
  ct_begin();
  ct_send(chain[chain.size()/2], on_index);
  ct_gap(4);
  ct_walk(chain, 4);
  ct_quiet();

  foreach (variant_distance[v]) begin
    logic [LineW-1:0] lines[6];
    logic [LineW-1:0] probes[$];
    longint leave;
    // the rows matter to no check here, and a reduced table has too few to keep them apart
    ct_reserved.delete();
    ct_reg(reg_eng_static(EngCorr), row(variant_distance[v], 2, 1));
    foreach (lines[i]) lines[i] = ct_key();
    ct_begin();
    foreach (lines[i]) ct_step(lines[i], variant_distance[v], tight[v][i]);
    leave = ct_plan[tight[v][3]].cycle + 4;
    ct_write_at(leave + variant_offset[v], RegCtrl, ct_on & ~ctrl_enable(EngCorr));
    ct_quiet();
    ct_reg(RegCtrl, ct_on);
    ct_begin();
    ct_step(ct_key(), variant_distance[v], after[v]);
    ct_gap(12);
    probes = '{lines[1], lines[2], lines[3]};
    ct_walk(probes, 12);
    ct_quiet();
  end
  ct_reg(reg_eng_static(EngCorr), row(1, 2, 1));
  ct_check(where);

  foreach (off_index[i]) ct_expect_outcome(where, off_index[i], CtNotTaken);
  ct_expect_outcome(where, on_index, CtApplied, 1);
  ct_require(ct_exits[on_index].trained, where, "training after the enable");
  foreach (variant_distance[v]) begin
    int d = variant_distance[v];
    for (int i = 1; i < 3; i++) ct_expect_prompt(where, tight[v][i]);
    ct_expect_outcome(where, tight[v][3], variant_offset[v] == 0 ? CtApplied : CtDiscarded);
    if (variant_offset[v] == 0) ct_require(ct_exits[tight[v][3]].trained, where, "the write");
    ct_expect_outcome(where, tight[v][4], CtDiscarded);
    ct_expect_outcome(where, tight[v][5], CtNotTaken);
    ct_expect_outcome(where, after[v], CtApplied, d);
  end
endtask

// A flush between two trained accesses. P's entry lies on row 0 or 1 of both ways, which the
// sweep clears in its first two cycles, and M trains it at distance 1 or 2 with the flush acting
// one or two cycles after M leaves, around M's training write, or in the cycle M leaves. After
// the sweep, P must predict nothing and the first access must find an empty history.
task automatic ct_flush_cases();
  string where = "flush";
  int variant_distance[5] = '{1, 2, 2, 2, 1};
  int variant_offset[5] = '{1, 1, 2, 1, 0};
  int variant_row[5] = '{0, 0, 0, 1, 0};
  int m_index[5];
  int probe_index[5];

  foreach (variant_distance[v]) begin
    logic [LineW-1:0] p = ct_key(variant_row[v], variant_row[v]);
    logic [LineW-1:0] m = ct_key();
    int unused;
    longint leave;

    ct_settled(where);
    ct_reg(reg_eng_static(EngCorr), row(variant_distance[v], 2, 1));
    ct_begin();
    ct_step(p, variant_distance[v], unused);
    if (variant_distance[v] == 2) ct_step(ct_key(), 2, unused);
    ct_step(m, variant_distance[v], m_index[v]);
    leave = ct_plan[m_index[v]].cycle + 4;
    ct_write_at(leave + variant_offset[v] - 1, RegCmd, CmdFlush);
    eng_sweep_done();
    ct_reserved.delete();

    // Nothing after P may propose M, which would hide a write that survived the sweep.
    ct_begin();
    ct_send(p, probe_index[v]);
    ct_gap(12);
    ct_step(ct_once(), 1, unused);
    ct_settled(where);
  end
  ct_reg(reg_eng_static(EngCorr), row(1, 2, 1));
  ct_check(where);

  foreach (variant_distance[v]) begin
    ct_expect_outcome(where, m_index[v], variant_offset[v] > 0 ? CtApplied : CtDropped);
    ct_expect_outcome(where, probe_index[v], CtApplied);
    ct_require(!ct_exits[probe_index[v]].trained && ct_exits[probe_index[v]].candidates == 0, where,
               "P after the sweep");
  end
endtask

task automatic test_corr_train_timing();
  ct_setup();
  ct_distances();
  ct_disable();
  ct_flush_cases();
  ct_finish();
endtask
