// Simulation model of the platform's 128x64 register file, pins as in its LEF

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] words[0:128-1];

  // The output goes unknown after a cycle without a read, so that a user who
  // relies on it fails in simulation.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= words[raddr_in];
    else rdata_out <= {64{1'bx}};
  end

  always @(posedge wclk) begin
    if (wen_in) words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
