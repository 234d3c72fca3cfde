// Angle unit: turns a frame's sums into its result entry.
// On the product unit's done we search the window for the first path, then
// normalize P and the energies at that tap. The CORDIC, the table mapping and
// the quality divider run side by side on the normalized values, and the
// entry is pushed once the last of them and acquisition's end are in. An
// error end pushes its entry at once. The calibration sequence shares the
// CORDIC and counts the pushed frames.

module sfu_aoa_angle #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    cfg_noise_factor,
    cfg_peak_frac,
    cfg_span_lo,
    cfg_span_hi,
    cfg_offset,
    cfg_table,
    cfg_cal_expect,
    cfg_cal_frames,
    host_tag,
    host_rx_reset,
    host_cal_start,
    host_cal_abort,

    aoa_acq_end,
    aoa_acq_end_status,
    aoa_acq_symbols,
    aoa_acq_base_time,
    aoa_acq_marker_time,
    aoa_acq_drift,
    aoa_acq_slip_start,

    aoa_xprod_done,
    aoa_xprod_sat,
    aoa_xprod_noise,
    aoa_angle_rd_tap,
    aoa_xprod_rd_p_re,
    aoa_xprod_rd_p_im,
    aoa_xprod_rd_e_a,
    aoa_xprod_rd_e_b,

    aoa_result_push,
    aoa_result_entry,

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

  input wire [FACTOR_W-1:0] cfg_noise_factor;
  input wire [FACTOR_W-1:0] cfg_peak_frac;
  input wire [AOA_PHASE_W-1:0] cfg_span_lo;
  input wire [AOA_PHASE_W-1:0] cfg_span_hi;
  input wire [AOA_PHASE_W-1:0] cfg_offset;
  input wire [AOA_TABLE_W-1:0] cfg_table;
  input wire [AOA_PHASE_W-1:0] cfg_cal_expect;
  input wire [AOA_CAL_FRAMES_W-1:0] cfg_cal_frames;
  input wire [TAG_W-1:0] host_tag;
  input wire host_rx_reset;
  input wire host_cal_start;
  input wire host_cal_abort;

  input wire aoa_acq_end;
  input wire [RES_STATUS_W-1:0] aoa_acq_end_status;
  input wire [SYM_COUNT_W-1:0] aoa_acq_symbols;
  input wire [TIME_W-1:0] aoa_acq_base_time;
  input wire [TIME_W-1:0] aoa_acq_marker_time;
  input wire [AOA_DRIFT_W-1:0] aoa_acq_drift;
  input wire [AOA_SLIP_START_W-1:0] aoa_acq_slip_start;

  input wire aoa_xprod_done;
  input wire aoa_xprod_sat;
  input wire [AOA_FLOOR_W-1:0] aoa_xprod_noise;
  output wire [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;

  output reg aoa_result_push;
  output wire [AOA_ENTRY_W-1:0] aoa_result_entry;

  output wire [1:0] aoa_cal_state;
  output wire [AOA_CAL_COUNT_W-1:0] aoa_cal_count;
  output wire aoa_cal_done;
  output wire [AOA_PHASE_W-1:0] aoa_cal_offset;

  localparam CORDIC_FROM_ANGLE = 1'b0;
  localparam CORDIC_FROM_CAL = 1'b1;

  // bit length of a sum
  function [AOA_BITLEN_W-1:0] bit_length;
    input [AOA_SUM_W-1:0] value;
    integer b;
    begin
      bit_length = {AOA_BITLEN_W{1'b0}};
      for (b = 0; b < AOA_SUM_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[AOA_BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // max(0, bit length - keep), below 32 so taken on five bits
  function [AOA_SHIFT_W-1:0] excess;
    input [AOA_BITLEN_W-1:0] length;
    input [AOA_BITLEN_W-1:0] keep;
    begin
      excess = (length > keep) ? length[AOA_SHIFT_W-1:0] - keep[AOA_SHIFT_W-1:0] :
          {AOA_SHIFT_W{1'b0}};
    end
  endfunction

  localparam [AOA_BITLEN_W-1:0] ENERGY_KEEP = AOA_ENERGY_KEEP[AOA_BITLEN_W-1:0];
  localparam [AOA_BITLEN_W-1:0] PHASE_KEEP = AOA_PHASE_KEEP[AOA_BITLEN_W-1:0];

  // Frame state

  reg ang_active;
  reg ang_end_ok;
  reg ang_searched;
  reg ang_wait_phase;
  reg ang_have_map;
  reg ang_have_quality;
  reg ang_saturated;
  reg [AOA_FLOOR_W-1:0] ang_noise;
  reg ang_found;
  reg [AOA_TAP_INDEX_W-1:0] ang_tap;
  reg [AOA_NORM_W-1:0] ang_x;
  reg [AOA_NORM_W-1:0] ang_y;
  reg [AOA_PHASE_W-1:0] ang_raw;
  reg [AOA_PHASE_W-1:0] ang_phase;
  reg [AOA_ANGLE_W-1:0] ang_angle;
  reg ang_outside;
  reg [AOA_QUALITY_W-1:0] ang_coherence;
  reg [AOA_QUALITY_W-1:0] ang_ratio;
  reg [TIME_W-1:0] ang_path_time;
  // the tag bits of the held entry are never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AOA_ENTRY_W-1:0] ang_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AOA_ENTRY_W-1:0] ang_frame_entry;
  reg [RES_STATUS_W-1:0] ang_status;

  wire ang_error_end = aoa_acq_end && (aoa_acq_end_status != AOA_ST_OK);
  wire ang_ok_end = aoa_acq_end && (aoa_acq_end_status == AOA_ST_OK);
  wire ang_abort = ang_error_end || host_rx_reset;
  wire ang_ready = ang_active && ang_searched && (!ang_found || (ang_have_map && ang_have_quality));
  wire ang_push_frame = ang_ready && ang_end_ok && !ang_abort;

  wire search_done;
  wire search_found;
  wire [AOA_TAP_INDEX_W-1:0] search_tap;
  wire [AOA_SUM_W-1:0] search_p_re;
  wire [AOA_SUM_W-1:0] search_p_im;
  wire [AOA_SUM_W-1:0] search_e_a;
  wire [AOA_SUM_W-1:0] search_e_b;
  wire [AOA_E_W-1:0] search_energy;

  wire cordic_out_valid;
  wire cordic_out_tag;
  wire [AOA_PHASE_W-1:0] cordic_out_phase;
  wire ang_phase_in = cordic_out_valid && (cordic_out_tag == CORDIC_FROM_ANGLE) && ang_wait_phase;

  wire map_done;
  wire [AOA_PHASE_W-1:0] map_phase;
  wire [AOA_ANGLE_W-1:0] map_angle;
  wire map_outside;

  wire quality_done;
  wire [AOA_QUALITY_W-1:0] quality_coherence;
  wire [AOA_QUALITY_W-1:0] quality_ratio;

  reg ang_norm_valid_s1;
  reg ang_norm_valid_s2;
  reg ang_norm_valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_active <= 1'b0;
      ang_end_ok <= 1'b0;
      ang_searched <= 1'b0;
      ang_wait_phase <= 1'b0;
      ang_have_map <= 1'b0;
      ang_have_quality <= 1'b0;
      ang_saturated <= 1'b0;
      ang_noise <= {AOA_FLOOR_W{1'b0}};
      ang_found <= 1'b0;
      ang_tap <= {AOA_TAP_INDEX_W{1'b0}};
      aoa_result_push <= 1'b0;
      ang_entry <= {AOA_ENTRY_W{1'b0}};
    end else begin
      aoa_result_push <= 1'b0;

      if (ang_error_end) begin
        // status and tag only
        aoa_result_push <= 1'b1;
        ang_entry <= {{(AOA_ENTRY_W - RES_STATUS_W) {1'b0}}, aoa_acq_end_status};
      end else if (ang_push_frame) begin
        aoa_result_push <= 1'b1;
        ang_entry <= ang_frame_entry;
      end

      if (ang_abort || ang_push_frame) begin
        ang_active <= 1'b0;
        ang_end_ok <= 1'b0;
        ang_searched <= 1'b0;
        ang_wait_phase <= 1'b0;
        ang_have_map <= 1'b0;
        ang_have_quality <= 1'b0;
      end else begin
        if (ang_ok_end) begin
          ang_end_ok <= 1'b1;
        end
        if (aoa_xprod_done) begin
          ang_active <= 1'b1;
          ang_saturated <= aoa_xprod_sat;
          ang_noise <= aoa_xprod_noise;
        end
        if (search_done) begin
          ang_searched <= 1'b1;
          ang_found <= search_found;
          ang_tap <= search_tap;
        end
        if (ang_norm_valid_s3) begin
          ang_wait_phase <= 1'b1;
        end
        if (ang_phase_in) begin
          ang_wait_phase <= 1'b0;
        end
        if (map_done) begin
          ang_have_map <= 1'b1;
        end
        if (quality_done) begin
          ang_have_quality <= 1'b1;
        end
      end
    end
  end

  // The tag is the host's counter in the push cycle rather than a copy taken
  // here, so a write of TAG just before a push still reaches the entry.
  wire [RES_STATUS_W-1:0] ang_pushed_status = ang_entry[AOA_ENTRY_STATUS_LSB+:RES_STATUS_W];
  assign aoa_result_entry = {
    ang_entry[AOA_ENTRY_W-1:AOA_ENTRY_TAG_LSB+TAG_W], host_tag, ang_entry[AOA_ENTRY_TAG_LSB-1:0]
  };

  // Search

  sfu_aoa_angle_search #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .search_start(aoa_xprod_done),
      .search_abort(ang_abort),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .aoa_xprod_noise(aoa_xprod_noise),
      .aoa_angle_rd_tap(aoa_angle_rd_tap),
      .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
      .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
      .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
      .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
      .search_done(search_done),
      .search_found(search_found),
      .search_tap(search_tap),
      .search_p_re(search_p_re),
      .search_p_im(search_p_im),
      .search_e_a(search_e_a),
      .search_e_b(search_e_b),
      .search_energy(search_energy)
  );

  // Normalization of P and the energies at the path

  reg signed [AOA_SUM_W-1:0] ang_p_re_s1;
  reg signed [AOA_SUM_W-1:0] ang_p_im_s1;
  reg [AOA_SUM_W-1:0] ang_magnitude_re_s1;
  reg [AOA_SUM_W-1:0] ang_magnitude_im_s1;
  reg [AOA_SUM_W-1:0] ang_e_a_s1;
  reg [AOA_SUM_W-1:0] ang_e_b_s1;
  reg [AOA_SHIFT_W-1:0] ang_shift_a_s1;
  reg [AOA_SHIFT_W-1:0] ang_shift_b_s1;

  reg signed [AOA_SUM_W-1:0] ang_p_re_s2;
  reg signed [AOA_SUM_W-1:0] ang_p_im_s2;
  reg [AOA_SHIFT_W-1:0] ang_shift_s2;
  reg [AOA_SHIFT_W-1:0] ang_shift_a_s2;
  reg [AOA_SHIFT_W-1:0] ang_shift_b_s2;
  reg [AOA_NORM_W-1:0] ang_e_a_s2;
  reg [AOA_NORM_W-1:0] ang_e_b_s2;

  reg [AOA_SHIFT_W-1:0] ang_shift_s3;
  reg [AOA_SHIFT_W-1:0] ang_shift_a_s3;
  reg [AOA_SHIFT_W-1:0] ang_shift_b_s3;
  reg [AOA_NORM_W-1:0] ang_e_a_s3;
  reg [AOA_NORM_W-1:0] ang_e_b_s3;

  // Shifted by sigma, the bits above the normalized width copy the sign, and
  // shifted by sigma_A or sigma_B, the energies fit 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AOA_SUM_W-1:0] ang_scaled_re_s2 = ang_p_re_s2 >>> ang_shift_s2;
  wire [AOA_SUM_W-1:0] ang_scaled_im_s2 = ang_p_im_s2 >>> ang_shift_s2;
  wire [AOA_SUM_W-1:0] ang_scaled_e_a_s1 = ang_e_a_s1 >> ang_shift_a_s1;
  wire [AOA_SUM_W-1:0] ang_scaled_e_b_s1 = ang_e_b_s1 >> ang_shift_b_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_norm_valid_s1 <= 1'b0;
      ang_norm_valid_s2 <= 1'b0;
      ang_norm_valid_s3 <= 1'b0;
    end else begin
      ang_norm_valid_s1 <= search_done && search_found && !ang_abort;
      ang_norm_valid_s2 <= ang_norm_valid_s1 && !ang_abort;
      ang_norm_valid_s3 <= ang_norm_valid_s2 && !ang_abort;
    end
  end

  always @(posedge clk) begin
    // magnitudes and the energies' shifts
    ang_p_re_s1 <= search_p_re;
    ang_p_im_s1 <= search_p_im;
    ang_magnitude_re_s1 <= search_p_re[AOA_SUM_W-1] ? -search_p_re : search_p_re;
    ang_magnitude_im_s1 <= search_p_im[AOA_SUM_W-1] ? -search_p_im : search_p_im;
    ang_e_a_s1 <= search_e_a;
    ang_e_b_s1 <= search_e_b;
    ang_shift_a_s1 <= excess(bit_length(search_e_a), ENERGY_KEEP);
    ang_shift_b_s1 <= excess(bit_length(search_e_b), ENERGY_KEEP);

    // sigma from the larger magnitude, whose bit length is that of the OR
    ang_p_re_s2 <= ang_p_re_s1;
    ang_p_im_s2 <= ang_p_im_s1;
    ang_shift_s2 <= excess(bit_length(ang_magnitude_re_s1 | ang_magnitude_im_s1), PHASE_KEEP);
    ang_shift_a_s2 <= ang_shift_a_s1;
    ang_shift_b_s2 <= ang_shift_b_s1;
    ang_e_a_s2 <= ang_scaled_e_a_s1[AOA_NORM_W-1:0];
    ang_e_b_s2 <= ang_scaled_e_b_s1[AOA_NORM_W-1:0];

    // x and y
    if (ang_norm_valid_s2) begin
      ang_x <= ang_scaled_re_s2[AOA_NORM_W-1:0];
      ang_y <= ang_scaled_im_s2[AOA_NORM_W-1:0];
    end
    ang_shift_s3 <= ang_shift_s2;
    ang_shift_a_s3 <= ang_shift_a_s2;
    ang_shift_b_s3 <= ang_shift_b_s2;
    ang_e_a_s3 <= ang_e_a_s2;
    ang_e_b_s3 <= ang_e_b_s2;
  end

  // CORDIC, shared with the calibration, which waits for a free cycle

  wire cal_cordic_request;
  wire [AOA_NORM_W-1:0] cal_cordic_x;
  wire [AOA_NORM_W-1:0] cal_cordic_y;
  wire cal_cordic_grant = cal_cordic_request && !ang_norm_valid_s3;
  wire ang_cordic_valid = ang_norm_valid_s3 || cal_cordic_request;
  wire ang_cordic_tag = ang_norm_valid_s3 ? CORDIC_FROM_ANGLE : CORDIC_FROM_CAL;
  wire [AOA_NORM_W-1:0] ang_cordic_x = ang_norm_valid_s3 ? ang_x : cal_cordic_x;
  wire [AOA_NORM_W-1:0] ang_cordic_y = ang_norm_valid_s3 ? ang_y : cal_cordic_y;
  wire cal_phase_valid = cordic_out_valid && (cordic_out_tag == CORDIC_FROM_CAL);

  sfu_aoa_cordic #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .CORDIC_TAG_W(1)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cordic_in_valid(ang_cordic_valid),
      .cordic_in_tag(ang_cordic_tag),
      .cordic_in_x(ang_cordic_x),
      .cordic_in_y(ang_cordic_y),
      .cordic_out_valid(cordic_out_valid),
      .cordic_out_tag(cordic_out_tag),
      .cordic_out_phase(cordic_out_phase)
  );

  always @(posedge clk) begin
    if (ang_phase_in) begin
      ang_raw <= cordic_out_phase;
    end
  end

  // Calibrated phase and angle

  sfu_aoa_angle_map #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_start(ang_phase_in),
      .map_abort(ang_abort),
      .map_raw(cordic_out_phase),
      .cfg_offset(cfg_offset),
      .cfg_span_lo(cfg_span_lo),
      .cfg_span_hi(cfg_span_hi),
      .cfg_table(cfg_table),
      .map_done(map_done),
      .map_phase(map_phase),
      .map_angle(map_angle),
      .map_outside(map_outside)
  );

  always @(posedge clk) begin
    if (map_done) begin
      ang_phase   <= map_phase;
      ang_angle   <= map_angle;
      ang_outside <= map_outside;
    end
  end

  // Squared coherence and power ratio

  sfu_aoa_angle_quality #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_quality (
      .clk(clk),
      .rst_n(rst_n),
      .quality_start(ang_norm_valid_s3),
      .quality_abort(ang_abort),
      .quality_x(ang_x),
      .quality_y(ang_y),
      .quality_e_a(ang_e_a_s3),
      .quality_e_b(ang_e_b_s3),
      .quality_shift(ang_shift_s3),
      .quality_shift_a(ang_shift_a_s3),
      .quality_shift_b(ang_shift_b_s3),
      .quality_done(quality_done),
      .quality_coherence(quality_coherence),
      .quality_ratio(quality_ratio)
  );

  always @(posedge clk) begin
    if (quality_done) begin
      ang_coherence <= quality_coherence;
      ang_ratio <= quality_ratio;
    end
  end

  // Entry

  // the path is sample b_M + k, 64 time units per sample
  wire [TIME_W-1:0] ang_tap_time = {
    {(TIME_W - AOA_TAP_INDEX_W - TIME_FRAC_W) {1'b0}}, ang_tap, {TIME_FRAC_W{1'b0}}
  };

  always @(posedge clk) begin
    ang_path_time <= aoa_acq_marker_time + ang_tap_time;
  end

  always @(*) begin
    if (ang_saturated) begin
      ang_status = AOA_ST_SATURATED;
    end else if (!ang_found) begin
      ang_status = AOA_ST_NO_PATH;
    end else if (ang_tap == {AOA_TAP_INDEX_W{1'b0}}) begin
      ang_status = AOA_ST_FIRST_TAP;
    end else if (ang_outside) begin
      ang_status = AOA_ST_OUTSIDE_SPAN;
    end else begin
      ang_status = AOA_ST_OK;
    end

    ang_frame_entry = {AOA_ENTRY_W{1'b0}};
    ang_frame_entry[AOA_ENTRY_STATUS_LSB+:RES_STATUS_W] = ang_status;
    ang_frame_entry[AOA_ENTRY_SYMBOLS_LSB+:SYM_COUNT_W] = aoa_acq_symbols;
    ang_frame_entry[AOA_ENTRY_FLOOR_LO_LSB+:32] = ang_noise[31:0];
    ang_frame_entry[AOA_ENTRY_FLOOR_HI_LSB+:AOA_FLOOR_W-32] = ang_noise[AOA_FLOOR_W-1:32];
    ang_frame_entry[AOA_ENTRY_SLIP_START_LSB+:AOA_SLIP_START_W] = aoa_acq_slip_start;
    ang_frame_entry[AOA_ENTRY_BASE_TIME_LO_LSB+:32] = aoa_acq_base_time[31:0];
    ang_frame_entry[AOA_ENTRY_BASE_TIME_HI_LSB+:TIME_W-32] = aoa_acq_base_time[TIME_W-1:32];
    ang_frame_entry[AOA_ENTRY_DRIFT_LSB+:AOA_DRIFT_W] = aoa_acq_drift;
    if (ang_found) begin
      ang_frame_entry[AOA_ENTRY_ANGLE_LSB+:AOA_ANGLE_W] = ang_angle;
      ang_frame_entry[AOA_ENTRY_CAL_PHASE_LSB+:AOA_PHASE_W] = ang_phase;
      ang_frame_entry[AOA_ENTRY_RAW_PHASE_LSB+:AOA_PHASE_W] = ang_raw;
      ang_frame_entry[AOA_ENTRY_TAP_LSB+:AOA_TAP_INDEX_W] = ang_tap;
      ang_frame_entry[AOA_ENTRY_PATH_TIME_HI_LSB+:TIME_W-32] = ang_path_time[TIME_W-1:32];
      ang_frame_entry[AOA_ENTRY_PATH_TIME_LO_LSB+:32] = ang_path_time[31:0];
      ang_frame_entry[AOA_ENTRY_COHERENCE_LSB+:AOA_QUALITY_W] = ang_coherence;
      ang_frame_entry[AOA_ENTRY_RATIO_LSB+:AOA_QUALITY_W] = ang_ratio;
      ang_frame_entry[AOA_ENTRY_ENERGY_LO_LSB+:32] = search_energy[31:0];
      ang_frame_entry[AOA_ENTRY_ENERGY_HI_LSB+:AOA_E_W-32] = search_energy[AOA_E_W-1:32];
    end
  end

  // Calibration

  sfu_aoa_cal #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_cal (
      .clk(clk),
      .rst_n(rst_n),
      .host_cal_start(host_cal_start),
      .host_cal_abort(host_cal_abort),
      .cfg_cal_expect(cfg_cal_expect),
      .cfg_cal_frames(cfg_cal_frames),
      .cal_frame_push(aoa_result_push),
      .cal_frame_status(ang_pushed_status),
      .cal_frame_x(ang_x),
      .cal_frame_y(ang_y),
      .cal_cordic_request(cal_cordic_request),
      .cal_cordic_grant(cal_cordic_grant),
      .cal_cordic_x(cal_cordic_x),
      .cal_cordic_y(cal_cordic_y),
      .cal_phase_valid(cal_phase_valid),
      .cal_phase(cordic_out_phase),
      .aoa_cal_state(aoa_cal_state),
      .aoa_cal_count(aoa_cal_count),
      .aoa_cal_done(aoa_cal_done),
      .aoa_cal_offset(aoa_cal_offset)
  );

endmodule
