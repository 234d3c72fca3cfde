// Formal top of the angle unit with free sums, ends and host requests

module sfu_aoa_angle_formal #(
    parameter FFT_N  = 256,
    parameter WINDOW = 16
) (
    input logic clk,
    input logic [7:0] any_noise_factor,
    input logic [7:0] any_peak_frac,
    input logic [15:0] any_span_lo,
    input logic [15:0] any_span_hi,
    input logic [15:0] any_offset,
    input logic [65*16-1:0] any_table,
    input logic [15:0] any_cal_expect,
    input logic [7:0] any_cal_frames,
    input logic [7:0] any_tag,
    input logic any_rx_reset,
    input logic any_cal_start,
    input logic any_cal_abort,
    input logic any_end,
    input logic [3:0] any_end_status,
    input logic [10:0] any_symbols,
    input logic [39:0] any_base_time,
    input logic [39:0] any_marker_time,
    input logic [23:0] any_drift,
    input logic [7:0] any_slip_start,
    input logic any_done,
    input logic any_sat,
    input logic [38:0] any_noise,
    input logic [37:0] any_p_re,
    input logic [37:0] any_p_im,
    input logic [37:0] any_e_a,
    input logic [37:0] any_e_b
);

  localparam PATH_CYCLES = WINDOW + 63;
  localparam NO_PATH_CYCLES = WINDOW + 11;
  localparam JUDGE_DELAY = 3 * WINDOW / 8 + 32;
  localparam FRAME_GAP = FFT_N / 2 + JUDGE_DELAY;

  // reset held for the first cycle
  logic [1:0] init_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) if (init_count != 2'd3) init_count <= init_count + 2'd1;
  assign rst_n = (init_count != 2'd0);

  logic aoa_result_push;
  logic [319:0] aoa_result_entry;

  sfu_aoa_angle #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_angle (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_noise_factor(any_noise_factor),
      .cfg_peak_frac(any_peak_frac),
      .cfg_span_lo(any_span_lo),
      .cfg_span_hi(any_span_hi),
      .cfg_offset(any_offset),
      .cfg_table(any_table),
      .cfg_cal_expect(any_cal_expect),
      .cfg_cal_frames(any_cal_frames),
      .host_tag(any_tag),
      .host_rx_reset(any_rx_reset),
      .host_cal_start(any_cal_start),
      .host_cal_abort(any_cal_abort),
      .aoa_acq_end(any_end),
      .aoa_acq_end_status(any_end_status),
      .aoa_acq_symbols(any_symbols),
      .aoa_acq_base_time(any_base_time),
      .aoa_acq_marker_time(any_marker_time),
      .aoa_acq_drift(any_drift),
      .aoa_acq_slip_start(any_slip_start),
      .aoa_xprod_done(any_done),
      .aoa_xprod_sat(any_sat),
      .aoa_xprod_noise(any_noise),
      .aoa_angle_rd_tap(),
      .aoa_xprod_rd_p_re(any_p_re),
      .aoa_xprod_rd_p_im(any_p_im),
      .aoa_xprod_rd_e_a(any_e_a),
      .aoa_xprod_rd_e_b(any_e_b),
      .aoa_result_push(aoa_result_push),
      .aoa_result_entry(aoa_result_entry),
      .aoa_cal_state(),
      .aoa_cal_count(),
      .aoa_cal_done(),
      .aoa_cal_offset()
  );

  // Frames
  // A frame's OK end comes with the marker period's judgment, so before its
  // done, and the next frame's done follows a whole period and the product
  // schedule after the push. An error end or a receive-path reset drops the
  // frame.
  logic ok_in;
  logic pending;
  logic [7:0] waited;
  logic [8:0] since_frame;
  logic abort;

  assign abort = (any_end && any_end_status != 4'd0) || any_rx_reset;

  always_comb begin
    if (rst_n) begin
      if (any_end && any_end_status == 4'd0) assume (!ok_in && !pending);
      if (any_done) assume (ok_in && !pending && since_frame >= 9'(FRAME_GAP));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_in <= 1'b0;
      pending <= 1'b0;
      waited <= '0;
      since_frame <= '1;
    end else begin
      if (abort || aoa_result_push) begin
        ok_in <= 1'b0;
        pending <= 1'b0;
        since_frame <= '0;
      end else begin
        if (any_end) ok_in <= 1'b1;
        if (any_done) pending <= 1'b1;
        if (since_frame != '1) since_frame <= since_frame + 9'd1;
      end
      waited <= (any_done && !abort) ? 8'd1 : (pending && !abort && waited != '1) ? waited + 8'd1 : '0;
    end
  end

  // an entry only for a frame that has ended
  logic owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= 1'b0;
    else if (any_end) owed <= 1'b1;
    else if (aoa_result_push) owed <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) a_push_owed : assert (!aoa_result_push || owed);
  end

  // Done to push
  // With the OK end in, the entry is pushed W + 63 cycles after done when a
  // path is found and W + 11 cycles after it when none is, never later.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (aoa_result_push && pending) begin
        a_push_time : assert (waited == 8'(PATH_CYCLES) || waited == 8'(NO_PATH_CYCLES));
      end
      a_push_bound : assert (!pending || waited <= 8'(PATH_CYCLES));
    end
  end

endmodule
