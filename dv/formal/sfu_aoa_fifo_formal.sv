// Formal top of the result FIFO, free push, pop and flush after one reset cycle

module sfu_aoa_fifo_formal #(
    parameter FIFO_DEPTH = 2
) (
    input logic clk,
    input logic any_push,
    input logic any_pop,
    input logic any_flush,
    input logic any_track,
    input logic [319:0] any_entry,
    input logic [7:0] any_tag
);

  // reset held for the first cycle
  logic [1:0] init_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) if (init_count != 2'd3) init_count <= init_count + 2'd1;
  assign rst_n = (init_count != 2'd0);

  // One push, picked by the solver, carries a set top bit and every other
  // push a clear one, so the tracked entry can be told from the rest.
  logic tracked_before = 1'b0;
  logic track_now;
  logic [319:0] entry;

  assign track_now = any_push && any_track && !tracked_before && rst_n;

  always_ff @(posedge clk) if (track_now) tracked_before <= 1'b1;

  always_comb begin
    entry = any_entry;
    entry[319] = track_now;
  end

  sfu_aoa_host_fifo #(
      .FFT_N(256),
      .WINDOW(16),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_result_push(any_push),
      .aoa_result_entry(entry),
      .host_tag(any_tag),
      .aoa_host_fifo_pop(any_pop),
      .host_fifo_flush(any_flush),
      .aoa_host_select('0),
      .aoa_host_fifo_rdata(),
      .aoa_host_fifo_accept(),
      .aoa_host_fifo_accept_error(),
      .aoa_host_fifo_drop()
  );

endmodule
