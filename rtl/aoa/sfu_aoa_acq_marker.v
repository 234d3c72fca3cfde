// Drift, carrier rotation and marker test of the angle-of-arrival acquisition.
// When the carrier estimate is out we scale its step into the drift per symbol
// and look up the cosine and sine of the carrier step per symbol. Every later
// pair product is turned back by that step before the marker test, because
// nothing ahead of this unit removes the carrier.

module sfu_aoa_acq_marker #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,
    aoa_acq_restart,
    cfg_drift_ratio,
    acq_cfo_done,
    acq_cfo_step,
    acq_cfo_dot_valid,
    acq_cfo_dot_re,
    acq_cfo_dot_im,
    acq_cfo_marker_limit,
    aoa_acq_estimated,
    aoa_acq_drift_estimate,
    aoa_acq_decide,
    aoa_acq_decide_marker
);

  // sfu_derived.vh sizes the baseband's accumulator words from ACC_WIDTH,
  // which this block does not have.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  `include "sfu_fe.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire aoa_acq_restart;
  input wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  input wire acq_cfo_done;
  // The step stays within 20 bits for N of 256 or more.
  // verilator lint_off UNUSEDSIGNAL
  input wire [NCO_W-1:0] acq_cfo_step;
  // verilator lint_on UNUSEDSIGNAL
  input wire acq_cfo_dot_valid;
  input wire [ACQ_PROD_W-1:0] acq_cfo_dot_re;
  input wire [ACQ_PROD_W-1:0] acq_cfo_dot_im;
  input wire [ACQ_PROD_W:0] acq_cfo_marker_limit;
  output reg aoa_acq_estimated;
  output reg signed [ACQ_DRIFT_W-1:0] aoa_acq_drift_estimate;
  output reg aoa_acq_decide;
  output reg aoa_acq_decide_marker;

  localparam ANGLE_LSB = 18 - LOG2N;
  localparam [FE_ROM_ADDR_W-1:0] QUARTER = 1 << FE_ROM_INDEX_W;
  localparam ROT_W = FE_ROM_VALUE_W + 1;
  localparam TERM_W = ACQ_PROD_W + ROT_W;
  localparam TEST_W = TERM_W + 2;

  // estimate sequence
  reg [3:0] aoa_est_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_est_pipe <= 4'd0;
      aoa_acq_estimated <= 1'b0;
    end else if (aoa_acq_restart) begin
      aoa_est_pipe <= 4'd0;
      aoa_acq_estimated <= 1'b0;
    end else begin
      aoa_est_pipe <= {aoa_est_pipe[2:0], acq_cfo_done};
      if (aoa_est_pipe[3]) begin
        aoa_acq_estimated <= 1'b1;
      end
    end
  end

  // drift per symbol, 2^-24 samples
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] aoa_drift_product;

  sfu_acq_mul #(
      .A_W(ACQ_STEP_W),
      .B_W(DRIFT_RATIO_W + 1)
  ) u_drift_mul (
      .clk(clk),
      .acq_mul_a(acq_cfo_step[ACQ_STEP_W-1:0]),
      .acq_mul_b({1'b0, cfg_drift_ratio}),
      .acq_mul_product(aoa_drift_product)
  );

  // The drift stays under half a sample, so the bits above the residual are sign copies.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] aoa_drift_scaled = aoa_drift_product >>> ACQ_DRIFT_SHIFT;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_acq_drift_estimate <= {ACQ_DRIFT_W{1'b0}};
    end else if (aoa_est_pipe[3]) begin
      aoa_acq_drift_estimate <= aoa_drift_scaled[ACQ_DRIFT_W-1:0];
    end
  end

  // carrier step per symbol on the sine table
  // The step per sample times N is the step per symbol in turns. We round it
  // to 2^-10 turn for the front end's quarter-wave table of round(2^11 sin),
  // which leaves the rotation at most 0.18 degrees off, and the test below is
  // exact arithmetic on the table values.
  reg [FE_ANGLE_W-1:0] aoa_angle;
  reg [FE_ROM_VALUE_W-1:0] aoa_sine;
  reg [FE_ROM_VALUE_W-1:0] aoa_cosine;
  reg signed [ROT_W-1:0] aoa_rot_cos;
  reg signed [ROT_W-1:0] aoa_rot_sin;
  wire [FE_ROM_VALUE_W-1:0] aoa_rom_value;
  wire [FE_ROM_ADDR_W-1:0] aoa_sine_addr = {1'b0, aoa_angle[FE_ROM_INDEX_W-1:0]};
  wire [FE_ROM_ADDR_W-1:0] aoa_rom_addr = aoa_est_pipe[1] ? QUARTER - aoa_sine_addr : aoa_sine_addr;
  wire [1:0] aoa_quadrant = aoa_angle[FE_ANGLE_W-1:FE_ROM_INDEX_W];
  wire signed [ROT_W-1:0] aoa_sine_ext = {1'b0, aoa_sine};
  wire signed [ROT_W-1:0] aoa_cosine_ext = {1'b0, aoa_cosine};

  sfu_fe_sine_rom u_sine_rom (
      .fe_rom_addr (aoa_rom_addr),
      .fe_rom_value(aoa_rom_value)
  );

  // one lookup a cycle, sine first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_angle <= {FE_ANGLE_W{1'b0}};
      aoa_sine <= {FE_ROM_VALUE_W{1'b0}};
      aoa_cosine <= {FE_ROM_VALUE_W{1'b0}};
      aoa_rot_cos <= {ROT_W{1'b0}};
      aoa_rot_sin <= {ROT_W{1'b0}};
    end else begin
      if (acq_cfo_done) begin
        aoa_angle <= acq_cfo_step[ANGLE_LSB+FE_ANGLE_W-1:ANGLE_LSB] +
            {{(FE_ANGLE_W - 1) {1'b0}}, acq_cfo_step[ANGLE_LSB-1]};
      end
      if (aoa_est_pipe[0]) begin
        aoa_sine <= aoa_rom_value;
      end
      if (aoa_est_pipe[1]) begin
        aoa_cosine <= aoa_rom_value;
      end
      if (aoa_est_pipe[2]) begin
        case (aoa_quadrant)
          2'd0: begin
            aoa_rot_cos <= aoa_cosine_ext;
            aoa_rot_sin <= aoa_sine_ext;
          end
          2'd1: begin
            aoa_rot_cos <= -aoa_sine_ext;
            aoa_rot_sin <= aoa_cosine_ext;
          end
          2'd2: begin
            aoa_rot_cos <= -aoa_cosine_ext;
            aoa_rot_sin <= -aoa_sine_ext;
          end
          default: begin
            aoa_rot_cos <= aoa_sine_ext;
            aoa_rot_sin <= -aoa_cosine_ext;
          end
        endcase
      end
    end
  end

  // Re(p e^-i phi) = Re(p) cos + Im(p) sin
  wire signed [TERM_W-1:0] aoa_re_cos;
  wire signed [TERM_W-1:0] aoa_im_sin;

  sfu_acq_mul #(
      .A_W(ACQ_PROD_W),
      .B_W(ROT_W)
  ) u_mul_re_cos (
      .clk(clk),
      .acq_mul_a(acq_cfo_dot_re),
      .acq_mul_b(aoa_rot_cos),
      .acq_mul_product(aoa_re_cos)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_W),
      .B_W(ROT_W)
  ) u_mul_im_sin (
      .clk(clk),
      .acq_mul_a(acq_cfo_dot_im),
      .acq_mul_b(aoa_rot_sin),
      .acq_mul_product(aoa_im_sin)
  );

  // The limit moves to the current pick three cycles after the pair, so we
  // hold it here for the products.
  reg [ACQ_PROD_W:0] aoa_limit_held;
  reg aoa_test_armed;
  reg [3:0] aoa_dot_pipe;

  always @(posedge clk) begin
    if (acq_cfo_dot_valid) begin
      aoa_limit_held <= acq_cfo_marker_limit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_dot_pipe   <= 4'd0;
      aoa_test_armed <= 1'b0;
    end else if (aoa_acq_restart) begin
      aoa_dot_pipe   <= 4'd0;
      aoa_test_armed <= 1'b0;
    end else begin
      aoa_dot_pipe <= {aoa_dot_pipe[2:0], acq_cfo_dot_valid};
      if (acq_cfo_dot_valid) begin
        aoa_test_armed <= aoa_acq_estimated;
      end
    end
  end

  // sign of the three-term sum, one carry-save level and one add
  wire [TEST_W-1:0] aoa_term_a = {{2{aoa_re_cos[TERM_W-1]}}, aoa_re_cos};
  wire [TEST_W-1:0] aoa_term_b = {{2{aoa_im_sin[TERM_W-1]}}, aoa_im_sin};
  wire [TEST_W-1:0] aoa_term_c = {
    {(TEST_W - ACQ_PROD_W - 1 - FE_COEF_FRAC_W) {1'b0}}, aoa_limit_held, {FE_COEF_FRAC_W{1'b0}}
  };
  wire [TEST_W-1:0] aoa_save_sum = aoa_term_a ^ aoa_term_b ^ aoa_term_c;
  wire [TEST_W-1:0] aoa_save_carry = {
    (aoa_term_a[TEST_W-2:0] & aoa_term_b[TEST_W-2:0]) |
    (aoa_term_a[TEST_W-2:0] & aoa_term_c[TEST_W-2:0]) |
    (aoa_term_b[TEST_W-2:0] & aoa_term_c[TEST_W-2:0]),
    1'b0
  };
  // verilator lint_off UNUSEDSIGNAL
  wire [TEST_W-1:0] aoa_test_sum;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_add #(
      .WIDTH(TEST_W)
  ) u_add_test (
      .acq_add_a(aoa_save_sum),
      .acq_add_b(aoa_save_carry),
      .acq_add_carry(1'b0),
      .acq_add_sum(aoa_test_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_acq_decide <= 1'b0;
      aoa_acq_decide_marker <= 1'b0;
    end else begin
      aoa_acq_decide <= aoa_dot_pipe[3] && !aoa_acq_restart;
      aoa_acq_decide_marker <= aoa_dot_pipe[3] && aoa_test_armed && aoa_test_sum[TEST_W-1];
    end
  end

endmodule
