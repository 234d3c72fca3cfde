// Formal properties of the result FIFO, bound into sfu_aoa_host_fifo

module sfu_aoa_fifo_props #(
    parameter FIFO_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic aoa_result_push,
    input logic [319:0] aoa_result_entry,
    input logic [7:0] host_tag,
    input logic aoa_host_fifo_pop,
    input logic host_fifo_flush,
    input logic aoa_host_fifo_accept,
    input logic aoa_host_fifo_drop,
    input logic [319:0] aoa_host_fifo_head,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] aoa_host_fifo_level,
    input logic aoa_host_fifo_empty,
    input logic aoa_host_fifo_full,
    input logic [15:0] aoa_host_fifo_drops
);

  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // Entries kept and dropped. The flush acts first, then the pop, then the
  // push, which is kept while a slot is free.
  logic [LEVEL_W-1:0] count;
  logic [15:0] drops;
  logic [LEVEL_W-1:0] count_after_pop;
  logic popped;
  logic kept;

  always_comb begin
    popped = !host_fifo_flush && aoa_host_fifo_pop && count != '0;
    count_after_pop = host_fifo_flush ? '0 : count - LEVEL_W'(popped);
    kept = aoa_result_push && count_after_pop != LEVEL_W'(FIFO_DEPTH);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      drops <= '0;
    end else begin
      count <= count_after_pop + LEVEL_W'(kept);
      if (host_fifo_flush) drops <= '0;
      else if (aoa_result_push && !kept && drops != 16'hffff) drops <= drops + 16'd1;
    end
  end

  // the tracked entry, its word 0 and the entries ahead of it
  wire track_push = aoa_result_push && aoa_result_entry[319];
  logic held;
  logic [LEVEL_W-1:0] ahead;
  logic [31:0] word0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      ahead  <= '0;
      word0  <= '0;
    end else if (track_push && kept) begin
      held <= 1'b1;
      ahead  <= count_after_pop;
      word0  <= {aoa_result_entry[31:16], host_tag, aoa_result_entry[7:0]};
    end else if (host_fifo_flush) begin
      held <= 1'b0;
    end else if (held && popped) begin
      if (ahead == '0) held <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  wire at_head = held && ahead == '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_level : assert (aoa_host_fifo_level == count);
      a_flags : assert (aoa_host_fifo_empty == (count == '0) &&
          aoa_host_fifo_full == (count == LEVEL_W'(FIFO_DEPTH)));
      a_drop_count : assert (aoa_host_fifo_drops == drops);
      a_accept : assert (aoa_host_fifo_accept == kept &&
          aoa_host_fifo_drop == (aoa_result_push && !kept));
      a_track_head : assert (aoa_host_fifo_head[319] == at_head);
      if (at_head) a_track_word : assert (aoa_host_fifo_head[31:0] == word0);
      a_track_place : assert (!held || ahead < count);
      if (count == '0) a_empty_head : assert (aoa_host_fifo_head == '0);
    end
  end

endmodule

bind sfu_aoa_host_fifo sfu_aoa_fifo_props #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_fifo_props (
    .clk(clk),
    .rst_n(rst_n),
    .aoa_result_push(aoa_result_push),
    .aoa_result_entry(aoa_result_entry),
    .host_tag(host_tag),
    .aoa_host_fifo_pop(aoa_host_fifo_pop),
    .host_fifo_flush(host_fifo_flush),
    .aoa_host_fifo_accept(aoa_host_fifo_accept),
    .aoa_host_fifo_drop(aoa_host_fifo_drop),
    .aoa_host_fifo_head(aoa_host_fifo_head),
    .aoa_host_fifo_level(aoa_host_fifo_level),
    .aoa_host_fifo_empty(aoa_host_fifo_empty),
    .aoa_host_fifo_full(aoa_host_fifo_full),
    .aoa_host_fifo_drops(aoa_host_fifo_drops)
);
