// Calibration sequence for the phase offset between the two receive chains.
// After a start we add the normalized path vector of every pushed frame with
// a usable status until K frames are counted. The sums are then normalized
// like P, their phase is taken through the angle unit's CORDIC between frames,
// and the offset is that phase less the expected one.

module sfu_aoa_cal #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    host_cal_start,
    host_cal_abort,
    cfg_cal_expect,
    cfg_cal_frames,

    cal_frame_push,
    cal_frame_status,
    cal_frame_x,
    cal_frame_y,

    cal_cordic_request,
    cal_cordic_grant,
    cal_cordic_x,
    cal_cordic_y,
    cal_phase_valid,
    cal_phase,

    aoa_cal_state,
    aoa_cal_count,
    aoa_cal_done,
    aoa_cal_offset
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_angle.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire host_cal_start;
  input wire host_cal_abort;
  input wire [AOA_PHASE_W-1:0] cfg_cal_expect;
  input wire [AOA_CAL_FRAMES_W-1:0] cfg_cal_frames;

  input wire cal_frame_push;
  input wire [RES_STATUS_W-1:0] cal_frame_status;
  input wire [AOA_NORM_W-1:0] cal_frame_x;
  input wire [AOA_NORM_W-1:0] cal_frame_y;

  output reg cal_cordic_request;
  input wire cal_cordic_grant;
  output reg [AOA_NORM_W-1:0] cal_cordic_x;
  output reg [AOA_NORM_W-1:0] cal_cordic_y;
  input wire cal_phase_valid;
  input wire [AOA_PHASE_W-1:0] cal_phase;

  output reg [1:0] aoa_cal_state;
  output reg [AOA_CAL_COUNT_W-1:0] aoa_cal_count;
  output reg aoa_cal_done;
  output reg [AOA_PHASE_W-1:0] aoa_cal_offset;

  localparam SUM_W = AOA_CAL_SUM_W;
  localparam LOW_W = AOA_NORM_W;
  localparam HIGH_W = SUM_W - LOW_W;

  // bit length of a sum's magnitude
  function [AOA_CAL_BITLEN_W-1:0] bit_length;
    input [SUM_W-1:0] value;
    integer b;
    begin
      bit_length = {AOA_CAL_BITLEN_W{1'b0}};
      for (b = 0; b < SUM_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[AOA_CAL_BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  reg [AOA_CAL_COUNT_W-1:0] cal_frames;
  reg [AOA_PHASE_W-1:0] cal_expect;
  reg [LOW_W-1:0] cal_sum_x_low;
  reg [LOW_W-1:0] cal_sum_y_low;
  reg [HIGH_W-1:0] cal_sum_x_high;
  reg [HIGH_W-1:0] cal_sum_y_high;

  // frame add, low halves done, high halves pending
  reg cal_add_s1;
  reg cal_last_s1;
  reg cal_carry_x_s1;
  reg cal_carry_y_s1;
  reg cal_negative_x_s1;
  reg cal_negative_y_s1;

  // normalization and phase of the sums
  reg cal_closing_s1;
  reg cal_closing_s2;
  reg cal_closing_s3;
  reg cal_waiting;
  reg [SUM_W-1:0] cal_magnitude_x_s2;
  reg [SUM_W-1:0] cal_magnitude_y_s2;
  reg [AOA_CAL_BITLEN_W-1:0] cal_shift_s3;

  wire cal_running = (aoa_cal_state == AOA_CAL_RUNNING);
  wire cal_usable = (cal_frame_status == AOA_ST_OK) || (cal_frame_status == AOA_ST_FIRST_TAP) ||
      (cal_frame_status == AOA_ST_OUTSIDE_SPAN);
  wire cal_counting = (aoa_cal_count != cal_frames);
  wire cal_count_frame = cal_frame_push && cal_usable && cal_counting;
  wire cal_last_frame = (aoa_cal_count + 1'b1 == cal_frames);

  wire signed [SUM_W-1:0] cal_sum_x = {cal_sum_x_high, cal_sum_x_low};
  wire signed [SUM_W-1:0] cal_sum_y = {cal_sum_y_high, cal_sum_y_low};
  wire [LOW_W:0] cal_low_x = {1'b0, cal_sum_x_low} + {1'b0, cal_frame_x};
  wire [LOW_W:0] cal_low_y = {1'b0, cal_sum_y_low} + {1'b0, cal_frame_y};
  // the frame value's sign extension and the low half's carry
  wire [HIGH_W-1:0] cal_high_x_addend = {HIGH_W{cal_negative_x_s1}} +
      {{(HIGH_W - 1) {1'b0}}, cal_carry_x_s1};
  wire [HIGH_W-1:0] cal_high_y_addend = {HIGH_W{cal_negative_y_s1}} +
      {{(HIGH_W - 1) {1'b0}}, cal_carry_y_s1};

  wire [AOA_CAL_BITLEN_W-1:0] cal_bit_length_s2 = bit_length(
      cal_magnitude_x_s2 | cal_magnitude_y_s2
  );
  wire [AOA_CAL_BITLEN_W-1:0] cal_keep = AOA_PHASE_KEEP[AOA_CAL_BITLEN_W-1:0];
  wire [AOA_CAL_BITLEN_W-1:0] cal_excess_s2 = cal_bit_length_s2 - cal_keep;
  // once shifted, the bits above the normalized width copy the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] cal_scaled_x_s3 = cal_sum_x >>> cal_shift_s3;
  wire [SUM_W-1:0] cal_scaled_y_s3 = cal_sum_y >>> cal_shift_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_cal_state <= AOA_CAL_IDLE;
      aoa_cal_count <= {AOA_CAL_COUNT_W{1'b0}};
      aoa_cal_done <= 1'b0;
      aoa_cal_offset <= {AOA_PHASE_W{1'b0}};
      cal_frames <= {AOA_CAL_COUNT_W{1'b0}};
      cal_expect <= {AOA_PHASE_W{1'b0}};
      cal_sum_x_low <= {LOW_W{1'b0}};
      cal_sum_y_low <= {LOW_W{1'b0}};
      cal_sum_x_high <= {HIGH_W{1'b0}};
      cal_sum_y_high <= {HIGH_W{1'b0}};
      cal_add_s1 <= 1'b0;
      cal_last_s1 <= 1'b0;
      cal_carry_x_s1 <= 1'b0;
      cal_carry_y_s1 <= 1'b0;
      cal_negative_x_s1 <= 1'b0;
      cal_negative_y_s1 <= 1'b0;
      cal_closing_s1 <= 1'b0;
      cal_closing_s2 <= 1'b0;
      cal_closing_s3 <= 1'b0;
      cal_waiting <= 1'b0;
      cal_cordic_request <= 1'b0;
    end else begin
      aoa_cal_done <= 1'b0;
      cal_add_s1 <= 1'b0;
      cal_last_s1 <= 1'b0;
      cal_closing_s1 <= cal_last_s1;
      cal_closing_s2 <= cal_closing_s1;
      cal_closing_s3 <= cal_closing_s2;

      if (host_cal_abort) begin
        // an abort of a sequence that is not running changes nothing
        if (cal_running) begin
          aoa_cal_state <= AOA_CAL_ABORTED;
          cal_closing_s1 <= 1'b0;
          cal_closing_s2 <= 1'b0;
          cal_closing_s3 <= 1'b0;
          cal_waiting <= 1'b0;
          cal_cordic_request <= 1'b0;
        end
      end else if (host_cal_start) begin
        aoa_cal_state <= AOA_CAL_RUNNING;
        aoa_cal_count <= {AOA_CAL_COUNT_W{1'b0}};
        cal_frames <= (cfg_cal_frames == {AOA_CAL_FRAMES_W{1'b0}}) ?
            {1'b1, {AOA_CAL_FRAMES_W{1'b0}}} : {1'b0, cfg_cal_frames};
        cal_expect <= cfg_cal_expect;
        cal_sum_x_low <= {LOW_W{1'b0}};
        cal_sum_y_low <= {LOW_W{1'b0}};
        cal_sum_x_high <= {HIGH_W{1'b0}};
        cal_sum_y_high <= {HIGH_W{1'b0}};
        cal_closing_s1 <= 1'b0;
        cal_closing_s2 <= 1'b0;
        cal_closing_s3 <= 1'b0;
        cal_waiting <= 1'b0;
        cal_cordic_request <= 1'b0;
      end else if (cal_running) begin
        if (cal_count_frame) begin
          aoa_cal_count <= aoa_cal_count + 1'b1;
          cal_sum_x_low <= cal_low_x[LOW_W-1:0];
          cal_sum_y_low <= cal_low_y[LOW_W-1:0];
          cal_add_s1 <= 1'b1;
          cal_last_s1 <= cal_last_frame;
          cal_carry_x_s1 <= cal_low_x[LOW_W];
          cal_carry_y_s1 <= cal_low_y[LOW_W];
          cal_negative_x_s1 <= cal_frame_x[AOA_NORM_W-1];
          cal_negative_y_s1 <= cal_frame_y[AOA_NORM_W-1];
        end

        // The high halves take the low halves' carries a cycle later, to
        // keep the 25-bit carry chain out of one cycle.
        if (cal_add_s1) begin
          cal_sum_x_high <= cal_sum_x_high + cal_high_x_addend;
          cal_sum_y_high <= cal_sum_y_high + cal_high_y_addend;
        end

        // the CORDIC is shared, so the sums wait for a free cycle
        if (cal_closing_s3) begin
          cal_cordic_request <= 1'b1;
        end
        if (cal_cordic_request && cal_cordic_grant) begin
          cal_cordic_request <= 1'b0;
          cal_waiting <= 1'b1;
        end

        if (cal_waiting && cal_phase_valid) begin
          cal_waiting <= 1'b0;
          aoa_cal_state <= AOA_CAL_DONE;
          aoa_cal_done <= 1'b1;
          aoa_cal_offset <= cal_phase - cal_expect;
        end
      end
    end
  end

  // normalization of the sums
  always @(posedge clk) begin
    cal_magnitude_x_s2 <= cal_sum_x[SUM_W-1] ? -cal_sum_x : cal_sum_x;
    cal_magnitude_y_s2 <= cal_sum_y[SUM_W-1] ? -cal_sum_y : cal_sum_y;
    cal_shift_s3 <= (cal_bit_length_s2 > cal_keep) ? cal_excess_s2 : {AOA_CAL_BITLEN_W{1'b0}};
    if (cal_closing_s3) begin
      cal_cordic_x <= cal_scaled_x_s3[AOA_NORM_W-1:0];
      cal_cordic_y <= cal_scaled_y_s3[AOA_NORM_W-1:0];
    end
  end

endmodule
