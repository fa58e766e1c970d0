// A descending stream from 40 lines above a region start to 40 lines below it. Lines below
// the start belong to the next region down, so they may only be issued once a demand there has
// confirmed a new tracker, and the region's lowest line is the last one the old tracker proposes.
task automatic stream_desc_phase(input string name, input logic [LineW-1:0] start,
                                 input bit large_page);
  longint first_below = -1;
  int early = 0;

  stream_sweep(start + 46'd40, -1, 80, large_page, 4);
  wait_idle();

  // cycle of the third demand below the start, which confirms the new tracker
  if (stream_first_cycle.exists(start - 46'd3)) first_below = stream_first_cycle[start - 46'd3];
  foreach (stream_issue_cycle[line])
    if (line < start && line >= start - 46'd64 && stream_issue_cycle[line] <= first_below)
      early++;
  $display("%s: region start line %h issued %0d, %0d lines below it issued before the new tracker confirmed",
           name, start, stream_was_issued(start), early);
  if (first_below < 0) test_fail($sformatf("%s: the sweep never went below the start", name));
  if (early != 0)
    test_fail($sformatf("%s: %0d lines below the region start issued before a demand there",
                        name, early));
  if (!stream_was_issued(start))
    test_fail($sformatf("%s: the lowest line of the region was not proposed", name));
  if (stream_was_issued(start - 46'd1) || stream_was_issued(start - 46'd2))
    test_fail($sformatf("%s: a line the new tracker demanded first was issued", name));
  if (stream_issued_between(start - 46'd40, start - 46'd4) == 0)
    test_fail($sformatf("%s: no prefetch below the region start", name));
endtask

task automatic test_stream_desc_region();
  stream_alone();
  set_exact(1);
  stream_desc_phase("4 KiB", line_of(52'h0_2810_3000), 0);
  stream_desc_phase("2 MiB", line_of(52'h0_2860_0000), 1);
endtask
