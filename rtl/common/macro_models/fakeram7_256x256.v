// Simulation model of the platform's 256x256 one-port RAM, pins as in its LEF

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] words[0:255];

  // The output goes unknown after a write or an idle cycle, so that a user
  // who relies on it fails in simulation.
  always @(posedge clk) begin
    if (ce_in && we_in) words[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= words[addr_in];
    else rd_out <= {256{1'bx}};
  end

endmodule
