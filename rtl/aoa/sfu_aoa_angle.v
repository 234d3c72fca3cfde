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

  reg angle_active;
  reg angle_end_ok;
  reg angle_searched;
  reg angle_wait_phase;
  reg angle_have_map;
  reg angle_have_quality;
  reg angle_saturated;
  reg [AOA_FLOOR_W-1:0] angle_noise;
  reg angle_found;
  reg [AOA_TAP_INDEX_W-1:0] angle_tap;
  reg [AOA_NORM_W-1:0] angle_x;
  reg [AOA_NORM_W-1:0] angle_y;
  reg [AOA_PHASE_W-1:0] angle_raw;
  reg [AOA_PHASE_W-1:0] angle_phase;
  reg [AOA_ANGLE_W-1:0] angle_mapped;
  reg angle_outside;
  reg [AOA_QUALITY_W-1:0] angle_coherence;
  reg [AOA_QUALITY_W-1:0] angle_ratio;
  reg [TIME_W-1:0] angle_path_time;
  // the tag bits of the held entry are never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AOA_ENTRY_W-1:0] angle_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AOA_ENTRY_W-1:0] angle_frame_entry;
  reg [RES_STATUS_W-1:0] angle_status;

  wire angle_error_end = aoa_acq_end && (aoa_acq_end_status != AOA_ST_OK);
  wire angle_ok_end = aoa_acq_end && (aoa_acq_end_status == AOA_ST_OK);
  wire angle_abort = angle_error_end || host_rx_reset;
  wire angle_ready = angle_active && angle_searched && (!angle_found || (angle_have_map && angle_have_quality));
  wire angle_push_frame = angle_ready && angle_end_ok && !angle_abort;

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
  wire angle_phase_in = cordic_out_valid && (cordic_out_tag == CORDIC_FROM_ANGLE) && angle_wait_phase;

  wire map_done;
  wire [AOA_PHASE_W-1:0] map_phase;
  wire [AOA_ANGLE_W-1:0] map_angle;
  wire map_outside;

  wire quality_done;
  wire [AOA_QUALITY_W-1:0] quality_coherence;
  wire [AOA_QUALITY_W-1:0] quality_ratio;

  reg angle_norm_valid_s1;
  reg angle_norm_valid_s2;
  reg angle_norm_valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_active <= 1'b0;
      angle_end_ok <= 1'b0;
      angle_searched <= 1'b0;
      angle_wait_phase <= 1'b0;
      angle_have_map <= 1'b0;
      angle_have_quality <= 1'b0;
      angle_saturated <= 1'b0;
      angle_noise <= {AOA_FLOOR_W{1'b0}};
      angle_found <= 1'b0;
      angle_tap <= {AOA_TAP_INDEX_W{1'b0}};
      aoa_result_push <= 1'b0;
      angle_entry <= {AOA_ENTRY_W{1'b0}};
    end else begin
      aoa_result_push <= 1'b0;

      if (angle_error_end) begin
        // status and tag only
        aoa_result_push <= 1'b1;
        angle_entry <= {{(AOA_ENTRY_W - RES_STATUS_W) {1'b0}}, aoa_acq_end_status};
      end else if (angle_push_frame) begin
        aoa_result_push <= 1'b1;
        angle_entry <= angle_frame_entry;
      end

      if (angle_abort || angle_push_frame) begin
        angle_active <= 1'b0;
        angle_end_ok <= 1'b0;
        angle_searched <= 1'b0;
        angle_wait_phase <= 1'b0;
        angle_have_map <= 1'b0;
        angle_have_quality <= 1'b0;
      end else begin
        if (angle_ok_end) begin
          angle_end_ok <= 1'b1;
        end
        if (aoa_xprod_done) begin
          angle_active <= 1'b1;
          angle_saturated <= aoa_xprod_sat;
          angle_noise <= aoa_xprod_noise;
        end
        if (search_done) begin
          angle_searched <= 1'b1;
          angle_found <= search_found;
          angle_tap <= search_tap;
        end
        if (angle_norm_valid_s3) begin
          angle_wait_phase <= 1'b1;
        end
        if (angle_phase_in) begin
          angle_wait_phase <= 1'b0;
        end
        if (map_done) begin
          angle_have_map <= 1'b1;
        end
        if (quality_done) begin
          angle_have_quality <= 1'b1;
        end
      end
    end
  end

  // The tag is the host's counter in the push cycle rather than a copy taken
  // here, so a write of TAG just before a push still reaches the entry.
  wire [RES_STATUS_W-1:0] angle_pushed_status = angle_entry[AOA_ENTRY_STATUS_LSB+:RES_STATUS_W];
  assign aoa_result_entry = {
    angle_entry[AOA_ENTRY_W-1:AOA_ENTRY_TAG_LSB+TAG_W], host_tag, angle_entry[AOA_ENTRY_TAG_LSB-1:0]
  };

  // Search

  sfu_aoa_angle_search #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .search_start(aoa_xprod_done),
      .search_abort(angle_abort),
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

  reg signed [AOA_SUM_W-1:0] angle_p_re_s1;
  reg signed [AOA_SUM_W-1:0] angle_p_im_s1;
  reg [AOA_SUM_W-1:0] angle_magnitude_re_s1;
  reg [AOA_SUM_W-1:0] angle_magnitude_im_s1;
  reg [AOA_SUM_W-1:0] angle_e_a_s1;
  reg [AOA_SUM_W-1:0] angle_e_b_s1;
  reg [AOA_SHIFT_W-1:0] angle_shift_a_s1;
  reg [AOA_SHIFT_W-1:0] angle_shift_b_s1;

  reg signed [AOA_SUM_W-1:0] angle_p_re_s2;
  reg signed [AOA_SUM_W-1:0] angle_p_im_s2;
  reg [AOA_SHIFT_W-1:0] angle_shift_s2;
  reg [AOA_SHIFT_W-1:0] angle_shift_a_s2;
  reg [AOA_SHIFT_W-1:0] angle_shift_b_s2;
  reg [AOA_NORM_W-1:0] angle_e_a_s2;
  reg [AOA_NORM_W-1:0] angle_e_b_s2;

  reg [AOA_SHIFT_W-1:0] angle_shift_s3;
  reg [AOA_SHIFT_W-1:0] angle_shift_a_s3;
  reg [AOA_SHIFT_W-1:0] angle_shift_b_s3;
  reg [AOA_NORM_W-1:0] angle_e_a_s3;
  reg [AOA_NORM_W-1:0] angle_e_b_s3;

  // Shifted by sigma, the bits above the normalized width copy the sign, and
  // shifted by sigma_A or sigma_B, the energies fit 16 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AOA_SUM_W-1:0] angle_scaled_re_s2 = angle_p_re_s2 >>> angle_shift_s2;
  wire [AOA_SUM_W-1:0] angle_scaled_im_s2 = angle_p_im_s2 >>> angle_shift_s2;
  wire [AOA_SUM_W-1:0] angle_scaled_e_a_s1 = angle_e_a_s1 >> angle_shift_a_s1;
  wire [AOA_SUM_W-1:0] angle_scaled_e_b_s1 = angle_e_b_s1 >> angle_shift_b_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_norm_valid_s1 <= 1'b0;
      angle_norm_valid_s2 <= 1'b0;
      angle_norm_valid_s3 <= 1'b0;
    end else begin
      angle_norm_valid_s1 <= search_done && search_found && !angle_abort;
      angle_norm_valid_s2 <= angle_norm_valid_s1 && !angle_abort;
      angle_norm_valid_s3 <= angle_norm_valid_s2 && !angle_abort;
    end
  end

  always @(posedge clk) begin
    // magnitudes and the energies' shifts
    angle_p_re_s1 <= search_p_re;
    angle_p_im_s1 <= search_p_im;
    angle_magnitude_re_s1 <= search_p_re[AOA_SUM_W-1] ? -search_p_re : search_p_re;
    angle_magnitude_im_s1 <= search_p_im[AOA_SUM_W-1] ? -search_p_im : search_p_im;
    angle_e_a_s1 <= search_e_a;
    angle_e_b_s1 <= search_e_b;
    angle_shift_a_s1 <= excess(bit_length(search_e_a), ENERGY_KEEP);
    angle_shift_b_s1 <= excess(bit_length(search_e_b), ENERGY_KEEP);

    // sigma from the larger magnitude, whose bit length is that of the OR
    angle_p_re_s2 <= angle_p_re_s1;
    angle_p_im_s2 <= angle_p_im_s1;
    angle_shift_s2 <= excess(bit_length(angle_magnitude_re_s1 | angle_magnitude_im_s1), PHASE_KEEP);
    angle_shift_a_s2 <= angle_shift_a_s1;
    angle_shift_b_s2 <= angle_shift_b_s1;
    angle_e_a_s2 <= angle_scaled_e_a_s1[AOA_NORM_W-1:0];
    angle_e_b_s2 <= angle_scaled_e_b_s1[AOA_NORM_W-1:0];

    // x and y
    if (angle_norm_valid_s2) begin
      angle_x <= angle_scaled_re_s2[AOA_NORM_W-1:0];
      angle_y <= angle_scaled_im_s2[AOA_NORM_W-1:0];
    end
    angle_shift_s3 <= angle_shift_s2;
    angle_shift_a_s3 <= angle_shift_a_s2;
    angle_shift_b_s3 <= angle_shift_b_s2;
    angle_e_a_s3 <= angle_e_a_s2;
    angle_e_b_s3 <= angle_e_b_s2;
  end

  // CORDIC, shared with the calibration, which waits for a free cycle

  wire cal_cordic_request;
  wire [AOA_NORM_W-1:0] cal_cordic_x;
  wire [AOA_NORM_W-1:0] cal_cordic_y;
  wire cal_cordic_grant = cal_cordic_request && !angle_norm_valid_s3;
  wire angle_cordic_valid = angle_norm_valid_s3 || cal_cordic_request;
  wire angle_cordic_tag = angle_norm_valid_s3 ? CORDIC_FROM_ANGLE : CORDIC_FROM_CAL;
  wire [AOA_NORM_W-1:0] angle_cordic_x = angle_norm_valid_s3 ? angle_x : cal_cordic_x;
  wire [AOA_NORM_W-1:0] angle_cordic_y = angle_norm_valid_s3 ? angle_y : cal_cordic_y;
  wire cal_phase_valid = cordic_out_valid && (cordic_out_tag == CORDIC_FROM_CAL);

  sfu_aoa_cordic #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .CORDIC_TAG_W(1)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cordic_in_valid(angle_cordic_valid),
      .cordic_in_tag(angle_cordic_tag),
      .cordic_in_x(angle_cordic_x),
      .cordic_in_y(angle_cordic_y),
      .cordic_out_valid(cordic_out_valid),
      .cordic_out_tag(cordic_out_tag),
      .cordic_out_phase(cordic_out_phase)
  );

  always @(posedge clk) begin
    if (angle_phase_in) begin
      angle_raw <= cordic_out_phase;
    end
  end

  // Calibrated phase and angle

  sfu_aoa_angle_map #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_start(angle_phase_in),
      .map_abort(angle_abort),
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
      angle_phase   <= map_phase;
      angle_mapped  <= map_angle;
      angle_outside <= map_outside;
    end
  end

  // Squared coherence and power ratio

  sfu_aoa_angle_quality #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_quality (
      .clk(clk),
      .rst_n(rst_n),
      .quality_start(angle_norm_valid_s3),
      .quality_abort(angle_abort),
      .quality_x(angle_x),
      .quality_y(angle_y),
      .quality_e_a(angle_e_a_s3),
      .quality_e_b(angle_e_b_s3),
      .quality_shift(angle_shift_s3),
      .quality_shift_a(angle_shift_a_s3),
      .quality_shift_b(angle_shift_b_s3),
      .quality_done(quality_done),
      .quality_coherence(quality_coherence),
      .quality_ratio(quality_ratio)
  );

  always @(posedge clk) begin
    if (quality_done) begin
      angle_coherence <= quality_coherence;
      angle_ratio <= quality_ratio;
    end
  end

  // Entry

  // the path is sample b_M + k, 64 time units per sample
  wire [TIME_W-1:0] angle_tap_time = {
    {(TIME_W - AOA_TAP_INDEX_W - TIME_FRAC_W) {1'b0}}, angle_tap, {TIME_FRAC_W{1'b0}}
  };

  always @(posedge clk) begin
    angle_path_time <= aoa_acq_marker_time + angle_tap_time;
  end

  always @(*) begin
    if (angle_saturated) begin
      angle_status = AOA_ST_SATURATED;
    end else if (!angle_found) begin
      angle_status = AOA_ST_NO_PATH;
    end else if (angle_tap == {AOA_TAP_INDEX_W{1'b0}}) begin
      angle_status = AOA_ST_FIRST_TAP;
    end else if (angle_outside) begin
      angle_status = AOA_ST_OUTSIDE_SPAN;
    end else begin
      angle_status = AOA_ST_OK;
    end

    angle_frame_entry = {AOA_ENTRY_W{1'b0}};
    angle_frame_entry[AOA_ENTRY_STATUS_LSB+:RES_STATUS_W] = angle_status;
    angle_frame_entry[AOA_ENTRY_SYMBOLS_LSB+:SYM_COUNT_W] = aoa_acq_symbols;
    angle_frame_entry[AOA_ENTRY_FLOOR_LO_LSB+:32] = angle_noise[31:0];
    angle_frame_entry[AOA_ENTRY_FLOOR_HI_LSB+:AOA_FLOOR_W-32] = angle_noise[AOA_FLOOR_W-1:32];
    angle_frame_entry[AOA_ENTRY_SLIP_START_LSB+:AOA_SLIP_START_W] = aoa_acq_slip_start;
    angle_frame_entry[AOA_ENTRY_BASE_TIME_LO_LSB+:32] = aoa_acq_base_time[31:0];
    angle_frame_entry[AOA_ENTRY_BASE_TIME_HI_LSB+:TIME_W-32] = aoa_acq_base_time[TIME_W-1:32];
    angle_frame_entry[AOA_ENTRY_DRIFT_LSB+:AOA_DRIFT_W] = aoa_acq_drift;
    if (angle_found) begin
      angle_frame_entry[AOA_ENTRY_ANGLE_LSB+:AOA_ANGLE_W] = angle_mapped;
      angle_frame_entry[AOA_ENTRY_CAL_PHASE_LSB+:AOA_PHASE_W] = angle_phase;
      angle_frame_entry[AOA_ENTRY_RAW_PHASE_LSB+:AOA_PHASE_W] = angle_raw;
      angle_frame_entry[AOA_ENTRY_TAP_LSB+:AOA_TAP_INDEX_W] = angle_tap;
      angle_frame_entry[AOA_ENTRY_PATH_TIME_HI_LSB+:TIME_W-32] = angle_path_time[TIME_W-1:32];
      angle_frame_entry[AOA_ENTRY_PATH_TIME_LO_LSB+:32] = angle_path_time[31:0];
      angle_frame_entry[AOA_ENTRY_COHERENCE_LSB+:AOA_QUALITY_W] = angle_coherence;
      angle_frame_entry[AOA_ENTRY_RATIO_LSB+:AOA_QUALITY_W] = angle_ratio;
      angle_frame_entry[AOA_ENTRY_ENERGY_LO_LSB+:32] = search_energy[31:0];
      angle_frame_entry[AOA_ENTRY_ENERGY_HI_LSB+:AOA_E_W-32] = search_energy[AOA_E_W-1:32];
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
      .cal_frame_status(angle_pushed_status),
      .cal_frame_x(angle_x),
      .cal_frame_y(angle_y),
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
