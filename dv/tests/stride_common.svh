// STRIDE REFERENCE
// Candidate lines of one PC's accesses by the stride rules of the interface specification,
// applied to that PC's entry alone. The caller keeps the entry in the table (no other PC
// replaces it) and gives lines that the recent-line filter passes.
function automatic void stride_reference(input logic [PaW-1:0] addrs[$], input int distance,
                                         input int degree, input int threshold,
                                         input int region_shift,
                                         output logic [LineW-1:0] lines[$]);
  localparam logic [StrideLastW-1:0] LastMask = '1;
  bit valid = 0;
  logic [StrideLastW-1:0] last;
  longint stride = 0;
  int conf = 0;
  int ahead = 0;

  lines.delete();
  foreach (addrs[i]) begin
    logic [StrideLastW-1:0] low = addrs[i][StrideLastW-1:0];
    logic [StrideLastW-1:0] difference;
    longint delta;
    longint magnitude;
    longint step;
    bit match;
    int count;

    if (!valid) begin
      valid = 1;
      last = low;
      stride = 0;
      conf = 0;
      ahead = 0;
      continue;
    end
    if (low[StrideLastW-1:LineOffW] == last[StrideLastW-1:LineOffW]) continue;

    difference = low - last;
    delta = longint'(difference);
    if (difference[StrideLastW-1]) delta -= longint'(1) << StrideLastW;
    magnitude = stride < 0 ? -stride : stride;
    match = delta == stride;
    if (stride != 0 && magnitude <= 64) begin
      logic [StrideLastW-LineOffW-1:0] line_step;
      line_step = low[StrideLastW-1:LineOffW] - last[StrideLastW-1:LineOffW];
      if (stride > 0 && line_step == 1) match = 1;
      if (stride < 0 && line_step == '1) match = 1;
    end

    if (!match) begin
      stride = (delta >= -(longint'(1) << 21) && delta < (longint'(1) << 21)) ? delta : 0;
      conf = 0;
      ahead = 0;
      last = low;
      continue;
    end

    if (conf < 3) conf++;
    if (ahead > 0) ahead--;
    if ((low >> region_shift) != (last >> region_shift)) ahead = 0;
    last = low;
    if (conf < threshold) continue;

    // Trigger
    step = stride;
    if (stride > -64 && stride < 64) step = stride > 0 ? 64 : -64;
    count = 0;
    if (ahead < distance) count = degree < distance - ahead ? degree : distance - ahead;
    for (int k = ahead + 1; k <= ahead + count; k++) begin
      logic [PaW-1:0] target = addrs[i] + PaW'(longint'(k) * step);
      if ((target >> region_shift) != (addrs[i] >> region_shift)) break;
      lines.push_back(target[PaW-1:LineOffW]);
    end
    ahead += count;
  end
endfunction

// Issue records of the stride engine from record first on
function automatic void stride_issued_from(input int first, output logic [LineW-1:0] lines[$],
                                           output longint cycles[$]);
  lines.delete();
  cycles.delete();
  for (int i = first; i < eng_issues.size(); i++) begin
    if (eng_issues[i].source != EngStride) continue;
    lines.push_back(eng_issues[i].line);
    cycles.push_back(eng_issues[i].cycle);
  end
endfunction
