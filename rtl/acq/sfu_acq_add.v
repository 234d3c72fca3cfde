// Adder with a parallel prefix carry network. Synthesis builds a plain add
// as a ripple, which past about 24 bits does not fit the cycle behind a
// multiplier or a shifter, so the carries here are formed in log2(WIDTH)
// levels written out by hand.

module sfu_acq_add #(
    parameter WIDTH = 32
) (
    input wire [WIDTH-1:0] add_a,
    input wire [WIDTH-1:0] add_b,
    input wire add_carry,
    output wire [WIDTH-1:0] add_sum
);

  // bit generate and propagate, the carry in joins bit 0
  wire [WIDTH-1:0] bit_generate = add_a & add_b;
  wire [WIDTH-1:0] bit_propagate = add_a ^ add_b;

  reg [WIDTH-1:0] group_generate;
  reg [WIDTH-1:0] group_propagate;
  reg [WIDTH-1:0] next_generate;
  reg [WIDTH-1:0] next_propagate;
  integer span;
  integer index;

  // prefix levels
  always @(*) begin
    group_generate = bit_generate;
    group_propagate = bit_propagate;
    group_generate[0] = bit_generate[0] | (bit_propagate[0] & add_carry);
    for (span = 1; span < WIDTH; span = span * 2) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (index = span; index < WIDTH; index = index + 1) begin
        next_generate[index] = group_generate[index] |
            (group_propagate[index] & group_generate[index-span]);
        next_propagate[index] = group_propagate[index] & group_propagate[index-span];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
  end

  assign add_sum = bit_propagate ^ {group_generate[WIDTH-2:0], add_carry};

endmodule
