// Calibrated phase, span clamp and table interpolation.
// The raw phase less the offset gives psi, which is clamped to the span and
// offset by half a turn to index the 65-entry table. The angle is the entry
// below plus the slope times the ten fraction bits, shifted back down. The
// slope is multiplied by four pieces of the fraction, which are then joined
// in two stages.

module sfu_aoa_angle_map #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    map_start,
    map_abort,
    map_raw,
    cfg_offset,
    cfg_span_lo,
    cfg_span_hi,
    cfg_table,

    map_done,
    map_phase,
    map_angle,
    map_outside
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

  input wire map_start;
  input wire map_abort;
  input wire [AOA_PHASE_W-1:0] map_raw;
  input wire [AOA_PHASE_W-1:0] cfg_offset;
  input wire [AOA_PHASE_W-1:0] cfg_span_lo;
  input wire [AOA_PHASE_W-1:0] cfg_span_hi;
  input wire [AOA_TABLE_W-1:0] cfg_table;

  output reg map_done;
  output reg [AOA_PHASE_W-1:0] map_phase;
  output reg [AOA_ANGLE_W-1:0] map_angle;
  output reg map_outside;

  localparam DIFF_W = AOA_ANGLE_W + 1;
  localparam FRACTION_W = AOA_TABLE_FRAC_W;
  localparam HALF_FRACTION_W = FRACTION_W / 2;
  localparam LOW_PIECE_W = 3;
  localparam HIGH_PIECE_W = HALF_FRACTION_W - LOW_PIECE_W;
  localparam LOW_PRODUCT_W = DIFF_W + LOW_PIECE_W;
  localparam HIGH_PRODUCT_W = DIFF_W + HIGH_PIECE_W;
  localparam PARTIAL_W = DIFF_W + HALF_FRACTION_W;
  localparam INTERP_W = AOA_INTERP_W;
  localparam MAP_STAGES = 7;

  reg [MAP_STAGES-1:0] map_valid;

  reg signed [AOA_PHASE_W-1:0] map_phase_s1;
  reg signed [AOA_PHASE_W-1:0] map_lo_s1;
  reg signed [AOA_PHASE_W-1:0] map_hi_s1;

  reg [AOA_PHASE_W-1:0] map_phase_s2;
  reg [AOA_PHASE_W-1:0] map_clamped_s2;
  reg map_outside_s2;

  reg [AOA_PHASE_W-1:0] map_phase_s3;
  reg map_outside_s3;
  reg signed [AOA_ANGLE_W-1:0] map_below_s3;
  reg signed [AOA_ANGLE_W-1:0] map_above_s3;
  reg [FRACTION_W-1:0] map_fraction_s3;

  reg [AOA_PHASE_W-1:0] map_phase_s4;
  reg map_outside_s4;
  reg [AOA_ANGLE_W-1:0] map_below_s4;
  reg signed [DIFF_W-1:0] map_slope_s4;
  reg [FRACTION_W-1:0] map_fraction_s4;

  reg [AOA_PHASE_W-1:0] map_phase_s5;
  reg map_outside_s5;
  reg [AOA_ANGLE_W-1:0] map_below_s5;
  reg signed [LOW_PRODUCT_W-1:0] map_low_piece0_s5;
  reg signed [HIGH_PRODUCT_W-1:0] map_low_piece1_s5;
  reg signed [LOW_PRODUCT_W-1:0] map_high_piece0_s5;
  reg signed [HIGH_PRODUCT_W-1:0] map_high_piece1_s5;

  reg [AOA_PHASE_W-1:0] map_phase_s6;
  reg map_outside_s6;
  reg [AOA_ANGLE_W-1:0] map_below_s6;
  reg signed [PARTIAL_W-1:0] map_low_s6;
  reg signed [PARTIAL_W-1:0] map_high_s6;

  reg [AOA_PHASE_W-1:0] map_phase_s7;
  reg map_outside_s7;
  reg [AOA_ANGLE_W-1:0] map_below_s7;
  reg [AOA_ANGLE_W-1:0] map_step_s7;

  // psi + 2^15 is psi with its sign bit flipped
  wire [AOA_TABLE_INDEX_W-1:0] map_index_s2 = {
    ~map_clamped_s2[AOA_PHASE_W-1], map_clamped_s2[AOA_PHASE_W-2:FRACTION_W]
  };
  // entries 0 to 63 and 1 to 64, so a six-bit index never passes the end
  wire [AOA_TABLE_W-AOA_ANGLE_W-1:0] map_lower_entries = cfg_table[AOA_TABLE_W-AOA_ANGLE_W-1:0];
  wire [AOA_TABLE_W-AOA_ANGLE_W-1:0] map_upper_entries = cfg_table[AOA_TABLE_W-1:AOA_ANGLE_W];
  wire map_below_lo_s1 = map_phase_s1 < map_lo_s1;
  wire map_above_hi_s1 = map_phase_s1 > map_hi_s1;

  // each half of the fraction in a three-bit and a two-bit piece, each a
  // positive signed operand
  wire signed [LOW_PIECE_W:0] map_low_piece0_s4 = {1'b0, map_fraction_s4[LOW_PIECE_W-1:0]};
  wire signed [HIGH_PIECE_W:0] map_low_piece1_s4 = {
    1'b0, map_fraction_s4[HALF_FRACTION_W-1:LOW_PIECE_W]
  };
  wire signed [LOW_PIECE_W:0] map_high_piece0_s4 = {
    1'b0, map_fraction_s4[HALF_FRACTION_W+LOW_PIECE_W-1:HALF_FRACTION_W]
  };
  wire signed [HIGH_PIECE_W:0] map_high_piece1_s4 = {
    1'b0, map_fraction_s4[FRACTION_W-1:HALF_FRACTION_W+LOW_PIECE_W]
  };

  wire signed [PARTIAL_W-1:0] map_low_piece0_wide_s5 = {
    {(PARTIAL_W - LOW_PRODUCT_W) {map_low_piece0_s5[LOW_PRODUCT_W-1]}}, map_low_piece0_s5
  };
  wire signed [PARTIAL_W-1:0] map_high_piece0_wide_s5 = {
    {(PARTIAL_W - LOW_PRODUCT_W) {map_high_piece0_s5[LOW_PRODUCT_W-1]}}, map_high_piece0_s5
  };

  // Only bits 25:10 of the product reach the angle, because the sum is taken
  // modulo 2^16 and lies between two table entries.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_W-1:0] map_product_s6 = {map_high_s6, {HALF_FRACTION_W{1'b0}}} +
      {{(INTERP_W - PARTIAL_W) {map_low_s6[PARTIAL_W-1]}}, map_low_s6};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid <= {MAP_STAGES{1'b0}};
      map_done <= 1'b0;
      map_phase <= {AOA_PHASE_W{1'b0}};
      map_angle <= {AOA_ANGLE_W{1'b0}};
      map_outside <= 1'b0;
    end else begin
      map_valid <= map_abort ? {MAP_STAGES{1'b0}} : {map_valid[MAP_STAGES-2:0], map_start};
      map_done  <= map_valid[MAP_STAGES-1] && !map_abort;
      if (map_valid[MAP_STAGES-1]) begin
        map_phase   <= map_phase_s7;
        map_outside <= map_outside_s7;
        map_angle   <= map_below_s7 + map_step_s7;
      end
    end
  end

  always @(posedge clk) begin
    // psi
    map_phase_s1 <= map_raw - cfg_offset;
    map_lo_s1 <= cfg_span_lo;
    map_hi_s1 <= cfg_span_hi;

    // clamp, lo first
    map_phase_s2 <= map_phase_s1;
    map_outside_s2 <= map_below_lo_s1 || map_above_hi_s1;
    map_clamped_s2 <= map_below_lo_s1 ? map_lo_s1 : map_above_hi_s1 ? map_hi_s1 : map_phase_s1;

    // entries around psi
    map_phase_s3 <= map_phase_s2;
    map_outside_s3 <= map_outside_s2;
    map_below_s3 <= map_lower_entries[map_index_s2*AOA_ANGLE_W+:AOA_ANGLE_W];
    map_above_s3 <= map_upper_entries[map_index_s2*AOA_ANGLE_W+:AOA_ANGLE_W];
    map_fraction_s3 <= map_clamped_s2[FRACTION_W-1:0];

    // slope
    map_phase_s4 <= map_phase_s3;
    map_outside_s4 <= map_outside_s3;
    map_below_s4 <= map_below_s3;
    map_slope_s4 <= map_above_s3 - map_below_s3;
    map_fraction_s4 <= map_fraction_s3;

    // slope times each piece of the fraction
    map_phase_s5 <= map_phase_s4;
    map_outside_s5 <= map_outside_s4;
    map_below_s5 <= map_below_s4;
    map_low_piece0_s5 <= map_slope_s4 * map_low_piece0_s4;
    map_low_piece1_s5 <= map_slope_s4 * map_low_piece1_s4;
    map_high_piece0_s5 <= map_slope_s4 * map_high_piece0_s4;
    map_high_piece1_s5 <= map_slope_s4 * map_high_piece1_s4;

    // slope times each half
    map_phase_s6 <= map_phase_s5;
    map_outside_s6 <= map_outside_s5;
    map_below_s6 <= map_below_s5;
    map_low_s6 <= {map_low_piece1_s5, {LOW_PIECE_W{1'b0}}} + map_low_piece0_wide_s5;
    map_high_s6 <= {map_high_piece1_s5, {LOW_PIECE_W{1'b0}}} + map_high_piece0_wide_s5;

    // joined and shifted down
    map_phase_s7 <= map_phase_s6;
    map_outside_s7 <= map_outside_s6;
    map_below_s7 <= map_below_s6;
    map_step_s7 <= map_product_s6[AOA_ANGLE_W+FRACTION_W-1:FRACTION_W];
  end

endmodule
