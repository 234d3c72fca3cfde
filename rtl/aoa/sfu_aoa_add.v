// Two-stage carry-select adder of two unsigned operands, 20-bit chunks
// The first stage adds every chunk for both carry-ins and the second picks
// the chunk results in order, so no carry chain is longer than one chunk.

module sfu_aoa_add #(
    parameter WIDTH = 39
) (
    input wire clk,
    input wire [WIDTH-1:0] aoa_add_a,
    input wire [WIDTH-1:0] aoa_add_b,
    output reg [WIDTH-1:0] aoa_add_sum
);

  localparam CHUNK_W = 20;
  localparam CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  // The carry out of the top chunk is dropped, the sum is modulo 2^WIDTH.
  // verilator lint_off UNUSEDSIGNAL
  wire [CHUNKS:0] aoa_add_carry_s1;
  // verilator lint_on UNUSEDSIGNAL

  assign aoa_add_carry_s1[0] = 1'b0;

  genvar k;
  generate
    for (k = 0; k < CHUNKS; k = k + 1) begin : g_chunk
      localparam LSB = k * CHUNK_W;
      localparam CW = (k == CHUNKS - 1) ? WIDTH - LSB : CHUNK_W;

      reg  [CW:0] aoa_add_zero_s1;
      reg  [CW:0] aoa_add_one_s1;
      wire [CW:0] aoa_add_pick_s1;

      // chunk sums for both carry-ins
      always @(posedge clk) begin
        aoa_add_zero_s1 <= {1'b0, aoa_add_a[LSB+:CW]} + {1'b0, aoa_add_b[LSB+:CW]};
        aoa_add_one_s1 <= {1'b0, aoa_add_a[LSB+:CW]} + {1'b0, aoa_add_b[LSB+:CW]} + {{CW{1'b0}}, 1'b1};
      end

      // carry select
      assign aoa_add_pick_s1 = aoa_add_carry_s1[k] ? aoa_add_one_s1 : aoa_add_zero_s1;
      assign aoa_add_carry_s1[k+1] = aoa_add_pick_s1[CW];

      always @(posedge clk) begin
        aoa_add_sum[LSB+:CW] <= aoa_add_pick_s1[CW-1:0];
      end
    end
  endgenerate

endmodule
