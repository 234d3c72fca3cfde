// Mean slip per symbol in time units, rounded half away from zero.
// We divide the magnitude of slip_sum * 64 by the accumulated count one
// quotient bit per cycle, decide the rounding on the remainder, and add it
// with the sign a cycle later.

module sfu_tsu_div #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    tsu_div_start,
    tsu_div_slip_sum,
    tsu_div_count,

    tsu_div_done,
    tsu_div_mean
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_tsu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire tsu_div_start;
  input wire [SLIP_SUM_W-1:0] tsu_div_slip_sum;
  input wire [SYM_COUNT_W-1:0] tsu_div_count;

  output reg tsu_div_done;
  output reg [SLIP_SCALED_W:0] tsu_div_mean;

  localparam REM_W = SYM_COUNT_W + 1;

  reg tsu_div_busy;
  reg [DIV_COUNT_W-1:0] tsu_div_steps;
  reg tsu_div_negative;
  reg [SYM_COUNT_W-1:0] tsu_div_divisor;
  reg [SLIP_SCALED_W-1:0] tsu_div_shift;
  reg [SLIP_SCALED_W-1:0] tsu_div_quotient;
  reg [REM_W-1:0] tsu_div_rem;
  reg tsu_div_signing;
  reg [SLIP_SCALED_W-1:0] tsu_div_magnitude;
  reg tsu_div_round;

  wire [SLIP_SUM_W-1:0] tsu_div_slip_abs;
  wire [REM_W-1:0] tsu_div_trial;
  wire [REM_W-1:0] tsu_div_diff;
  wire tsu_div_fits;
  wire tsu_div_round_up;

  // magnitude of the signed slip sum, -2^15 included
  assign tsu_div_slip_abs = tsu_div_slip_sum[SLIP_SUM_W-1] ? (~tsu_div_slip_sum + 1'b1) :
      tsu_div_slip_sum;

  // restoring step
  assign tsu_div_trial = {tsu_div_rem[REM_W-2:0], tsu_div_shift[SLIP_SCALED_W-1]};
  assign tsu_div_diff = tsu_div_trial - {1'b0, tsu_div_divisor};
  assign tsu_div_fits = (tsu_div_trial >= {1'b0, tsu_div_divisor});

  // round half away from zero on the magnitude
  assign tsu_div_round_up = ({tsu_div_rem, 1'b0} >= {2'b00, tsu_div_divisor});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_div_busy <= 1'b0;
      tsu_div_steps <= {DIV_COUNT_W{1'b0}};
      tsu_div_negative <= 1'b0;
      tsu_div_divisor <= {SYM_COUNT_W{1'b0}};
      tsu_div_shift <= {SLIP_SCALED_W{1'b0}};
      tsu_div_quotient <= {SLIP_SCALED_W{1'b0}};
      tsu_div_rem <= {REM_W{1'b0}};
      tsu_div_done <= 1'b0;
      tsu_div_mean <= {(SLIP_SCALED_W + 1) {1'b0}};
      tsu_div_signing <= 1'b0;
      tsu_div_magnitude <= {SLIP_SCALED_W{1'b0}};
      tsu_div_round <= 1'b0;
    end else begin
      tsu_div_done <= 1'b0;
      tsu_div_signing <= 1'b0;

      // The rounding is added with the sign a cycle after it is decided,
      // because the compare, the increment and the negation in one cycle
      // came within about 200 ps of the clock in synthesis. A negative mean
      // is -(q + r), which is ~q + 1 - r.
      if (tsu_div_signing) begin
        tsu_div_done <= 1'b1;
        tsu_div_mean <= tsu_div_negative ?
            (~{1'b0, tsu_div_magnitude} + {{SLIP_SCALED_W{1'b0}}, ~tsu_div_round}) :
            ({1'b0, tsu_div_magnitude} + {{SLIP_SCALED_W{1'b0}}, tsu_div_round});
      end

      if (tsu_div_start) begin
        tsu_div_busy <= 1'b1;
        tsu_div_steps <= SLIP_SCALED_W[DIV_COUNT_W-1:0];
        tsu_div_negative <= tsu_div_slip_sum[SLIP_SUM_W-1];
        tsu_div_divisor <= tsu_div_count;
        tsu_div_shift <= {tsu_div_slip_abs, {TIME_FRAC_W{1'b0}}};
        tsu_div_quotient <= {SLIP_SCALED_W{1'b0}};
        tsu_div_rem <= {REM_W{1'b0}};
      end else if (tsu_div_busy) begin
        if (tsu_div_steps != {DIV_COUNT_W{1'b0}}) begin
          // one quotient bit
          tsu_div_steps <= tsu_div_steps - 1'b1;
          tsu_div_shift <= {tsu_div_shift[SLIP_SCALED_W-2:0], 1'b0};
          tsu_div_quotient <= {tsu_div_quotient[SLIP_SCALED_W-2:0], tsu_div_fits};
          tsu_div_rem <= tsu_div_fits ? tsu_div_diff : tsu_div_trial;
        end else begin
          // round
          tsu_div_busy <= 1'b0;
          tsu_div_signing <= 1'b1;
          // a zero count never comes with a good frame, and gives a zero mean
          if (tsu_div_divisor == {SYM_COUNT_W{1'b0}}) begin
            tsu_div_magnitude <= {SLIP_SCALED_W{1'b0}};
            tsu_div_round <= 1'b0;
          end else begin
            tsu_div_magnitude <= tsu_div_quotient;
            tsu_div_round <= tsu_div_round_up;
          end
        end
      end
    end
  end

endmodule
