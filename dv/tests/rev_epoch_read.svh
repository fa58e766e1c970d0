// LEVELS, the epoch registers of every engine and the global ones
function automatic void rev_epoch_addresses(output int unsigned addresses[$]);
  addresses = '{RegLevels};
  for (int engine = 0; engine < NumEngines; engine++)
    for (int slot = 0; slot < 4; slot++) addresses.push_back(EpEngineBase + 'h10 * engine + 4 * slot);
  addresses.push_back(EpMiss);
  addresses.push_back(EpPoll);
  addresses.push_back(EpMesh);
endfunction

// The model's value of each register at every falling edge, with the value it had before its
// last change and the edge of that change
int unsigned rev_epoch_now[int unsigned];
int unsigned rev_epoch_old[int unsigned];
longint      rev_epoch_changed[int unsigned];
bit          rev_epoch_watch;

always @(negedge clk) begin
  if (rev_epoch_watch && rst_ni) begin
    foreach (rev_epoch_now[addr]) begin
      int unsigned value;
      void'(apf_model_apb_read(addr, value));
      if (value != rev_epoch_now[addr]) begin
        rev_epoch_old[addr] = rev_epoch_now[addr];
        rev_epoch_now[addr] = value;
        rev_epoch_changed[addr] = cycle;
      end
    end
  end
end

task automatic test_rev_epoch_read();
  localparam int EpochLength = 1024;
  localparam int Epochs = 24;
  localparam int Window = 8;
  int unsigned addresses[$];
  logic [31:0] value;
  logic err;
  int next = 0;
  int hot_next = 0;
  longint reads, window_reads, old_reads, new_reads, changes;
  longint boundaries[$];
  longint epochs_seen = 0;

  l2.demand_mshrs = 1 << 20;
  mesh_change_per_mille = 20;
  reg_write(RegEpoch, EpochLength);
  eng_sweep_done();
  rev_epoch_addresses(addresses);
  foreach (addresses[i]) begin
    rev_epoch_now[addresses[i]] = 0;
    rev_epoch_old[addresses[i]] = 0;
    rev_epoch_changed[addresses[i]] = -1;
  end
  rev_epoch_watch = 1;

  // Stride sweeps, misses on random lines and a repeated chain keep every count moving
  for (int i = 0; i < Epochs * EpochLength / 4 + 200; i++) begin
    direct_access(64'h0000_0000_800E_0000, {line_of(52'h0_B000_0000) + LineW'(i), 6'h0}, 1);
    direct_access(64'h0000_0000_800E_0104, {line_of(52'h1_8000_0000) +
                                            LineW'(rng.next() & 64'hFF_FFFF), 6'h0}, 1);
    direct_gap(0);
    direct_access(64'h0000_0000_800E_0208, {line_of(52'h0_C000_0000) + LineW'(i % 48) *
                                            46'h800, 6'h0}, 1);
    direct_access(64'h0000_0000_800E_030C, {line_of(52'h0_D000_0000) + LineW'(3 * i), 6'h0}, 1);
    direct_gap(1);
  end

  // A read every second cycle, back to back, until the traffic ends. From 16 accesses before a
  // boundary until 12 cycles after it, the reads go round the registers that have changed so
  // far, so that many of them land inside the window.
  @(negedge clk);
  while (!core.idle()) begin
    int unsigned addr;
    int unsigned hot[$];
    longint age;
    longint left = EpochLength - longint'(apf_model_counter(CntDemand)) % EpochLength;
    bit near = left <= 16 || (boundaries.size() > 0 && cycle - boundaries[$] <= 12);
    foreach (addresses[i]) if (rev_epoch_changed[addresses[i]] >= 0) hot.push_back(addresses[i]);
    if (near && hot.size() > 0) begin
      addr = hot[hot_next % hot.size()];
      hot_next++;
    end else begin
      addr = addresses[next];
      next = (next + 1) % addresses.size();
    end
    apb_transfer(0, ApbAddrW'(addr), 32'h0, 4'h0, 3'b000, value, err, 0);
    if (err) test_fail($sformatf("read of 0x%03h got PSLVERR", addr));
    reads++;
    if (longint'(apf_model_counter(CntEpoch)) != epochs_seen) begin
      epochs_seen = apf_model_counter(CntEpoch);
      boundaries.push_back(cycle);
    end
    // the scoreboard has compared every read outside the window with the model
    age = cycle - rev_epoch_changed[addr];
    if (rev_epoch_changed[addr] >= 0 && age <= Window &&
        rev_epoch_now[addr] != rev_epoch_old[addr]) begin
      window_reads++;
      if (value == rev_epoch_old[addr]) old_reads++;
      else if (value == rev_epoch_now[addr]) new_reads++;
      else
        test_fail($sformatf("read of 0x%03h %0d cycles after its change: 0x%08h, old 0x%08h, new 0x%08h",
                            addr, age, value, rev_epoch_old[addr], rev_epoch_now[addr]));
    end else if (value != rev_epoch_now[addr]) begin
      test_fail($sformatf("read of 0x%03h: 0x%08h, model 0x%08h", addr, value,
                          rev_epoch_now[addr]));
    end
  end
  rev_epoch_watch = 0;
  mesh_change_per_mille = 0;
  wait_idle();

  foreach (rev_epoch_changed[addr]) begin
    if (rev_epoch_changed[addr] < 0) continue;
    changes++;
    $display("register 0x%03h last changed at edge %0d to 0x%08h", addr, rev_epoch_changed[addr],
             rev_epoch_now[addr]);
  end
  $display("figure: rev_epoch_read %0d reads over %0d epochs, %0d inside %0d cycles of a change (%0d old, %0d new), %0d of %0d registers changed",
           reads, epochs_seen, window_reads, Window, old_reads, new_reads, changes,
           addresses.size());
  if (epochs_seen < Epochs - 1)
    test_fail($sformatf("%0d epochs ended during the reads", epochs_seen));
  if (window_reads < 10)
    test_fail($sformatf("only %0d reads fell inside a boundary window", window_reads));
  if (rev_epoch_changed[RegLevels] < 0) test_fail("LEVELS never changed");
  if (changes < 6)
    test_fail($sformatf("only %0d of %0d registers changed", changes, addresses.size()));
endtask
