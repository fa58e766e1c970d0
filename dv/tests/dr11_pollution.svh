task automatic test_dr11_pollution();
  localparam int EpochLength = 16384;
  localparam int Epochs = 3;
  localparam logic [LineW-1:0] WarmLine = 46'h0100_0000;
  int sets = apf_l2_model::Sets;
  int ways = apf_l2_model::Ways;
  logic [31:0] hits;
  int levels[Epochs];
  int previous = ResetLevel;
  int sweep_index = 0;
  longint misses_before = 0;
  longint hits_before = 0;
  int polluting_epochs = 0;
  string text = "";

  perf_fresh(60);
  reg_write(RegCtrl, CtrlReset & ~ctrl_enable(EngStream));
  reg_write(RegEpoch, EpochLength);
  set_exact(1);

  // Fill every way of the L2 model with lines that are never used again and look older than
  // anything the test brings in, so that every prefetch fill evicts one of them.
  for (int set = 0; set < sets; set++) begin
    for (int way = 0; way < ways; way++) begin
      int slot = set * ways + way;
      l2.tag_valid[slot] = 1;
      l2.tag_line[slot] = WarmLine + LineW'(way * sets + set);
      l2.tag_mark[slot] = 0;
      l2.tag_touch[slot] = 0;
    end
  end

  // Unit stride over 8-byte elements, two accesses a cycle, with one miss to a line that is
  // never touched again after every 16 of them. Those misses test the pollution filter and
  // find bits of unrelated victims by aliasing, although no evicted line comes back. The
  // clear interval must keep that aliasing below the reset pollution threshold.
  for (int i = 0; i < Epochs * EpochLength; i++) begin
    if (i % 17 == 16) begin
      logic [23:0] scatter = 24'(i * 32'h9E37_79B1);
      direct_access(64'h0000_0000_8000_C1C4, 52'h0_0040_0000_0000 + PaW'({scatter, 6'h0}), 1);
    end else begin
      direct_access(64'h0000_0000_8000_C0C0, 52'h0_1800_0000 + PaW'(8 * sweep_index), 1);
      sweep_index++;
    end
  end
  for (int epoch = 1; epoch <= Epochs; epoch++) begin
    longint misses, hits_now;
    perf_wait_epoch(epoch, EpochLength);
    misses = l2.demand_misses - misses_before;
    hits_now = apf_model_counter(CntPollutionHit) - hits_before;
    misses_before = l2.demand_misses;
    hits_before = apf_model_counter(CntPollutionHit);
    if (hits_now > 0 && hits_now * 256 >= (FbthrReset >> 24) * misses) polluting_epochs++;
    perf_check_levels($sformatf("after epoch %0d", epoch), levels[epoch-1]);
    text = {text, $sformatf(" epoch %0d level %0d (P %0d, M %0d)", epoch, levels[epoch-1],
                            hits_now, misses)};
  end
  wait_idle();

  reg_read(CntPollutionHit, hits);
  $display("figure: dr11_pollution epoch %0d,%s, %0d epochs past the pollution threshold, pollution hits %0d (model %0d), demand misses %0d, prefetch fills %0d each evicting a warm line, accuracy %0.3f",
           EpochLength, text, polluting_epochs, hits, apf_model_counter(CntPollutionHit),
           l2.demand_misses, l2.prefetches_filled,
           perf_ratio(l2.first_uses + l2.late_merges, l2.prefetches_accepted));

  if (hits != apf_model_counter(CntPollutionHit))
    test_fail($sformatf("pollution hits %0d, model %0d", hits,
                        apf_model_counter(CntPollutionHit)));
  if (l2.prefetches_filled == 0) test_fail("no prefetch filled the L2");
  if (hits == 0) test_fail("no miss tested positive, so the filter was not exercised");
  if (polluting_epochs != 0)
    test_fail($sformatf("%0d epochs without real pollution reached the pollution threshold",
                        polluting_epochs));
  foreach (levels[i]) begin
    if (levels[i] < previous)
      test_fail($sformatf("stride level fell from %0d to %0d after epoch %0d", previous, levels[i],
                          i + 1));
    previous = levels[i];
  end
endtask
