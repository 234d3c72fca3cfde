// Two-stage carry-select adder, 16-bit chunks
// The first stage adds every chunk for both carry-ins and the second picks
// the chunk results in order, so no carry chain is longer than one chunk.

module sfu_rng_add #(
    parameter WIDTH  = 40,
    parameter COPIES = 1
) (
    input wire clk,
    input wire [WIDTH-1:0] rng_add_a,
    input wire [WIDTH-1:0] rng_add_b,
    input wire rng_add_carry_in,
    output wire [COPIES*WIDTH-1:0] rng_add_sum
);

  localparam CHUNK_W = 16;
  localparam CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  // The carry out of the top chunk is dropped, the sum is modulo 2^WIDTH.
  // verilator lint_off UNUSEDSIGNAL
  wire [CHUNKS:0] rng_add_carry_s1;
  // verilator lint_on UNUSEDSIGNAL
  reg [COPIES*WIDTH-1:0] rng_add_sum_s2;

  assign rng_add_carry_s1[0] = 1'b0;
  assign rng_add_sum = rng_add_sum_s2;

  genvar k;
  genvar c;
  generate
    for (k = 0; k < CHUNKS; k = k + 1) begin : g_chunk
      localparam LSB = k * CHUNK_W;
      localparam CW = (k == CHUNKS - 1) ? WIDTH - LSB : CHUNK_W;

      reg  [CW:0] rng_add_zero_s1;
      reg  [CW:0] rng_add_one_s1;
      wire [CW:0] rng_add_pick_s1;

      // chunk sums for both carry-ins
      always @(posedge clk) begin
        if (k == 0) begin
          rng_add_zero_s1 <= {1'b0, rng_add_a[LSB+:CW]} + {1'b0, rng_add_b[LSB+:CW]} + {{CW{1'b0}}, rng_add_carry_in};
        end else begin
          rng_add_zero_s1 <= {1'b0, rng_add_a[LSB+:CW]} + {1'b0, rng_add_b[LSB+:CW]};
        end
        rng_add_one_s1 <= {1'b0, rng_add_a[LSB+:CW]} + {1'b0, rng_add_b[LSB+:CW]} + {{CW{1'b0}}, 1'b1};
      end

      // carry select
      assign rng_add_pick_s1 = (k != 0 && rng_add_carry_s1[k]) ? rng_add_one_s1 : rng_add_zero_s1;
      assign rng_add_carry_s1[k+1] = rng_add_pick_s1[CW];

      always @(posedge clk) begin
        rng_add_sum_s2[LSB+:CW] <= rng_add_pick_s1[CW-1:0];
      end

      // Further copies of the sum split a wide fan-out. The attribute keeps
      // synthesis from merging them with the sum.
      for (c = 1; c < COPIES; c = c + 1) begin : g_copy
        (* keep *)
        always @(posedge clk) begin
          rng_add_sum_s2[c*WIDTH+LSB+:CW] <= rng_add_pick_s1[CW-1:0];
        end
      end
    end
  endgenerate

endmodule
