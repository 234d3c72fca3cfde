// Pipelined signed multiply-add, result = a * b + addends + carry_in mod 2^WIDTH
// We cut both operands into DIGIT_W-bit digits (the top digit signed, up to
// one bit wider), register every digit product, reduce the products and the
// addend rows to two rows with a carry-save tree and finish with the
// two-stage carry-select adder. The latency is MAC_LATENCY = 4 cycles for any width.

module sfu_rng_mac #(
    parameter A_W = 32,
    parameter B_W = 32,
    parameter ADDENDS = 1,
    parameter WIDTH = 64,
    parameter DIGIT_W = 12,
    parameter COPIES = 1,
    parameter SUM_COPIES = 1
) (
    input wire clk,
    input wire [COPIES*A_W-1:0] rng_mac_a,
    input wire [COPIES*B_W-1:0] rng_mac_b,
    input wire [ADDENDS*WIDTH-1:0] rng_mac_addends,
    input wire rng_mac_carry_in,
    output wire [SUM_COPIES*WIDTH-1:0] rng_mac_result
);

  // A 17 x 17 digit product missed the clock at the slow corner behind the
  // operand fan-out, so the digits are 12 bits by default and the tree takes
  // more rows. An operand straight from a wide register wants narrower ones.
  localparam DIGITS_A = (A_W + DIGIT_W - 2) / DIGIT_W;
  localparam DIGITS_B = (B_W + DIGIT_W - 2) / DIGIT_W;
  localparam EXT_A_W = DIGITS_A * DIGIT_W + 2;
  localparam EXT_B_W = DIGITS_B * DIGIT_W + 2;
  localparam PRODUCTS = DIGITS_A * DIGITS_B;
  localparam PRODUCT_W = 2 * (DIGIT_W + 1);
  localparam ROWS = PRODUCTS + ADDENDS;
  localparam SPREAD_W = WIDTH + PRODUCT_W;

  // Rows left after a number of 3:2 compressor levels.
  function integer rows_after;
    input integer levels;
    integer n;
    integer l;
    begin
      n = ROWS;
      for (l = 0; l < levels; l = l + 1) n = n - n / 3;
      rows_after = n;
    end
  endfunction

  function integer tree_levels;
    input integer unused;
    integer l;
    begin
      tree_levels = 0;
      for (l = 0; l < 16; l = l + 1) if (rows_after(l) > 2 && tree_levels == l) tree_levels = l + 1;
    end
  endfunction

  localparam LEVELS = tree_levels(0);

  // An operand may come in several equal copies, each serving an even share
  // of the other operand's digits, so that no register drives every digit
  // product. The extensions carry one spare sign bit, and the rng_mac_spread_s1
  // products and carries are cut to WIDTH bits, so some bits are unused by
  // design.
  // verilator lint_off UNUSEDSIGNAL
  wire [COPIES*EXT_A_W-1:0] rng_mac_a_ext;
  wire [COPIES*EXT_B_W-1:0] rng_mac_b_ext;
  // verilator lint_on UNUSEDSIGNAL

  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      assign rng_mac_a_ext[c*EXT_A_W+:EXT_A_W] = {
        {(EXT_A_W - A_W) {rng_mac_a[c*A_W+A_W-1]}}, rng_mac_a[c*A_W+:A_W]
      };
      assign rng_mac_b_ext[c*EXT_B_W+:EXT_B_W] = {
        {(EXT_B_W - B_W) {rng_mac_b[c*B_W+B_W-1]}}, rng_mac_b[c*B_W+:B_W]
      };
    end
  endgenerate

  reg [PRODUCTS*PRODUCT_W-1:0] rng_mac_products_s1;
  reg [ADDENDS*WIDTH-1:0] rng_mac_addends_s1;
  reg rng_mac_carry_in_s1;
  wire [ROWS*WIDTH-1:0] rng_mac_rows_s1;
  wire [2*WIDTH-1:0] rng_mac_tree_s1;
  reg [WIDTH-1:0] rng_mac_sum_s2;
  reg [WIDTH-1:0] rng_mac_carry_s2;
  reg rng_mac_carry_in_s2;

  // digit products
  genvar i;
  genvar j;
  generate
    for (i = 0; i < DIGITS_A; i = i + 1) begin : g_digit_a
      for (j = 0; j < DIGITS_B; j = j + 1) begin : g_digit_b
        localparam P = i * DIGITS_B + j;
        localparam SHIFT = DIGIT_W * (i + j);
        localparam A_BASE = (j * COPIES / DIGITS_B) * EXT_A_W;
        localparam B_BASE = (i * COPIES / DIGITS_A) * EXT_B_W;

        wire [DIGIT_W:0] rng_mac_digit_a;
        wire [DIGIT_W:0] rng_mac_digit_b;
        // verilator lint_off UNUSEDSIGNAL
        wire [SPREAD_W-1:0] rng_mac_spread_s1;
        // verilator lint_on UNUSEDSIGNAL

        assign rng_mac_digit_a = (i == DIGITS_A - 1) ? rng_mac_a_ext[A_BASE+i*DIGIT_W+:DIGIT_W+1] :
            {1'b0, rng_mac_a_ext[A_BASE+i*DIGIT_W+:DIGIT_W]};
        assign rng_mac_digit_b = (j == DIGITS_B - 1) ? rng_mac_b_ext[B_BASE+j*DIGIT_W+:DIGIT_W+1] :
            {1'b0, rng_mac_b_ext[B_BASE+j*DIGIT_W+:DIGIT_W]};

        always @(posedge clk) begin
          rng_mac_products_s1[P*PRODUCT_W+:PRODUCT_W] <= $signed(rng_mac_digit_a) *
              $signed(rng_mac_digit_b);
        end

        // sign-extend and place by digit weight
        assign rng_mac_spread_s1 = {{(SPREAD_W - PRODUCT_W) {rng_mac_products_s1[P*PRODUCT_W+PRODUCT_W-1]}},
                         rng_mac_products_s1[P*PRODUCT_W+:PRODUCT_W]} << SHIFT;
        assign rng_mac_rows_s1[P*WIDTH+:WIDTH] = rng_mac_spread_s1[WIDTH-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    rng_mac_addends_s1  <= rng_mac_addends;
    rng_mac_carry_in_s1 <= rng_mac_carry_in;
  end

  assign rng_mac_rows_s1[ROWS*WIDTH-1:PRODUCTS*WIDTH] = rng_mac_addends_s1;

  // carry-save tree
  genvar l;
  genvar g;
  generate
    if (LEVELS == 0) begin : g_no_tree
      if (ROWS == 1) begin : g_one_row
        assign rng_mac_tree_s1 = {{WIDTH{1'b0}}, rng_mac_rows_s1};
      end else begin : g_two_rows
        assign rng_mac_tree_s1 = rng_mac_rows_s1;
      end
    end else begin : g_tree
      for (l = 0; l < LEVELS; l = l + 1) begin : g_level
        localparam IN_ROWS = rows_after(l);
        localparam OUT_ROWS = rows_after(l + 1);
        localparam TRIPLES = IN_ROWS / 3;

        wire [ IN_ROWS*WIDTH-1:0] rng_mac_level_in_s1;
        wire [OUT_ROWS*WIDTH-1:0] rng_mac_level_out_s1;

        if (l == 0) begin : g_first
          assign rng_mac_level_in_s1 = rng_mac_rows_s1;
        end else begin : g_next
          assign rng_mac_level_in_s1 = g_level[l-1].rng_mac_level_out_s1;
        end

        for (g = 0; g < TRIPLES; g = g + 1) begin : g_triple
          wire [WIDTH-1:0] x = rng_mac_level_in_s1[(3*g)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] y = rng_mac_level_in_s1[(3*g+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] z = rng_mac_level_in_s1[(3*g+2)*WIDTH+:WIDTH];
          // verilator lint_off UNUSEDSIGNAL
          wire [WIDTH-1:0] rng_mac_majority_s1 = (x & y) | (x & z) | (y & z);
          // verilator lint_on UNUSEDSIGNAL

          assign rng_mac_level_out_s1[(2*g)*WIDTH+:WIDTH] = x ^ y ^ z;
          assign rng_mac_level_out_s1[(2*g+1)*WIDTH+:WIDTH] = {
            rng_mac_majority_s1[WIDTH-2:0], 1'b0
          };
        end

        // rows left over pass straight through
        if (IN_ROWS > 3 * TRIPLES) begin : g_rest
          assign rng_mac_level_out_s1[OUT_ROWS*WIDTH-1:2*TRIPLES*WIDTH] = rng_mac_level_in_s1[IN_ROWS*WIDTH-1:3*TRIPLES*WIDTH];
        end
      end
      assign rng_mac_tree_s1 = g_level[LEVELS-1].rng_mac_level_out_s1;
    end
  endgenerate

  always @(posedge clk) begin
    rng_mac_sum_s2 <= rng_mac_tree_s1[WIDTH-1:0];
    rng_mac_carry_s2 <= rng_mac_tree_s1[2*WIDTH-1:WIDTH];
    rng_mac_carry_in_s2 <= rng_mac_carry_in_s1;
  end

  // final add
  sfu_rng_add #(
      .WIDTH (WIDTH),
      .COPIES(SUM_COPIES)
  ) u_add (
      .clk(clk),
      .rng_add_a(rng_mac_sum_s2),
      .rng_add_b(rng_mac_carry_s2),
      .rng_add_carry_in(rng_mac_carry_in_s2),
      .rng_add_sum(rng_mac_result)
  );

endmodule
