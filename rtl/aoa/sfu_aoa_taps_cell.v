// One complex tap of one antenna, its signed sample, running sum and held copy

module sfu_aoa_taps_cell #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    taps_cell_i,
    taps_cell_q,
    taps_cell_chip,
    taps_cell_fresh,
    taps_cell_close,
    taps_cell_hold
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire [SAMPLE_W-1:0] taps_cell_i;
  input wire [SAMPLE_W-1:0] taps_cell_q;
  input wire [CHIP_CODE_W-1:0] taps_cell_chip;
  input wire taps_cell_fresh;
  input wire taps_cell_close;
  output reg [AOA_TAP_PAIR_W-1:0] taps_cell_hold;

  reg [AOA_TAP_W-1:0] taps_sum_i;
  reg [AOA_TAP_W-1:0] taps_sum_q;
  reg [SAMPLE_W-1:0] taps_term_i_s2;
  reg [SAMPLE_W-1:0] taps_term_q_s2;
  reg taps_minus_s2;

  // chip sign
  // A minus chip adds the complement of the sample and a carry of one. The
  // chip bits reach every tap of their entry, so the signed sample is
  // registered and the adder starts from flops in the next cycle.
  wire taps_plus = taps_cell_chip == CHIP_PLUS;
  wire taps_minus = taps_cell_chip == CHIP_MINUS;
  wire [SAMPLE_W-1:0] taps_flip = {SAMPLE_W{taps_minus}};
  wire [SAMPLE_W-1:0] taps_keep = {SAMPLE_W{taps_plus || taps_minus}};

  always @(posedge clk) begin
    taps_term_i_s2 <= (taps_cell_i ^ taps_flip) & taps_keep;
    taps_term_q_s2 <= (taps_cell_q ^ taps_flip) & taps_keep;
    taps_minus_s2  <= taps_minus;
  end

  wire [AOA_TAP_W-1:0] taps_term_i = {
    {(AOA_TAP_W - SAMPLE_W) {taps_term_i_s2[SAMPLE_W-1]}}, taps_term_i_s2
  };
  wire [AOA_TAP_W-1:0] taps_term_q = {
    {(AOA_TAP_W - SAMPLE_W) {taps_term_q_s2[SAMPLE_W-1]}}, taps_term_q_s2
  };
  wire [AOA_TAP_W-1:0] taps_carry = {{(AOA_TAP_W - 1) {1'b0}}, taps_minus_s2};

  // add, or start the next period
  wire [AOA_TAP_W-1:0] taps_base_i = taps_cell_fresh ? {AOA_TAP_W{1'b0}} : taps_sum_i;
  wire [AOA_TAP_W-1:0] taps_base_q = taps_cell_fresh ? {AOA_TAP_W{1'b0}} : taps_sum_q;
  wire [AOA_TAP_W-1:0] taps_next_i = taps_base_i + taps_term_i + taps_carry;
  wire [AOA_TAP_W-1:0] taps_next_q = taps_base_q + taps_term_q + taps_carry;

  always @(posedge clk) begin
    taps_sum_i <= taps_next_i;
    taps_sum_q <= taps_next_q;
    if (taps_cell_close) taps_cell_hold <= {taps_next_q, taps_next_i};
  end

endmodule
