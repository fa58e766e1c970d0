// Issued requests per demand access in each epoch, sampled at the ending access, and the
// share of them that the L2 model saw used.
task automatic perf_epoch_rates(input int epochs, input int length, output real rates[],
                                output real accuracy[], output int levels[]);
  longint issued_before = issued_count;
  longint used_before = l2.first_uses + l2.late_merges;
  rates = new[epochs];
  accuracy = new[epochs];
  levels = new[epochs];
  for (int epoch = 1; epoch <= epochs; epoch++) begin
    perf_wait_epoch(epoch, length);
    rates[epoch-1] = perf_ratio(issued_count - issued_before, length);
    accuracy[epoch-1] =
        perf_ratio(l2.first_uses + l2.late_merges - used_before, issued_count - issued_before);
    issued_before = issued_count;
    used_before = l2.first_uses + l2.late_merges;
    perf_check_levels($sformatf("after epoch %0d", epoch), levels[epoch-1]);
  end
endtask

// Requests taken from each engine in the first epoch
function automatic string perf_first_epoch_engines();
  string text = "";
  if (perf_epochs.size() == 0) return " no epoch ended";
  for (int engine = 0; engine < NumEngines; engine++)
  text = {text, $sformatf(" %s %0d", regs_engine_name(engine), perf_epochs[0].taken[engine])};
  return text;
endfunction

function automatic string perf_rate_list(real rates[], real accuracy[], int levels[]);
  string text = "";
  foreach (rates[i])
  text = {
    text,
    $sformatf(
        " epoch %0d %0.3f (accuracy %0.2f, level %0d after)",
        i + 1,
        rates[i],
        accuracy[i],
        levels[i]
    )
  };
  return text;
endfunction

// Uniform random lines over 4 MiB from four PCs.
task automatic test_perf_random_lines();
  localparam int EpochLength = 1024;
  localparam int Epochs = 5;
  logic [PcW-1:0] pcs[4] = '{64'h8000_7000, 64'h8000_7104, 64'h8000_7208, 64'h8000_730C};
  real rates[];
  real accuracy[];
  int levels[];

  perf_fresh(60);
  reg_write(RegEpoch, EpochLength);
  for (int i = 0; i < Epochs * EpochLength; i++) begin
    direct_access(pcs[rng.range(0, 3)], 52'h0_4000_0000 + PaW'(rng.range(0, 65535
                  )) * 64 + PaW'(8 * rng.range(0, 7)), 1);
    direct_gap(2);
  end
  perf_epoch_rates(Epochs, EpochLength, rates, accuracy, levels);
  $display("figure: perf_random_lines issued per demand access:%s", perf_rate_list(rates, accuracy,
                                                                                   levels));
  $display("figure: perf_random_lines taken in epoch 1 by engine:%s", perf_first_epoch_engines());
  if (CtrlReset != regs_ctrl('hF, 'hF))
    test_fail("the reset configuration does not enable every engine");

  for (int epoch = 3; epoch <= Epochs; epoch++)
    if (rates[epoch-1] >= 0.10)
      test_fail($sformatf(
                "epoch %0d issued %0.3f per demand access, limit 0.10", epoch, rates[epoch-1]));
endtask

// Short strided runs of 3 to 5 accesses, each from a random base with a random stride, over
// twelve epochs.
task automatic test_perf_random_runs();
  localparam int EpochLength = 1024;
  localparam int Epochs = 12;
  logic [PcW-1:0] pcs[4] = '{64'h8000_7400, 64'h8000_7504, 64'h8000_7608, 64'h8000_770C};
  real rates[];
  real accuracy[];
  int levels[];
  int queued = 0;
  int run = 0;

  perf_fresh(60);
  reg_write(RegEpoch, EpochLength);
  while (queued < Epochs * EpochLength) begin
    logic [PaW-1:0] base = 52'h0_4000_0000 + PaW'(rng.range(0, 65535)) * 64;
    longint stride = 64 * rng.range(1, 16) * (rng.chance(500) ? -1 : 1);
    int length = rng.range(3, 5);
    for (int i = 0; i < length && queued < Epochs * EpochLength; i++) begin
      direct_access(pcs[run%4], base + PaW'(stride * i), 1);
      direct_gap(2);
      queued++;
    end
    run++;
  end
  perf_epoch_rates(Epochs, EpochLength, rates, accuracy, levels);
  $display("figure: perf_random_runs issued per demand access:%s", perf_rate_list(rates, accuracy,
                                                                                  levels));
  $display("figure: perf_random_runs per engine:%s", perf_epoch_text());
  $display("figure: perf_random_runs taken in epoch 1 by engine:%s", perf_first_epoch_engines());
  if (CtrlReset != regs_ctrl('hF, 'hF))
    test_fail("the reset configuration does not enable every engine");

  // The limit applies to epoch 3. The epochs after it are printed to show the backoff of the
  // climbs from level 0, which these runs, about half accurate at level 0, set off by chance.
  if (rates[0] <= 0.10)
    test_fail($sformatf(
              "epoch 1 issued %0.3f per demand access, the stimulus must exceed 0.10", rates[0]));
  if (rates[2] >= 0.10)
    test_fail($sformatf("epoch 3 issued %0.3f per demand access, limit 0.10", rates[2]));
endtask

// Uniform random lines over a footprint of 2,048 lines that lie in 32 L2 sets, 64 lines to
// each set, four times what a set holds. Three accesses in four miss once the sets are full,
// and the lines recur every 2,048 accesses or so, often enough that the correlation table keeps
// the stale successor of a line between two of its misses.
//
// A footprint larger than the whole L2 would miss as well, but then about every line of it
// misses again only after as many other misses as the footprint has lines, which overwrite its
// successor entry many times over, so the correlation engine would predict next to nothing.
localparam int PerfReuseSets = 32;
localparam int PerfReuseTags = 64;

task automatic test_perf_random_reuse();
  localparam int EpochLength = 1024;
  localparam int Epochs = 12;
  logic [PcW-1:0] pcs[4] = '{64'h8000_7800, 64'h8000_7904, 64'h8000_7A08, 64'h8000_7B0C};
  logic [LineW-1:0] footprint[$];
  bit set_taken[int];
  bit line_taken[logic [LineW-1:0]];
  real rates[];
  real accuracy[];
  int levels[];
  int first_epoch[NumEngines];
  int block_first = 0;
  string text = "";

  // FOOTPRINT
  while (set_taken.size() < PerfReuseSets) set_taken[rng.range(0, 2047)] = 1;
  foreach (set_taken[set]) begin
    int tags = 0;
    while (tags < PerfReuseTags) begin
      logic [LineW-1:0] line = LineW'((longint'(rng.range(16, (1 << 17) - 1)) << 11) | set);
      if (line_taken.exists(line)) continue;
      line_taken[line] = 1;
      footprint.push_back(line);
      tags++;
    end
  end

  // TRACE
  perf_fresh(60);
  reg_write(RegEpoch, EpochLength);
  for (int i = 0; i < Epochs * EpochLength; i++) begin
    direct_access(pcs[rng.range(0, 3)], {
                  footprint[rng.range(0, footprint.size()-1)], 6'(8 * rng.range(0, 7))}, 1);
    direct_gap(2);
  end
  perf_epoch_rates(Epochs, EpochLength, rates, accuracy, levels);
  wait_idle();

  // FIRST ISSUING EPOCH OF EACH ENGINE
  for (int engine = 0; engine < NumEngines; engine++) begin
    first_epoch[engine] = 0;
    for (int epoch = 1; epoch <= perf_epochs.size() && epoch <= Epochs; epoch++)
    if (perf_epochs[epoch-1].taken[engine] >
          (epoch > 1 ? perf_epochs[epoch-2].taken[engine] : 0)) begin
      first_epoch[engine] = epoch;
      break;
    end
    if (first_epoch[engine] > 0) begin
      longint taken = perf_epochs[first_epoch[engine]-1].taken[engine] -
                      (first_epoch[engine] > 1 ? perf_epochs[first_epoch[engine]-2].taken[engine] : 0);
      text = {
        text,
        $sformatf(" %s epoch %0d (%0d taken)", regs_engine_name(engine), first_epoch[engine], taken)
      };
      if (block_first == 0 || first_epoch[engine] < block_first) block_first = first_epoch[engine];
    end else begin
      text = {text, $sformatf(" %s none", regs_engine_name(engine))};
    end
  end
  $display("figure: perf_random_reuse issued per demand access:%s", perf_rate_list(rates, accuracy,
                                                                                   levels));
  $display("figure: perf_random_reuse per engine:%s", perf_epoch_text());
  $display("figure: perf_random_reuse first issuing epoch by engine:%s", text);
  if (CtrlReset != regs_ctrl('hF, 'hF))
    test_fail("the reset configuration does not enable every engine");

  // RATE LIMIT
  // The block issues below 0.10 requests per demand access in every epoch from the third one
  // on, counting the first epoch in which any engine issues as the first.
  if (block_first == 0) test_fail("no engine issued, so the trace cannot judge the limit");
  if (first_epoch[EngCorr] == 0) test_fail("the correlation engine never issued");
  if (block_first + 2 > Epochs)
    test_fail($sformatf(
              "the first request came in epoch %0d of %0d, too late to judge the limit",
              block_first,
              Epochs
              ));
  for (int epoch = block_first + 2; epoch <= Epochs; epoch++)
    if (rates[epoch-1] >= 0.10)
      test_fail($sformatf(
                "epoch %0d issued %0.3f per demand access, limit 0.10 from epoch %0d",
                epoch,
                rates[epoch-1],
                block_first + 2
                ));
endtask
