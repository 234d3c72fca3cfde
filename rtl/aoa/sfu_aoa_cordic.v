// Pipelined vectoring CORDIC for the phase of a normalized vector.
// The first stage turns a vector with negative x by half a turn, then each of
// the fourteen stages turns it towards the x axis by the next table angle and
// adds that angle to z, which wraps at one turn. A tag rides along with the
// valid, so the angle unit and the calibration can share the pipe.

module sfu_aoa_cordic #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter CORDIC_TAG_W = 1
) (
    clk,
    rst_n,

    cordic_in_valid,
    cordic_in_tag,
    cordic_in_x,
    cordic_in_y,

    cordic_out_valid,
    cordic_out_tag,
    cordic_out_phase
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

  input wire cordic_in_valid;
  input wire [CORDIC_TAG_W-1:0] cordic_in_tag;
  input wire [AOA_NORM_W-1:0] cordic_in_x;
  input wire [AOA_NORM_W-1:0] cordic_in_y;

  output wire cordic_out_valid;
  output wire [CORDIC_TAG_W-1:0] cordic_out_tag;
  output wire [AOA_PHASE_W-1:0] cordic_out_phase;

  localparam STEPS = AOA_CORDIC_STEPS;

  // angle of stage i in units of 2^-16 turn
  function [AOA_PHASE_W-1:0] cordic_angle;
    input integer i;
    begin
      case (i)
        0: cordic_angle = 16'd8192;
        1: cordic_angle = 16'd4836;
        2: cordic_angle = 16'd2555;
        3: cordic_angle = 16'd1297;
        4: cordic_angle = 16'd651;
        5: cordic_angle = 16'd326;
        6: cordic_angle = 16'd163;
        7: cordic_angle = 16'd81;
        8: cordic_angle = 16'd41;
        9: cordic_angle = 16'd20;
        10: cordic_angle = 16'd10;
        11: cordic_angle = 16'd5;
        12: cordic_angle = 16'd3;
        13: cordic_angle = 16'd1;
        default: cordic_angle = 16'd0;
      endcase
    end
  endfunction

  // stage s holds the vector after the half turn and s micro-rotations
  reg [STEPS:0] cordic_valid_s;
  reg [CORDIC_TAG_W-1:0] cordic_tag_s[0:STEPS];
  reg signed [AOA_CORDIC_W-1:0] cordic_x_s[0:STEPS];
  reg signed [AOA_CORDIC_W-1:0] cordic_y_s[0:STEPS];
  reg [AOA_PHASE_W-1:0] cordic_z_s[0:STEPS];

  wire signed [AOA_CORDIC_W-1:0] cordic_in_x_wide = {
    {(AOA_CORDIC_W - AOA_NORM_W) {cordic_in_x[AOA_NORM_W-1]}}, cordic_in_x
  };
  wire signed [AOA_CORDIC_W-1:0] cordic_in_y_wide = {
    {(AOA_CORDIC_W - AOA_NORM_W) {cordic_in_y[AOA_NORM_W-1]}}, cordic_in_y
  };
  wire cordic_in_left = cordic_in_x[AOA_NORM_W-1];

  assign cordic_out_valid = cordic_valid_s[STEPS];
  assign cordic_out_tag   = cordic_tag_s[STEPS];
  assign cordic_out_phase = cordic_z_s[STEPS];

  // valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_s <= {(STEPS + 1) {1'b0}};
    end else begin
      cordic_valid_s <= {cordic_valid_s[STEPS-1:0], cordic_in_valid};
    end
  end

  // half turn, then the micro-rotations
  integer s;
  always @(posedge clk) begin
    cordic_tag_s[0] <= cordic_in_tag;
    cordic_x_s[0]   <= cordic_in_left ? -cordic_in_x_wide : cordic_in_x_wide;
    cordic_y_s[0]   <= cordic_in_left ? -cordic_in_y_wide : cordic_in_y_wide;
    cordic_z_s[0]   <= cordic_in_left ? AOA_HALF_TURN : {AOA_PHASE_W{1'b0}};

    for (s = 0; s < STEPS; s = s + 1) begin
      cordic_tag_s[s+1] <= cordic_tag_s[s];
      if (!cordic_y_s[s][AOA_CORDIC_W-1]) begin
        cordic_x_s[s+1] <= cordic_x_s[s] + (cordic_y_s[s] >>> s);
        cordic_y_s[s+1] <= cordic_y_s[s] - (cordic_x_s[s] >>> s);
        cordic_z_s[s+1] <= cordic_z_s[s] + cordic_angle(s);
      end else begin
        cordic_x_s[s+1] <= cordic_x_s[s] - (cordic_y_s[s] >>> s);
        cordic_y_s[s+1] <= cordic_y_s[s] + (cordic_x_s[s] >>> s);
        cordic_z_s[s+1] <= cordic_z_s[s] - cordic_angle(s);
      end
    end
  end

endmodule
