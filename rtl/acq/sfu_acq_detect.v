// Noise floor, detection threshold, alignment and chip-phase tracking.
// We keep the mean correlator magnitude of each symbol window as the floor
// for the next window, and a window peak that beats factor times the floor
// at the same chip phase (within one chip) in M windows in a row declares
// detection. After that we follow the best of three neighbouring phases once
// per symbol and hand its correlation to the carrier and marker logic,
// together with this symbol's correlation at the phase picked one symbol
// earlier, so that the products there always pair one chip phase.

module sfu_acq_detect #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    acq_det_restart,
    acq_det_allow,
    cfg_det_factor,
    cfg_det_symbols,
    acq_corr_valid,
    acq_corr_phase,
    acq_corr_first,
    acq_corr_i,
    acq_corr_q,
    acq_corr_mag,
    acq_det_hit,
    acq_det_phase,
    acq_trk_valid,
    acq_trk_i,
    acq_trk_q,
    acq_trk_held_i,
    acq_trk_held_q,
    acq_trk_lost
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire acq_det_restart;
  input wire acq_det_allow;
  input wire [FACTOR_W-1:0] cfg_det_factor;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_det_symbols;
  input wire acq_corr_valid;
  input wire [ACQ_PHASE_W-1:0] acq_corr_phase;
  input wire acq_corr_first;
  input wire [ACQ_CORR_W-1:0] acq_corr_i;
  input wire [ACQ_CORR_W-1:0] acq_corr_q;
  input wire [ACQ_MAG_W-1:0] acq_corr_mag;
  output reg acq_det_hit;
  output reg [ACQ_PHASE_W-1:0] acq_det_phase;
  output reg acq_trk_valid;
  output reg signed [ACQ_CORR_W-1:0] acq_trk_i;
  output reg signed [ACQ_CORR_W-1:0] acq_trk_q;
  output reg signed [ACQ_CORR_W-1:0] acq_trk_held_i;
  output reg signed [ACQ_CORR_W-1:0] acq_trk_held_q;
  output reg acq_trk_lost;

  localparam [ACQ_PHASE_W-1:0] LAST_PHASE = {ACQ_PHASE_W{1'b1}};

  // window floor and peak
  reg [ACQ_MAG_W-1:0] acq_floor_low;
  reg [ACQ_PHASE_W-1:0] acq_floor_high;
  reg acq_floor_carry;
  reg acq_floor_restart;
  reg acq_floor_pending;
  reg [ACQ_MAG_W-1:0] acq_peak_mag;
  reg [ACQ_PHASE_W-1:0] acq_peak_phase;
  reg acq_window_end_s1;
  reg [1:0] acq_windows_seen;
  reg [ACQ_THR_W-1:0] acq_threshold;
  reg [4:0] acq_thr_pipe;

  wire acq_first_of_window = acq_corr_first;
  wire [ACQ_MAG_W:0] acq_floor_next;

  sfu_acq_add #(
      .WIDTH(ACQ_MAG_W + 1)
  ) u_floor_add (
      .acq_add_a({1'b0, acq_floor_low & {ACQ_MAG_W{!acq_first_of_window}}}),
      .acq_add_b({1'b0, acq_corr_mag}),
      .acq_add_carry(1'b0),
      .acq_add_sum(acq_floor_next)
  );

  // The floor sum adds its low part with the magnitude and its high part with
  // the carry in the following cycle. Correlations come every second cycle,
  // so the sum is whole again before the next one.
  always @(posedge clk) begin
    if (acq_floor_pending) begin
      acq_floor_high <= (acq_floor_restart ? {ACQ_PHASE_W{1'b0}} : acq_floor_high) +
          {{(ACQ_PHASE_W - 1) {1'b0}}, acq_floor_carry};
    end
    if (acq_corr_valid) begin
      {acq_floor_carry, acq_floor_low} <= acq_floor_next;
      acq_floor_restart <= acq_first_of_window;
      if (acq_first_of_window || (acq_corr_mag > acq_peak_mag)) begin
        acq_peak_mag   <= acq_corr_mag;
        acq_peak_phase <= acq_corr_phase;
      end
    end
  end

  // threshold = factor (Q4.4) times floor
  wire [ACQ_MAG_W-1:0] acq_floor_mean = {acq_floor_high, acq_floor_low[ACQ_MAG_W-1:ACQ_PHASE_W]};
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_MAG_W+FACTOR_W+1:0] acq_thr_product;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_mul #(
      .A_W(ACQ_MAG_W + 1),
      .B_W(FACTOR_W + 1)
  ) u_thr_mul (
      .clk(clk),
      .acq_mul_a({1'b0, acq_floor_mean}),
      .acq_mul_b({1'b0, cfg_det_factor}),
      .acq_mul_product(acq_thr_product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_window_end_s1 <= 1'b0;
      acq_thr_pipe <= 5'b00000;
      acq_floor_pending <= 1'b0;
      acq_threshold <= {ACQ_THR_W{1'b1}};
      acq_windows_seen <= 2'd0;
    end else begin
      acq_window_end_s1 <= acq_corr_valid && (acq_corr_phase == LAST_PHASE);
      acq_floor_pending <= acq_corr_valid;
      acq_thr_pipe <= {acq_thr_pipe[3:0], acq_window_end_s1};
      if (acq_thr_pipe[4]) begin
        acq_threshold <= acq_thr_product[ACQ_FACTOR_FRAC+:ACQ_THR_W];
      end
      if (acq_det_restart) begin
        acq_windows_seen <= 2'd0;
      end else if (acq_window_end_s1 && (acq_windows_seen != 2'd3)) begin
        acq_windows_seen <= acq_windows_seen + 2'd1;
      end
    end
  end

  // candidate phase over consecutive windows
  reg acq_tracking;
  reg [3:0] acq_cand_count;
  reg [ACQ_PHASE_W-1:0] acq_cand_phase;
  wire [3:0] acq_det_needed = (cfg_det_symbols == 4'd0) ? ACQ_DET_DEFAULT : cfg_det_symbols;
  wire [ACQ_PHASE_W-1:0] acq_cand_diff = acq_peak_phase - acq_cand_phase;
  wire acq_cand_near = (acq_cand_diff == {ACQ_PHASE_W{1'b0}}) || (acq_cand_diff == {{(ACQ_PHASE_W-1){1'b0}}, 1'b1}) || (acq_cand_diff == {ACQ_PHASE_W{1'b1}});
  wire acq_window_check = acq_window_end_s1 && !acq_tracking && acq_det_allow && (acq_windows_seen >= 2'd2);
  wire acq_peak_above = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, acq_peak_mag} > acq_threshold;
  wire [3:0] acq_cand_next = ((acq_cand_count != 4'd0) && acq_cand_near) ? acq_cand_count + 4'd1 : 4'd1;

  // three tracked neighbours
  reg [ACQ_MAG_W-1:0] acq_early_mag;
  reg signed [ACQ_CORR_W-1:0] acq_early_i;
  reg signed [ACQ_CORR_W-1:0] acq_early_q;
  reg acq_early_seen;
  reg [ACQ_MAG_W-1:0] acq_centre_mag;
  reg signed [ACQ_CORR_W-1:0] acq_centre_i;
  reg signed [ACQ_CORR_W-1:0] acq_centre_q;
  reg acq_centre_seen;
  reg [1:0] acq_low_count;

  wire [ACQ_PHASE_W-1:0] acq_early_phase = acq_det_phase - 1'b1;
  wire [ACQ_PHASE_W-1:0] acq_late_phase = acq_det_phase + 1'b1;
  wire acq_at_early = acq_tracking && acq_corr_valid && (acq_corr_phase == acq_early_phase);
  wire acq_at_centre = acq_tracking && acq_corr_valid && (acq_corr_phase == acq_det_phase);
  wire acq_at_late = acq_tracking && acq_corr_valid && (acq_corr_phase == acq_late_phase);
  wire acq_pick_centre = (acq_centre_mag >= acq_early_mag) && (acq_centre_mag >= acq_corr_mag);
  wire acq_pick_early = !acq_pick_centre && (acq_early_mag > acq_corr_mag);

  // Each neighbour is held against the threshold beside the pick, so the
  // two compares do not follow each other.
  wire acq_centre_low = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, acq_centre_mag} <= acq_threshold;
  wire acq_early_low = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, acq_early_mag} <= acq_threshold;
  wire acq_late_low = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, acq_corr_mag} <= acq_threshold;
  wire acq_pick_low = acq_pick_centre ? acq_centre_low : (acq_pick_early ? acq_early_low : acq_late_low);

  always @(posedge clk) begin
    if (acq_at_early) begin
      acq_early_mag <= acq_corr_mag;
      acq_early_i   <= acq_corr_i;
      acq_early_q   <= acq_corr_q;
    end
    if (acq_at_centre) begin
      acq_centre_mag <= acq_corr_mag;
      acq_centre_i   <= acq_corr_i;
      acq_centre_q   <= acq_corr_q;
    end
    if (acq_at_late && acq_early_seen && acq_centre_seen) begin
      acq_trk_held_i <= acq_centre_i;
      acq_trk_held_q <= acq_centre_q;
      if (acq_pick_centre) begin
        acq_trk_i <= acq_centre_i;
        acq_trk_q <= acq_centre_q;
      end else if (acq_pick_early) begin
        acq_trk_i <= acq_early_i;
        acq_trk_q <= acq_early_q;
      end else begin
        acq_trk_i <= acq_corr_i;
        acq_trk_q <= acq_corr_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_tracking <= 1'b0;
      acq_cand_count <= 4'd0;
      acq_cand_phase <= {ACQ_PHASE_W{1'b0}};
      acq_det_hit <= 1'b0;
      acq_det_phase <= {ACQ_PHASE_W{1'b0}};
      acq_early_seen <= 1'b0;
      acq_centre_seen <= 1'b0;
      acq_trk_valid <= 1'b0;
      acq_trk_lost <= 1'b0;
      acq_low_count <= 2'd0;
    end else begin
      acq_det_hit   <= 1'b0;
      acq_trk_valid <= 1'b0;
      acq_trk_lost  <= 1'b0;
      if (acq_det_restart) begin
        acq_tracking <= 1'b0;
        acq_cand_count <= 4'd0;
        acq_early_seen <= 1'b0;
        acq_centre_seen <= 1'b0;
        acq_low_count <= 2'd0;
      end else if (acq_window_check) begin
        if (acq_peak_above) begin
          acq_cand_count <= acq_cand_next;
          acq_cand_phase <= acq_peak_phase;
          if (acq_cand_next >= acq_det_needed) begin
            acq_det_hit <= 1'b1;
            acq_det_phase <= acq_peak_phase;
            acq_tracking <= 1'b1;
            acq_early_seen <= 1'b0;
            acq_centre_seen <= 1'b0;
            acq_low_count <= 2'd0;
          end
        end else begin
          acq_cand_count <= 4'd0;
        end
      end else if (!acq_det_allow && !acq_tracking) begin
        acq_cand_count <= 4'd0;
      end else if (acq_tracking) begin
        if (acq_at_early) begin
          acq_early_seen <= 1'b1;
        end
        if (acq_at_centre) begin
          acq_centre_seen <= 1'b1;
        end
        if (acq_at_late) begin
          acq_early_seen  <= 1'b0;
          acq_centre_seen <= 1'b0;
          if (acq_early_seen && acq_centre_seen) begin
            acq_trk_valid <= 1'b1;
            if (!acq_pick_centre) begin
              acq_det_phase <= acq_pick_early ? acq_early_phase : acq_late_phase;
            end
            if (acq_pick_low) begin
              acq_low_count <= (acq_low_count == 2'd2) ? 2'd2 : acq_low_count + 2'd1;
              acq_trk_lost  <= (acq_low_count == 2'd1);
            end else begin
              acq_low_count <= 2'd0;
            end
          end
        end
      end
    end
  end

endmodule
