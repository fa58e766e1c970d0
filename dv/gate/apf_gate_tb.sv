// Reset and unit-stride prefetch check of the block, run on the netlist and on the RTL.
`timescale 1ns / 10ps
module apf_gate_tb;

  // PORT LAYOUT
  localparam integer LineW = 46;
  localparam integer PcW = 64;
  localparam integer PaW = 52;
  localparam integer LaneW = 1 + PcW + PaW + 2 + 1;  // valid, pc, addr, kind, large_page
  localparam integer IssueW = LineW + 1 + 2 + 2;  // line, fill, source, conf
  localparam integer FeedbackW = 1 + 2 + LineW + 2 + 1 + LineW;

  // STIMULUS
  localparam integer ResetCycles = 5;
  localparam integer SweepWait = 200;  // the tables' sweep after reset
  localparam integer Accesses = 40;
  localparam integer AccessGap = 16;
  localparam integer FillDelay = 12;
  localparam integer DrainWait = 400;
  localparam [PcW-1:0] LoadPc = 64'h0000_0000_8000_1234;
  localparam [LineW-1:0] BaseLine = 46'h0000_0012_3440;  // first line of a 4 KiB page

  // RESET SETTINGS
  // Stride engine at level 2 (distance 16, degree 4) with a confidence threshold of 1, so
  // access i (from 0) of one PC at line BaseLine + i triggers from i = 2 on. Access 2 proposes
  // lines 3 to 6 at confidence 1, access 3 lines 7 to 10 at confidence 2, and every later
  // access runs 16 lines ahead at confidence 3. The stride engine covers accesses 2 on, so no
  // other engine sees enough of the sequence to propose anything.
  localparam integer Distance = 16;
  localparam integer FirstLine = 3;
  localparam integer LastLine = Accesses - 1 + Distance;
  localparam integer ExpectedCount = LastLine - FirstLine + 1;

  localparam [1:0] KindMiss = 2'd1;
  localparam [1:0] FbFillDone = 2'd0;
  localparam [1:0] EngStride = 2'd0;
  localparam [11:0] IdAddr = 12'h000;
  localparam [11:0] StatusAddr = 12'h010;
  localparam [31:0] IdValue = 32'h4150_4601;

  reg clk;
  reg rst_n;
  reg [2*LaneW-1:0] train;
  wire issue_valid;
  reg issue_ready;
  wire [IssueW-1:0] issue;
  reg [FeedbackW-1:0] feedback;
  reg [1:0] mesh_load;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  apf_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .train_i      (train),
      .issue_valid_o(issue_valid),
      .issue_ready_i(issue_ready),
      .issue_o      (issue),
      .feedback_i   (feedback),
      .mesh_load_i  (mesh_load),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RESULTS
  integer errors;
  integer cycle;
  integer issued;
  reg checking;
  reg in_reset;
  reg [ExpectedCount-1:0] seen;

  task automatic fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  // CONTROL OUTPUTS
  // Inputs change on the falling edge, so everything sampled here is settled.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      if ((^{issue_valid, pready, pslverr}) === 1'bx) begin
        $display("ERROR cycle %0d: unknown control output: issue_valid %b pready %b pslverr %b",
                 cycle, issue_valid, pready, pslverr);
        errors = errors + 1;
      end
      if (in_reset && (pready !== 1'b0 || issue_valid !== 1'b0))
        fail("pready or issue valid high in reset");
      if (!in_reset && pready !== 1'b1) fail("pready low outside reset");
    end
  end

  // L2 SIDE
  // Every request taken gets its fill done FillDelay cycles later, one event a cycle.
  reg [LineW-1:0] taken_line[0:255];
  integer taken_cycle[0:255];
  integer taken_head;
  integer taken_tail;
  integer offset;
  reg [LineW-1:0] line;
  reg [1:0] expected_conf;

  always @(negedge clk) begin
    if (!in_reset && issue_valid === 1'b1 && issue_ready === 1'b1) begin
      line = issue[IssueW-1-:LineW];
      offset = line - BaseLine;
      issued = issued + 1;
      expected_conf = offset <= 6 ? 2'd1 : offset <= 10 ? 2'd2 : 2'd3;
      if (offset < FirstLine || offset > LastLine) begin
        $display("ERROR cycle %0d: unexpected prefetch of line %h", cycle, line);
        errors = errors + 1;
      end else begin
        if (seen[offset-FirstLine]) begin
          $display("ERROR cycle %0d: line %h issued twice", cycle, line);
          errors = errors + 1;
        end
        seen[offset-FirstLine] = 1'b1;
        if (issue[4] !== 1'b0) fail("prefetch does not fill the L2");
        if (issue[3:2] !== EngStride) fail("prefetch not from the stride engine");
        if (issue[1:0] !== expected_conf) begin
          $display("ERROR cycle %0d: line %h confidence %0d, expected %0d", cycle, line,
                   issue[1:0], expected_conf);
          errors = errors + 1;
        end
      end
      taken_line[taken_tail%256] = line;
      taken_cycle[taken_tail%256] = cycle;
      taken_tail = taken_tail + 1;
    end

    feedback <= {FeedbackW{1'b0}};
    if (taken_head != taken_tail && cycle - taken_cycle[taken_head%256] >= FillDelay) begin
      feedback <= {1'b1, FbFillDone, taken_line[taken_head%256], EngStride, 1'b0, {LineW{1'b0}}};
      taken_head = taken_head + 1;
    end
  end

  // APB
  task automatic apb_read(input [11:0] address, output [31:0] data, output error);
    begin
      @(negedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= address;
      @(negedge clk);
      penable <= 1'b1;
      @(posedge clk);
      data  = prdata;
      error = pslverr;
      if (pready !== 1'b1) fail("read not completed in its access phase");
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // TRAINING
  task automatic send_miss(input [LineW-1:0] miss_line);
    begin
      @(negedge clk);
      train <= {{LaneW{1'b0}}, 1'b1, LoadPc, miss_line, 6'd0, KindMiss, 1'b0};
      @(negedge clk);
      train <= {2 * LaneW{1'b0}};
    end
  endtask

  integer i;
  integer missing;
  reg [31:0] data;
  reg error;

  initial begin
    errors = 0;
    cycle = 0;
    issued = 0;
    checking = 1'b0;
    in_reset = 1'b1;
    seen = {ExpectedCount{1'b0}};
    taken_head = 0;
    taken_tail = 0;
    train = {2 * LaneW{1'b0}};
    issue_ready = 1'b1;
    feedback = {FeedbackW{1'b0}};
    mesh_load = 2'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h000;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;

    // RESET FROM X
    // Every flop of the netlist starts unknown, and the reset alone must bring the outputs to
    // known values by the first falling edge.
    rst_n = 1'b0;
    @(negedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(negedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;

    // REGISTERS
    repeat (SweepWait) @(negedge clk);
    apb_read(IdAddr, data, error);
    if (data !== IdValue || error !== 1'b0) begin
      $display("ERROR: ID read %h error %b, expected %h", data, error, IdValue);
      errors = errors + 1;
    end

    // UNIT-STRIDE MISSES
    for (i = 0; i < Accesses; i = i + 1) begin
      send_miss(BaseLine + i);
      repeat (AccessGap - 2) @(negedge clk);
    end
    repeat (DrainWait) @(negedge clk);

    missing = 0;
    for (i = 0; i < ExpectedCount; i = i + 1) begin
      if (!seen[i]) begin
        if (missing < 10) $display("ERROR: line %h never issued", BaseLine + FirstLine + i);
        missing = missing + 1;
      end
    end
    errors = errors + missing;
    if (taken_head != taken_tail) fail("fill dones still owed");

    apb_read(StatusAddr, data, error);
    if (data[5:0] !== 6'd0 || error !== 1'b0) begin
      $display("ERROR: STATUS %h error %b, expected no request in flight", data, error);
      errors = errors + 1;
    end

    $display("apf_gate_tb: %0d prefetches, %0d expected, %0d missing, %0d errors", issued,
             ExpectedCount, missing, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #2000000;
    $display("ERROR: time-out");
    $display("FAIL");
    $finish;
  end

endmodule
