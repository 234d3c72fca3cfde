// Reset synchronizer, asynchronous assert and two-flop release

module sfu_reset_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  reg reset_meta;
  reg reset_sync;

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      reset_meta <= 1'b0;
      reset_sync <= 1'b0;
    end else begin
      reset_meta <= 1'b1;
      reset_sync <= reset_meta;
    end
  end

  assign rst_sync_n = reset_sync;

endmodule
