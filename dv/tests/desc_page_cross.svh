task automatic test_desc_page_cross();
  logic [PaW-1:0] base = 52'h0_0A00_3FC0;
  longint low_page = longint'(base[PaW-1:12]) - 2;
  int per_page[longint];
  longint first;

  set_exact(1);

  // one line down at a time across two 4 KiB page starts
  direct_sweep(64'h8000_7000, base, -64, 192, 0, 6);
  wait_idle();
  first = issued_count;
  foreach (issued_lines[i]) begin
    longint page = longint'(issued_lines[i]) >> 6;
    if (page < low_page || page > low_page + 2)
      test_fail($sformatf("line %h outside the pages of the sweep", issued_lines[i]));
    if (!per_page.exists(page)) per_page[page] = 0;
    per_page[page]++;
  end
  for (longint page = low_page; page <= low_page + 2; page++)
    if (!per_page.exists(page)) test_fail($sformatf("no prefetch in page %h", page));

  // three lines down at a time across a 2 MiB region start on large pages
  issued_lines.delete();
  direct_sweep(64'h8000_7104, 52'h0_0A20_1E00, -192, 120, 1, 6);
  wait_idle();
  if (issued_count == first) test_fail("no prefetch on the large-page sweep");
  foreach (issued_lines[i])
    if (issued_lines[i] > (52'h0_0A20_1E00 >> 6))
      test_fail($sformatf("line %h above the start of a descending sweep", issued_lines[i]));
endtask
