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
    det_restart,
    det_allow,
    cfg_det_factor,
    cfg_det_symbols,
    corr_valid,
    corr_phase,
    corr_i,
    corr_q,
    corr_mag,
    det_hit,
    det_phase,
    trk_valid,
    trk_i,
    trk_q,
    trk_held_i,
    trk_held_q,
    trk_lost
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire det_restart;
  input wire det_allow;
  input wire [FACTOR_W-1:0] cfg_det_factor;
  input wire [3:0] cfg_det_symbols;
  input wire corr_valid;
  input wire [ACQ_PHASE_W-1:0] corr_phase;
  input wire [ACQ_CORR_W-1:0] corr_i;
  input wire [ACQ_CORR_W-1:0] corr_q;
  input wire [ACQ_MAG_W-1:0] corr_mag;
  output reg det_hit;
  output reg [ACQ_PHASE_W-1:0] det_phase;
  output reg trk_valid;
  output reg signed [ACQ_CORR_W-1:0] trk_i;
  output reg signed [ACQ_CORR_W-1:0] trk_q;
  output reg signed [ACQ_CORR_W-1:0] trk_held_i;
  output reg signed [ACQ_CORR_W-1:0] trk_held_q;
  output reg trk_lost;

  localparam [ACQ_PHASE_W-1:0] LAST_PHASE = {ACQ_PHASE_W{1'b1}};

  // window floor and peak
  reg [ACQ_FLOOR_SUM_W-1:0] floor_sum;
  reg [ACQ_MAG_W-1:0] peak_mag;
  reg [ACQ_PHASE_W-1:0] peak_phase;
  reg window_end_s1;
  reg [1:0] windows_seen;
  reg [ACQ_THR_W-1:0] threshold;
  reg [3:0] thr_pipe;

  wire first_of_window = corr_phase == {ACQ_PHASE_W{1'b0}};

  always @(posedge clk) begin
    if (corr_valid) begin
      floor_sum <= (first_of_window ? {ACQ_FLOOR_SUM_W{1'b0}} : floor_sum) + {{ACQ_PHASE_W{1'b0}}, corr_mag};
      if (first_of_window || (corr_mag > peak_mag)) begin
        peak_mag   <= corr_mag;
        peak_phase <= corr_phase;
      end
    end
  end

  // threshold = factor (Q4.4) times floor
  wire [ACQ_MAG_W-1:0] floor_mean = floor_sum[ACQ_FLOOR_SUM_W-1:ACQ_PHASE_W];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_MAG_W+FACTOR_W+1:0] thr_product;
  // verilator lint_on UNUSEDSIGNAL

  sfu_acq_mul #(
      .A_W(ACQ_MAG_W + 1),
      .B_W(FACTOR_W + 1)
  ) u_thr_mul (
      .clk(clk),
      .mul_a({1'b0, floor_mean}),
      .mul_b({1'b0, cfg_det_factor}),
      .mul_product(thr_product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_s1 <= 1'b0;
      thr_pipe <= 4'b0000;
      threshold <= {ACQ_THR_W{1'b1}};
      windows_seen <= 2'd0;
    end else begin
      window_end_s1 <= corr_valid && (corr_phase == LAST_PHASE);
      thr_pipe <= {thr_pipe[2:0], window_end_s1};
      if (thr_pipe[3]) begin
        threshold <= thr_product[ACQ_FACTOR_FRAC+:ACQ_THR_W];
      end
      if (det_restart) begin
        windows_seen <= 2'd0;
      end else if (window_end_s1 && (windows_seen != 2'd3)) begin
        windows_seen <= windows_seen + 2'd1;
      end
    end
  end

  // candidate phase over consecutive windows
  reg tracking;
  reg [3:0] cand_count;
  reg [ACQ_PHASE_W-1:0] cand_phase;
  wire [3:0] det_needed = (cfg_det_symbols == 4'd0) ? ACQ_DET_DEFAULT : cfg_det_symbols;
  wire [ACQ_PHASE_W-1:0] cand_diff = peak_phase - cand_phase;
  wire cand_near = (cand_diff == {ACQ_PHASE_W{1'b0}}) || (cand_diff == {{(ACQ_PHASE_W-1){1'b0}}, 1'b1}) || (cand_diff == {ACQ_PHASE_W{1'b1}});
  wire window_check = window_end_s1 && !tracking && det_allow && (windows_seen >= 2'd2);
  wire peak_above = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, peak_mag} > threshold;
  wire [3:0] cand_next = ((cand_count != 4'd0) && cand_near) ? cand_count + 4'd1 : 4'd1;

  // three tracked neighbours
  reg [ACQ_MAG_W-1:0] early_mag;
  reg signed [ACQ_CORR_W-1:0] early_i;
  reg signed [ACQ_CORR_W-1:0] early_q;
  reg early_seen;
  reg [ACQ_MAG_W-1:0] centre_mag;
  reg signed [ACQ_CORR_W-1:0] centre_i;
  reg signed [ACQ_CORR_W-1:0] centre_q;
  reg centre_seen;
  reg [1:0] low_count;

  wire [ACQ_PHASE_W-1:0] early_phase = det_phase - 1'b1;
  wire [ACQ_PHASE_W-1:0] late_phase = det_phase + 1'b1;
  wire at_early = tracking && corr_valid && (corr_phase == early_phase);
  wire at_centre = tracking && corr_valid && (corr_phase == det_phase);
  wire at_late = tracking && corr_valid && (corr_phase == late_phase);
  wire pick_centre = (centre_mag >= early_mag) && (centre_mag >= corr_mag);
  wire pick_early = !pick_centre && (early_mag > corr_mag);
  reg [ACQ_MAG_W-1:0] pick_mag;

  always @(*) begin
    if (pick_centre) begin
      pick_mag = centre_mag;
    end else if (pick_early) begin
      pick_mag = early_mag;
    end else begin
      pick_mag = corr_mag;
    end
  end

  wire pick_low = {{(ACQ_THR_W - ACQ_MAG_W) {1'b0}}, pick_mag} <= threshold;

  always @(posedge clk) begin
    if (at_early) begin
      early_mag <= corr_mag;
      early_i   <= corr_i;
      early_q   <= corr_q;
    end
    if (at_centre) begin
      centre_mag <= corr_mag;
      centre_i   <= corr_i;
      centre_q   <= corr_q;
    end
    if (at_late && early_seen && centre_seen) begin
      trk_held_i <= centre_i;
      trk_held_q <= centre_q;
      if (pick_centre) begin
        trk_i <= centre_i;
        trk_q <= centre_q;
      end else if (pick_early) begin
        trk_i <= early_i;
        trk_q <= early_q;
      end else begin
        trk_i <= corr_i;
        trk_q <= corr_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      cand_count <= 4'd0;
      cand_phase <= {ACQ_PHASE_W{1'b0}};
      det_hit <= 1'b0;
      det_phase <= {ACQ_PHASE_W{1'b0}};
      early_seen <= 1'b0;
      centre_seen <= 1'b0;
      trk_valid <= 1'b0;
      trk_lost <= 1'b0;
      low_count <= 2'd0;
    end else begin
      det_hit   <= 1'b0;
      trk_valid <= 1'b0;
      trk_lost  <= 1'b0;
      if (det_restart) begin
        tracking <= 1'b0;
        cand_count <= 4'd0;
        early_seen <= 1'b0;
        centre_seen <= 1'b0;
        low_count <= 2'd0;
      end else if (window_check) begin
        if (peak_above) begin
          cand_count <= cand_next;
          cand_phase <= peak_phase;
          if (cand_next >= det_needed) begin
            det_hit <= 1'b1;
            det_phase <= peak_phase;
            tracking <= 1'b1;
            early_seen <= 1'b0;
            centre_seen <= 1'b0;
            low_count <= 2'd0;
          end
        end else begin
          cand_count <= 4'd0;
        end
      end else if (!det_allow && !tracking) begin
        cand_count <= 4'd0;
      end else if (tracking) begin
        if (at_early) begin
          early_seen <= 1'b1;
        end
        if (at_centre) begin
          centre_seen <= 1'b1;
        end
        if (at_late) begin
          early_seen  <= 1'b0;
          centre_seen <= 1'b0;
          if (early_seen && centre_seen) begin
            trk_valid <= 1'b1;
            if (!pick_centre) begin
              det_phase <= pick_early ? early_phase : late_phase;
            end
            if (pick_low) begin
              low_count <= (low_count == 2'd2) ? 2'd2 : low_count + 2'd1;
              trk_lost  <= (low_count == 2'd1);
            end else begin
              low_count <= 2'd0;
            end
          end
        end
      end
    end
  end

endmodule
