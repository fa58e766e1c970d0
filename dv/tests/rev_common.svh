// TIMED APB
// Called at a falling edge whose cycle count is X, a transfer started at once has its access
// phase in the cycle closed by edge X + 2. An access queued at that edge with the core idle is
// presented in the same cycle, so offset 0 puts the access phase in the access's port cycle.
task automatic rev_write_after(input int offset, input int unsigned addr, input int unsigned data,
                               output longint access_edge);
  logic [31:0] unused;
  logic err;
  wait_cycles(offset);
  apb_transfer(1, ApbAddrW'(addr), data, 4'hF, 3'b000, unused, err, 0);
  if (err) test_fail($sformatf("write 0x%08h to 0x%03h got PSLVERR", data, addr));
  access_edge = cycle;
endtask

// Read whose access phase is closed by the given edge
task automatic rev_read_at(input longint access_edge, input int unsigned addr,
                           output logic [31:0] value);
  logic err;
  while (cycle < access_edge - 2) @(negedge clk);
  if (cycle != access_edge - 2)
    test_fail($sformatf("read of 0x%03h planned for edge %0d, too late at %0d", addr,
                        access_edge, cycle));
  apb_transfer(0, ApbAddrW'(addr), 32'h0, 4'h0, 3'b000, value, err, 0);
  if (err) test_fail($sformatf("read of 0x%03h got PSLVERR", addr));
  if (cycle != access_edge)
    test_fail($sformatf("read of 0x%03h completed at edge %0d, planned %0d", addr, cycle,
                        access_edge));
endtask

// A counter read once the environment is quiet, which the model must be able to predict
task automatic rev_check_counter(input string where, input int unsigned addr,
                                 output logic [31:0] value);
  logic [31:0] model_value;
  logic err;
  wait_idle();
  reg_read(addr, value);
  if (apf_model_apb_read(addr, model_value) != 0)
    test_fail($sformatf("%s: the model cannot predict counter 0x%03h when quiet", where, addr));
  if (value != model_value)
    test_fail($sformatf("%s: counter 0x%03h is %0d, model %0d", where, addr, value, model_value));
endtask

// CONFIGURATION
function automatic int unsigned rev_ctrl(input int unsigned enables, input bit region_2m = 1,
                                         input int unsigned adaptive = 4'hF);
  int unsigned value = 32'h1 | ((enables & 4'hF) << 4) | ((adaptive & 4'hF) << 8);
  if (region_2m) value |= 32'h2;
  return value;
endfunction

// SPATIAL HELPERS
// PCs whose hashes differ in their low six bits, one for each value of index_bits
function automatic logic [PcW-1:0] rev_spatial_pc(input int index_bits);
  return 64'h0000_0000_8009_0000 | (64'(index_bits & 63) << 2);
endfunction

// Whether the engine's request for a line was taken since issue record first
function automatic bit rev_issued_since(input int first, input logic [LineW-1:0] line,
                                        input engine_e source);
  for (int i = first; i < eng_issues.size(); i++)
    if (eng_issues[i].line == line && eng_issues[i].source == source) return 1;
  return 0;
endfunction
