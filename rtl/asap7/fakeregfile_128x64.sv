// Simulation model of the ASAP7 fakeregfile_128x64 macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] storage_q[128];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the row written at the same edge returns the old row. The L2 forwards such a
  // write, so it never depends on which row the macro returns.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end
  end

endmodule
