// Two-stage carry-select adder, 16-bit chunks
// The first stage adds every chunk for both carry-ins and the second picks
// the chunk results in order, so no carry chain is longer than one chunk.

module sfu_rng_add #(
    parameter WIDTH  = 40,
    parameter COPIES = 1
) (
    input wire clk,
    input wire [WIDTH-1:0] add_a,
    input wire [WIDTH-1:0] add_b,
    input wire add_carry_in,
    output wire [COPIES*WIDTH-1:0] add_sum
);

  localparam CHUNK_W = 16;
  localparam CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  // The carry out of the top chunk is dropped, the sum is modulo 2^WIDTH.
  // verilator lint_off UNUSEDSIGNAL
  wire [CHUNKS:0] chunk_carry;
  // verilator lint_on UNUSEDSIGNAL
  reg [COPIES*WIDTH-1:0] add_sum_s2;

  assign chunk_carry[0] = 1'b0;
  assign add_sum = add_sum_s2;

  genvar k;
  genvar c;
  generate
    for (k = 0; k < CHUNKS; k = k + 1) begin : g_chunk
      localparam LSB = k * CHUNK_W;
      localparam CW = (k == CHUNKS - 1) ? WIDTH - LSB : CHUNK_W;

      reg  [CW:0] sum_zero_s1;
      reg  [CW:0] sum_one_s1;
      wire [CW:0] sum_pick;

      // chunk sums for both carry-ins
      always @(posedge clk) begin
        if (k == 0) begin
          sum_zero_s1 <= {1'b0, add_a[LSB+:CW]} + {1'b0, add_b[LSB+:CW]} + {{CW{1'b0}}, add_carry_in};
        end else begin
          sum_zero_s1 <= {1'b0, add_a[LSB+:CW]} + {1'b0, add_b[LSB+:CW]};
        end
        sum_one_s1 <= {1'b0, add_a[LSB+:CW]} + {1'b0, add_b[LSB+:CW]} + {{CW{1'b0}}, 1'b1};
      end

      // carry select
      assign sum_pick = (k != 0 && chunk_carry[k]) ? sum_one_s1 : sum_zero_s1;
      assign chunk_carry[k+1] = sum_pick[CW];

      always @(posedge clk) begin
        add_sum_s2[LSB+:CW] <= sum_pick[CW-1:0];
      end

      // Further copies of the sum split a wide fan-out. The attribute keeps
      // synthesis from merging them with the sum.
      for (c = 1; c < COPIES; c = c + 1) begin : g_copy
        (* keep *)
        always @(posedge clk) begin
          add_sum_s2[c*WIDTH+LSB+:CW] <= sum_pick[CW-1:0];
        end
      end
    end
  endgenerate

endmodule
