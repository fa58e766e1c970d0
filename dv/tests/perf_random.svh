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
    accuracy[epoch-1] = perf_ratio(l2.first_uses + l2.late_merges - used_before,
                                   issued_count - issued_before);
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
    text = {text, $sformatf(" epoch %0d %0.3f (accuracy %0.2f, level %0d after)", i + 1,
                            rates[i], accuracy[i], levels[i])};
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
    direct_access(pcs[rng.range(0, 3)], 52'h0_4000_0000 + PaW'(rng.range(0, 65535)) * 64 +
                  PaW'(8 * rng.range(0, 7)), 1);
    direct_gap(2);
  end
  perf_epoch_rates(Epochs, EpochLength, rates, accuracy, levels);
  $display("figure: perf_random_lines issued per demand access:%s",
           perf_rate_list(rates, accuracy, levels));
  $display("figure: perf_random_lines taken in epoch 1 by engine:%s", perf_first_epoch_engines());
  if (CtrlReset != regs_ctrl('hF, 'hF)) test_fail("the reset configuration does not enable every engine");

  for (int epoch = 3; epoch <= Epochs; epoch++)
    if (rates[epoch-1] >= 0.10)
      test_fail($sformatf("epoch %0d issued %0.3f per demand access, limit 0.10", epoch,
                          rates[epoch-1]));
endtask

// Short strided runs of 3 to 5 accesses, each from a random base with a random stride.
task automatic test_perf_random_runs();
  localparam int EpochLength = 1024;
  localparam int Epochs = 5;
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
      direct_access(pcs[run % 4], base + PaW'(stride * i), 1);
      direct_gap(2);
      queued++;
    end
    run++;
  end
  perf_epoch_rates(Epochs, EpochLength, rates, accuracy, levels);
  $display("figure: perf_random_runs issued per demand access:%s",
           perf_rate_list(rates, accuracy, levels));
  $display("figure: perf_random_runs per engine:%s", perf_epoch_text());
  $display("figure: perf_random_runs taken in epoch 1 by engine:%s", perf_first_epoch_engines());
  if (CtrlReset != regs_ctrl('hF, 'hF)) test_fail("the reset configuration does not enable every engine");

  // Later epochs are figures only. At level 0 these runs are about half accurate, and an
  // epoch that reaches the high accuracy threshold climbs back to level 1 by the level-0 rule.
  if (rates[0] <= 0.10)
    test_fail($sformatf("epoch 1 issued %0.3f per demand access, the stimulus must exceed 0.10",
                        rates[0]));
  if (rates[2] >= 0.10)
    test_fail($sformatf("epoch 3 issued %0.3f per demand access, limit 0.10", rates[2]));
endtask
