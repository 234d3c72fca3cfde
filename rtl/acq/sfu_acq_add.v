// Adder with a parallel prefix carry network. Synthesis builds a plain add
// as a ripple, which past about 24 bits does not fit the cycle behind a
// multiplier or a shifter, so the carries here are formed in log2(WIDTH)
// levels written out by hand.

module sfu_acq_add #(
    parameter WIDTH = 32
) (
    input wire [WIDTH-1:0] acq_add_a,
    input wire [WIDTH-1:0] acq_add_b,
    input wire acq_add_carry,
    output wire [WIDTH-1:0] acq_add_sum
);

  // bit generate and propagate, the carry in joins bit 0
  wire [WIDTH-1:0] acq_bit_generate = acq_add_a & acq_add_b;
  wire [WIDTH-1:0] acq_bit_propagate = acq_add_a ^ acq_add_b;

  reg [WIDTH-1:0] acq_group_generate;
  reg [WIDTH-1:0] acq_group_propagate;
  reg [WIDTH-1:0] acq_next_generate;
  reg [WIDTH-1:0] acq_next_propagate;
  integer span;
  integer index;

  // prefix levels
  always @(*) begin
    acq_group_generate = acq_bit_generate;
    acq_group_propagate = acq_bit_propagate;
    acq_group_generate[0] = acq_bit_generate[0] | (acq_bit_propagate[0] & acq_add_carry);
    for (span = 1; span < WIDTH; span = span * 2) begin
      acq_next_generate  = acq_group_generate;
      acq_next_propagate = acq_group_propagate;
      for (index = span; index < WIDTH; index = index + 1) begin
        acq_next_generate[index] = acq_group_generate[index] |
            (acq_group_propagate[index] & acq_group_generate[index-span]);
        acq_next_propagate[index] = acq_group_propagate[index] & acq_group_propagate[index-span];
      end
      acq_group_generate  = acq_next_generate;
      acq_group_propagate = acq_next_propagate;
    end
  end

  assign acq_add_sum = acq_bit_propagate ^ {acq_group_generate[WIDTH-2:0], acq_add_carry};

endmodule
