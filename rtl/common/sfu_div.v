// Radix-4 restoring divider, two quotient bits every two cycles.
// After a start we wait two cycles for 3d, which the pool forms once for
// all its dividers, then run STEPS steps. The first cycle of a step
// subtracts d, 2d and 3d from the low 24 bits of the shifted partial
// remainder, the second finishes the high bits and picks the digit. One
// digit more than the quotient needs is run, so a quotient that does not
// fit in QUOT_W bits shows up in its top bits and sets div_overflow.

module sfu_div #(
    parameter NUM_W  = 76,
    parameter DEN_W  = 35,
    parameter QUOT_W = 23
) (
    input wire clk,
    input wire rst_n,
    input wire div_start,
    input wire [NUM_W-1:0] div_numerator,
    input wire [DEN_W-1:0] div_denominator,
    input wire [DEN_W+1:0] div_triple_in,
    output wire div_busy,
    output reg div_done,
    output wire [QUOT_W-1:0] div_quotient,
    output reg div_overflow
);

  localparam STEPS = QUOT_W / 2 + 1;
  localparam SHIFT_W = 2 * STEPS;
  localparam EXT_W = ((NUM_W > SHIFT_W + DEN_W) ? NUM_W : SHIFT_W + DEN_W) + 1;
  localparam PART_W = DEN_W + 2;
  localparam CHUNK_W = (PART_W > 30) ? 24 : PART_W - PART_W / 3;
  localparam HIGH_W = PART_W - CHUNK_W;
  localparam STEP_W = (STEPS < 8) ? 3 : (STEPS < 16) ? 4 : (STEPS < 32) ? 5 : (STEPS < 64) ? 6 : 7;
  localparam integer LAST_STEP_VALUE = STEPS;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];

  // state
  reg div_running;
  reg div_phase;
  reg [STEP_W-1:0] div_step;
  reg [DEN_W-1:0] div_divisor;
  reg [PART_W-1:0] div_triple;
  reg [DEN_W-1:0] div_partial;
  reg div_head_high;
  // Numerator bits leave at the top while quotient digits enter at the
  // bottom, so after the last step the register holds the quotient.
  reg [SHIFT_W-1:0] div_bits;

  // low chunk of each candidate, with its carry
  reg [CHUNK_W:0] div_low_s1[1:3];

  wire [EXT_W-1:0] div_numerator_ext = {{(EXT_W - NUM_W) {1'b0}}, div_numerator};
  wire div_preparing = div_step == {STEP_W{1'b0}};
  wire [PART_W-1:0] div_shifted = {div_partial, div_bits[SHIFT_W-1-:2]};

  // d, 2d and 3d, inverted
  wire [PART_W-1:0] div_multiple_inv[1:3];
  assign div_multiple_inv[1] = ~{2'b00, div_divisor};
  assign div_multiple_inv[2] = ~{1'b0, div_divisor, 1'b0};
  assign div_multiple_inv[3] = ~div_triple;

  // high chunk and compare
  wire [HIGH_W:0] div_high[1:3];
  wire [PART_W-1:0] div_difference[1:3];
  wire [3:1] div_ge;

  genvar j;
  generate
    for (j = 1; j <= 3; j = j + 1) begin : g_candidate
      assign div_high[j] = {1'b0, div_shifted[PART_W-1:CHUNK_W]} +
          {1'b0, div_multiple_inv[j][PART_W-1:CHUNK_W]} + {{HIGH_W{1'b0}}, div_low_s1[j][CHUNK_W]};
      assign div_difference[j] = {div_high[j][HIGH_W-1:0], div_low_s1[j][CHUNK_W-1:0]};
      assign div_ge[j] = div_high[j][HIGH_W];
    end
  endgenerate

  // digit and remainder
  wire [1:0] div_digit = div_ge[3] ? 2'd3 : div_ge[2] ? 2'd2 : div_ge[1] ? 2'd1 : 2'd0;
  // The remainder of a valid step is below d, so its top bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [PART_W-1:0] div_remainder = div_ge[3] ? div_difference[3] : div_ge[2] ? div_difference[2] :
      div_ge[1] ? div_difference[1] : div_shifted;
  // verilator lint_on UNUSEDSIGNAL
  wire [SHIFT_W-1:0] div_bits_next = {div_bits[SHIFT_W-3:0], div_digit};

  assign div_busy = div_running;
  assign div_quotient = div_bits[QUOT_W-1:0];

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_running <= 1'b0;
      div_phase <= 1'b0;
      div_step <= {STEP_W{1'b0}};
      div_done <= 1'b0;
    end else begin
      div_done <= 1'b0;
      if (div_start) begin
        div_running <= 1'b1;
        div_phase <= 1'b0;
        div_step <= {STEP_W{1'b0}};
      end else if (div_running) begin
        div_phase <= ~div_phase;
        if (div_phase) begin
          div_step <= div_step + 1'b1;
          if (div_step == LAST_STEP) begin
            div_running <= 1'b0;
            div_done <= 1'b1;
          end
        end
      end
    end
  end

  // low chunks
  integer c;
  always @(posedge clk) begin
    if (div_running && !div_phase) begin
      for (c = 1; c <= 3; c = c + 1) begin
        div_low_s1[c] <= {1'b0, div_shifted[CHUNK_W-1:0]} + {1'b0, div_multiple_inv[c][CHUNK_W-1:0]} +
            {{CHUNK_W{1'b0}}, 1'b1};
      end
    end
  end

  // load, take 3d, then one digit per step
  always @(posedge clk) begin
    if (div_start) begin
      div_divisor <= div_denominator;
      div_partial <= div_numerator_ext[SHIFT_W+:DEN_W];
      div_bits <= div_numerator_ext[SHIFT_W-1:0];
      div_head_high <= |div_numerator_ext[EXT_W-1:SHIFT_W+DEN_W];
    end else if (div_running && div_phase) begin
      if (div_preparing) begin
        div_triple <= div_triple_in;
      end else begin
        div_partial <= div_remainder[DEN_W-1:0];
        div_bits <= div_bits_next;
        if (div_step == LAST_STEP) begin
          div_overflow <= div_head_high || |div_bits_next[SHIFT_W-1:QUOT_W];
        end
      end
    end
  end

endmodule
