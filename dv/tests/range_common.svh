// ENGINE RANGES
// One engine's settings at their range ends, each phase on fresh addresses in exact mode, so
// the model checks every request. Only the engine under test is enabled, except in the phase
// that turns it off while the other engines run.
typedef struct {
  string label;
  int    distance;
  int    degree;
  bit    adaptive;
  bit    enabled;
  bit    region_2m;
  bit    large_page;
} range_phase_t;

localparam int RangePhases = 8;

function automatic range_phase_t range_phase_of(input int index);
  range_phase_t phases[RangePhases] = '{
      '{"distance 1 degree 1, 2 MiB", 1, 1, 0, 1, 1, 1},
      '{"distance 64 degree 8, 2 MiB", 64, 8, 0, 1, 1, 1},
      '{"distance 1 degree 8, 4 KiB page", 1, 8, 0, 1, 1, 0},
      '{"distance 64 degree 1, 4 KiB page", 64, 1, 0, 1, 1, 0},
      '{"adaptive, distance 64 degree 8 in every row", 64, 8, 1, 1, 1, 1},
      '{"distance 64 degree 8, region mode 4 KiB", 64, 8, 0, 1, 0, 1},
      '{"adaptive, distance 1 degree 1 in every row", 1, 1, 1, 1, 1, 1},
      '{"off, the other engines on", 16, 4, 0, 0, 1, 1}};
  return phases[index];
endfunction

task automatic range_stimulus(input int engine, input int phase, input bit large_page);
  logic [PaW-1:0] base = 52'h10_0000_0000 + PaW'(engine) * 52'h1_0000_0000 +
                         PaW'(phase) * 52'h1000_0000;
  logic [LineW-1:0] lines[$];
  case (engine)
    EngStride: regs_stride_traffic(64'h8000_9000 + 64'(64 * phase), base, 120, large_page, 10);
    EngStream: regs_stream_traffic(base, 120, large_page, 10, phase % 2);
    EngSpatial: regs_spatial_traffic(64'h8000_9800, base, 100, large_page, 3);
    default: begin
      regs_corr_lines(48, 16 * phase + 3, lines);
      regs_corr_traffic(lines, 3, 4, large_page);
    end
  endcase
endtask

task automatic range_engine(input int engine);
  string figures = "";
  longint earlier[NumEngines];

  regs_wait_sweep();
  l2.memory_latency = 30;
  reg_write(RegEpoch, 1024);
  set_exact(1);

  for (int phase = 0; phase < RangePhases; phase++) begin
    range_phase_t setting = range_phase_of(phase);
    int unsigned own = 1 << engine;
    int unsigned enabled = setting.enabled ? own : 'hF & ~own;
    reg_write(RegCtrl, regs_ctrl(enabled, setting.adaptive ? own : 0, setting.region_2m));
    regs_rows(engine, setting.distance, setting.degree);
    earlier = regs_issued_by;
    range_stimulus(engine, phase, setting.large_page);
    wait_idle();

    figures = {figures, $sformatf(" | %s: %0d issued", setting.label,
                                  regs_issued_by[engine] - earlier[engine])};
    if (setting.enabled && regs_issued_by[engine] == earlier[engine])
      test_fail($sformatf("%s engine, %s: nothing issued", regs_engine_name(engine),
                          setting.label));
    if (!setting.enabled && regs_issued_by[engine] != earlier[engine])
      test_fail($sformatf("%s engine off: %0d issued", regs_engine_name(engine),
                          regs_issued_by[engine] - earlier[engine]));
    for (int other = 0; other < NumEngines; other++)
      if (setting.enabled && other != engine && regs_issued_by[other] != earlier[other])
        test_fail($sformatf("%s engine alone, %s: %0d issued by engine %0d",
                            regs_engine_name(engine), setting.label,
                            regs_issued_by[other] - earlier[other], other));
  end
  $display("figure: range %s%s", regs_engine_name(engine), figures);
endtask
