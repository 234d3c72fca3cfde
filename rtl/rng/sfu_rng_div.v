// Multi-cycle restoring divider, one quotient bit every two cycles
// We first check that the quotient fits in QUOT_W bits (overflow), then
// produce one quotient bit per step. A step splits the compare-subtract of
// the partial remainder in two cycles: the first adds the 24-bit low chunk
// and both variants of the high chunk, the second selects. The quotient is
// held after div_done until the next start.

module sfu_rng_div #(
    parameter NUM_W  = 76,
    parameter DEN_W  = 35,
    parameter QUOT_W = 23
) (
    input wire clk,
    input wire rst_n,
    input wire div_start,
    input wire [NUM_W-1:0] div_numerator,
    input wire [DEN_W-1:0] div_denominator,
    output reg div_done,
    output reg [QUOT_W-1:0] div_quotient,
    output reg div_overflow
);

  localparam REM_W = DEN_W + 1;
  localparam LOW_W = 24;
  localparam HIGH_W = REM_W - LOW_W;
  localparam HEAD_W = NUM_W - QUOT_W;
  localparam STEP_W = 7;
  localparam integer LAST_STEP_VALUE = QUOT_W;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];

  reg div_running;
  reg div_phase;
  reg [STEP_W-1:0] div_step;
  reg [DEN_W-1:0] div_divisor;
  reg [REM_W-1:0] div_partial;
  reg [QUOT_W-1:0] div_low_bits;
  reg div_head_high;
  reg [LOW_W:0] div_low_diff;
  reg [HIGH_W:0] div_high_diff_zero;
  reg [HIGH_W:0] div_high_diff_one;

  wire [HEAD_W-1:0] numerator_head = div_numerator[NUM_W-1:QUOT_W];
  wire [REM_W-1:0] divisor_inv = ~{1'b0, div_divisor};
  wire [HIGH_W:0] high_diff = div_low_diff[LOW_W] ? div_high_diff_one : div_high_diff_zero;
  wire remainder_ge = high_diff[HIGH_W];
  // The difference is kept only when it is below the divisor, so its top bit
  // is always zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [REM_W-1:0] difference = {high_diff[HIGH_W-1:0], div_low_diff[LOW_W-1:0]};
  // verilator lint_on UNUSEDSIGNAL
  wire [DEN_W-1:0] remainder_next = (remainder_ge && div_step != 0) ? difference[DEN_W-1:0] :
      div_partial[DEN_W-1:0];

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

  // datapath
  always @(posedge clk) begin
    if (div_start) begin
      div_divisor   <= div_denominator;
      div_partial   <= {1'b0, numerator_head[DEN_W-1:0]};
      div_low_bits  <= div_numerator[QUOT_W-1:0];
      div_head_high <= |numerator_head[HEAD_W-1:DEN_W];
      div_overflow  <= 1'b0;
    end else if (div_running && !div_phase) begin
      // compare-subtract, first half
      div_low_diff <= {1'b0, div_partial[LOW_W-1:0]} + {1'b0, divisor_inv[LOW_W-1:0]} + 1'b1;
      div_high_diff_zero <= {1'b0, div_partial[REM_W-1:LOW_W]} + {1'b0, divisor_inv[REM_W-1:LOW_W]};
      div_high_diff_one <= {1'b0, div_partial[REM_W-1:LOW_W]} + {1'b0, divisor_inv[REM_W-1:LOW_W]} +
          1'b1;
    end else if (div_running) begin
      // select, record the bit, shift in the next numerator bit
      if (div_step == 0) begin
        div_overflow <= div_head_high | remainder_ge;
      end else begin
        div_quotient <= {div_quotient[QUOT_W-2:0], remainder_ge};
      end
      div_partial  <= {remainder_next, div_low_bits[QUOT_W-1]};
      div_low_bits <= {div_low_bits[QUOT_W-2:0], 1'b0};
    end
  end

endmodule
