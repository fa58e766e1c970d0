task automatic test_reset_feedback();
  localparam int Rounds = 16;
  logic [31:0] value;

  // L2 events keep arriving while the block is in reset. None of them may count, and the
  // event on the port in the last reset cycle must not be taken in the first cycle after it.
  for (int round = 0; round < Rounds; round++) begin
    @(negedge clk);
    rst_ni = 0;
    psel = 0;
    penable = 0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 6; i++)
      l2.usage_event(fb_kind_e'(1 + (round + i) % 3), LineW'(46'h00_2000 + round * 8 + i),
                     EngStride, -1);
    repeat (3 + round % 3) @(negedge clk);
    rst_ni = 1;
    wait_idle();
    read_all_counters();
  end

  reg_read(cnt_eng(0, CntUseful), value);
  if (value != apf_model_counter(cnt_eng(0, CntUseful)))
    test_fail($sformatf("useful counter %0d, model %0d", value,
                        apf_model_counter(cnt_eng(0, CntUseful))));
endtask
