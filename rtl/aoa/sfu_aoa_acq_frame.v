// Frame control of the angle-of-arrival acquisition.
// We walk each frame from search through detection and the drift estimate to
// the marker, start period 0 of the tap unit 3W/4 samples ahead of the
// detected symbol start, and follow the period boundaries at the front end's
// output so that every tracked symbol's marker decision judges the period
// that holds it. The slips come from the drift once the estimate is done.

module sfu_aoa_acq_frame #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    cfg_rx_enable,
    cfg_min_symbols,
    host_rx_reset,
    aoa_acq_suspend,
    aoa_acq_cycle,
    aoa_fe_time,
    acq_det_hit,
    acq_det_phase,
    acq_trk_valid,
    acq_trk_lost,
    aoa_acq_estimated,
    aoa_acq_drift_estimate,
    aoa_acq_decide,
    aoa_acq_decide_marker,
    aoa_taps_close,
    aoa_taps_period,
    aoa_result_push,
    aoa_acq_restart,
    aoa_acq_det_allow,
    aoa_acq_period_start,
    aoa_acq_period_lane,
    aoa_acq_slip,
    aoa_acq_stop,
    aoa_acq_judge,
    aoa_acq_judge_period,
    aoa_acq_judge_last,
    aoa_acq_end,
    aoa_acq_end_status,
    aoa_acq_symbols,
    aoa_acq_base_time,
    aoa_acq_marker_time,
    aoa_acq_drift,
    aoa_acq_slip_start,
    aoa_acq_busy,
    aoa_acq_state,
    aoa_acq_dc_freeze
);

  // sfu_derived.vh sizes the baseband's accumulator words from ACC_WIDTH,
  // which this block does not have.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire cfg_rx_enable;
  input wire [SYM_COUNT_W-1:0] cfg_min_symbols;
  input wire host_rx_reset;
  input wire aoa_acq_suspend;
  input wire [ACQ_CYC_W-1:0] aoa_acq_cycle;
  // Bits 6:0 of the system time are always zero.
  // verilator lint_off UNUSEDSIGNAL
  input wire [TIME_W-1:0] aoa_fe_time;
  // verilator lint_on UNUSEDSIGNAL
  input wire acq_det_hit;
  input wire [ACQ_PHASE_W-1:0] acq_det_phase;
  input wire acq_trk_valid;
  input wire acq_trk_lost;
  input wire aoa_acq_estimated;
  input wire [ACQ_DRIFT_W-1:0] aoa_acq_drift_estimate;
  input wire aoa_acq_decide;
  input wire aoa_acq_decide_marker;
  input wire aoa_taps_close;
  input wire [SYM_COUNT_W-1:0] aoa_taps_period;
  input wire aoa_result_push;
  output reg aoa_acq_restart;
  output wire aoa_acq_det_allow;
  output reg aoa_acq_period_start;
  output wire aoa_acq_period_lane;
  output reg [1:0] aoa_acq_slip;
  output reg aoa_acq_stop;
  output reg aoa_acq_judge;
  output reg [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  output reg aoa_acq_judge_last;
  output reg aoa_acq_end;
  output reg [RES_STATUS_W-1:0] aoa_acq_end_status;
  output reg [SYM_COUNT_W-1:0] aoa_acq_symbols;
  output reg [TIME_W-1:0] aoa_acq_base_time;
  output reg [TIME_W-1:0] aoa_acq_marker_time;
  output reg [AOA_DRIFT_W-1:0] aoa_acq_drift;
  output reg [AOA_SLIP_START_W-1:0] aoa_acq_slip_start;
  output reg aoa_acq_busy;
  output wire [ACQ_STATE_W-1:0] aoa_acq_state;
  output wire aoa_acq_dc_freeze;

  // b0 lies 3W/4 samples ahead of the aligned start, so its lane is fixed by W
  localparam integer START_CYCLES = (3 * WINDOW / 4 + 1) / 2;
  localparam [ACQ_CYC_W-1:0] START_BACK = START_CYCLES[ACQ_CYC_W-1:0];
  localparam [0:0] START_LANE = ((3 * WINDOW / 4) % 2 == 1) ? 1'b1 : 1'b0;
  localparam LEFT_W = LOG2N + 2;
  localparam signed [LEFT_W-1:0] PERIOD_SAMPLES = 1 << LOG2N;
  localparam signed [LEFT_W-1:0] PAIR_SAMPLES = 2;
  localparam signed [ACQ_DRIFT_W-1:0] HALF_SAMPLE = 1 <<< (ACQ_DRIFT_FRAC - 1);
  localparam signed [ACQ_DRIFT_W-1:0] ONE_SAMPLE = 1 <<< ACQ_DRIFT_FRAC;
  localparam [SYM_COUNT_W-1:0] DECIDE_LAG = 2;
  localparam [SYM_COUNT_W-1:0] TIMEOUT_LAST = ACQ_TIMEOUT_SYMBOLS - 1;

  reg [ACQ_STATE_W-1:0] aoa_fsm;
  reg [SYM_COUNT_W-1:0] aoa_min_symbols;
  reg [SYM_COUNT_W-1:0] aoa_symbols_seen;
  reg aoa_marker_seen;

  assign aoa_acq_state = aoa_fsm;
  assign aoa_acq_dc_freeze = aoa_acq_busy;
  assign aoa_acq_det_allow = aoa_fsm == AOA_ACQ_SEARCH;
  assign aoa_acq_period_lane = START_LANE;

  wire aoa_rx_on = cfg_rx_enable && !aoa_acq_suspend && !host_rx_reset;
  wire aoa_in_frame = (aoa_fsm == AOA_ACQ_ESTIMATE) || (aoa_fsm == AOA_ACQ_SUM);

  // period 0 placement
  reg aoa_start_armed;
  reg [ACQ_CYC_W-1:0] aoa_start_cycle;
  wire [ACQ_CYC_W-1:0] aoa_start_next = {acq_det_phase, 1'b0} - START_BACK;
  wire aoa_start_now = aoa_start_armed && (aoa_acq_cycle == aoa_start_cycle);

  // period boundaries at the front end's output
  // The distance is counted in samples from lane 0 of the pair now at the
  // output, so a boundary falls in this pair when it is 0 or 1. A slip joins
  // the distance the cycle after it is set, about half a symbol ahead of its
  // boundary.
  reg aoa_tracking;
  reg signed [LEFT_W-1:0] aoa_bound_left;
  reg [SYM_COUNT_W-1:0] aoa_bounds;
  reg [TIME_W-1:0] aoa_bound_time;
  reg [TIME_W-1:0] aoa_bound_time_prev;
  wire aoa_bound_now = aoa_tracking && (aoa_bound_left[LEFT_W-1:1] == {(LEFT_W - 1) {1'b0}});
  wire aoa_bound_lane = aoa_bound_left[0];
  // The system time moves in steps of 128, so lane 1 only sets bit 6.
  wire [TIME_W-1:0] aoa_bound_stamp = {
    aoa_fe_time[TIME_W-1:TIME_CYCLE_LSB], aoa_bound_lane, {TIME_FRAC_W{1'b0}}
  };

  // slips from the drift
  reg [1:0] aoa_est_wait;
  reg aoa_est_done;
  reg [SYM_COUNT_W-1:0] aoa_slip_first_close;
  reg signed [1:0] aoa_slip_adjust;
  reg signed [ACQ_DRIFT_W-1:0] aoa_residual;
  reg signed [ACQ_DRIFT_W-1:0] aoa_residual_less;
  reg signed [ACQ_DRIFT_W-1:0] aoa_residual_wrapped;
  reg aoa_slip_over;
  reg aoa_slip_under;
  wire [ACQ_DRIFT_W-1:0] aoa_residual_diff;

  sfu_acq_add #(
      .WIDTH(ACQ_DRIFT_W)
  ) u_residual_sub (
      .acq_add_a(aoa_residual),
      .acq_add_b(~aoa_acq_drift_estimate),
      .acq_add_carry(1'b1),
      .acq_add_sum(aoa_residual_diff)
  );

  wire aoa_slip_update = aoa_taps_close && aoa_tracking;
  wire aoa_slip_due = aoa_est_done && (aoa_taps_period >= aoa_slip_first_close);
  wire [1:0] aoa_slip_next = !aoa_slip_due ? AOA_SLIP_NONE :
      (aoa_slip_over ? AOA_SLIP_LATER : (aoa_slip_under ? AOA_SLIP_EARLIER : AOA_SLIP_NONE));
  wire signed [LEFT_W-1:0] aoa_slip_add = {{(LEFT_W - 2) {aoa_slip_adjust[1]}}, aoa_slip_adjust};

  // judgments
  // A tracked symbol's decision comes 3W/8 cycles and the decision pipeline
  // after the boundary that ends its period, so it belongs to the period
  // before the latest boundary. The judgment still waits for that period's
  // close, in case the tap unit is slower than the decision.
  reg aoa_closed_any;
  reg [SYM_COUNT_W-1:0] aoa_closed_period;
  reg aoa_pending;
  reg [SYM_COUNT_W-1:0] aoa_pending_period;
  reg aoa_pending_last;
  wire [SYM_COUNT_W-1:0] aoa_decide_period = aoa_bounds - DECIDE_LAG;
  wire [SYM_COUNT_W-1:0] aoa_decide_symbols = aoa_bounds - 1'b1;
  wire aoa_decide_live = aoa_acq_decide && aoa_in_frame && !aoa_marker_seen && (aoa_bounds >= 2);
  wire aoa_decide_closed = (aoa_closed_any && (aoa_closed_period == aoa_decide_period)) ||
      (aoa_taps_close && (aoa_taps_period == aoa_decide_period));
  wire aoa_decide_short = aoa_acq_decide_marker && (aoa_decide_symbols < aoa_min_symbols);
  wire aoa_pending_closed = aoa_pending && aoa_taps_close && (aoa_taps_period == aoa_pending_period);
  wire aoa_judge_direct = aoa_decide_live && !aoa_decide_short && aoa_decide_closed;
  wire aoa_judge_now = aoa_judge_direct || aoa_pending_closed;
  wire aoa_judge_last_now = aoa_judge_direct ? aoa_acq_decide_marker : aoa_pending_last;

  // frame exits
  wire aoa_timeout = acq_trk_valid && !aoa_marker_seen && (aoa_symbols_seen == TIMEOUT_LAST);
  wire aoa_lost = acq_trk_lost && !aoa_marker_seen;
  wire aoa_short = aoa_decide_live && aoa_decide_short;

  // end a frame and hold it until its result is pushed
  task end_frame;
    input [RES_STATUS_W-1:0] status;
    begin
      aoa_acq_end <= 1'b1;
      aoa_acq_end_status <= status;
      aoa_acq_stop <= 1'b1;
      aoa_acq_restart <= 1'b1;
      aoa_acq_period_start <= 1'b0;
      aoa_acq_slip <= AOA_SLIP_NONE;
      aoa_fsm <= AOA_ACQ_RESULT;
      aoa_start_armed <= 1'b0;
      aoa_tracking <= 1'b0;
      aoa_est_wait <= 2'd0;
      aoa_est_done <= 1'b0;
      aoa_pending <= 1'b0;
      if (status != AOA_ST_OK) begin
        aoa_acq_symbols <= {SYM_COUNT_W{1'b0}};
        aoa_acq_base_time <= {TIME_W{1'b0}};
        aoa_acq_marker_time <= {TIME_W{1'b0}};
        aoa_acq_drift <= {AOA_DRIFT_W{1'b0}};
        aoa_acq_slip_start <= {AOA_SLIP_START_W{1'b0}};
      end
    end
  endtask

  // residual ahead of the next close
  // The residual changes once per period, so the subtraction and the compare
  // each get a cycle of their own before a close can use them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_residual_less <= {ACQ_DRIFT_W{1'b0}};
      aoa_residual_wrapped <= {ACQ_DRIFT_W{1'b0}};
      aoa_slip_over <= 1'b0;
      aoa_slip_under <= 1'b0;
    end else begin
      aoa_residual_less <= aoa_residual_diff;
      aoa_slip_over <= aoa_residual_less > HALF_SAMPLE;
      aoa_slip_under <= aoa_residual_less < -HALF_SAMPLE;
      if (aoa_residual_less > HALF_SAMPLE) begin
        aoa_residual_wrapped <= aoa_residual_less - ONE_SAMPLE;
      end else if (aoa_residual_less < -HALF_SAMPLE) begin
        aoa_residual_wrapped <= aoa_residual_less + ONE_SAMPLE;
      end else begin
        aoa_residual_wrapped <= aoa_residual_less;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_fsm <= AOA_ACQ_IDLE;
      aoa_min_symbols <= AOA_MIN_SYMBOLS_RESET;
      aoa_symbols_seen <= {SYM_COUNT_W{1'b0}};
      aoa_marker_seen <= 1'b0;
      aoa_start_armed <= 1'b0;
      aoa_start_cycle <= {ACQ_CYC_W{1'b0}};
      aoa_tracking <= 1'b0;
      aoa_bound_left <= {LEFT_W{1'b0}};
      aoa_bounds <= {SYM_COUNT_W{1'b0}};
      aoa_bound_time <= {TIME_W{1'b0}};
      aoa_bound_time_prev <= {TIME_W{1'b0}};
      aoa_est_wait <= 2'd0;
      aoa_est_done <= 1'b0;
      aoa_slip_first_close <= {SYM_COUNT_W{1'b0}};
      aoa_slip_adjust <= 2'sd0;
      aoa_residual <= {ACQ_DRIFT_W{1'b0}};
      aoa_closed_any <= 1'b0;
      aoa_closed_period <= {SYM_COUNT_W{1'b0}};
      aoa_pending <= 1'b0;
      aoa_pending_period <= {SYM_COUNT_W{1'b0}};
      aoa_pending_last <= 1'b0;
      aoa_acq_restart <= 1'b0;
      aoa_acq_period_start <= 1'b0;
      aoa_acq_slip <= AOA_SLIP_NONE;
      aoa_acq_stop <= 1'b0;
      aoa_acq_judge <= 1'b0;
      aoa_acq_judge_period <= {SYM_COUNT_W{1'b0}};
      aoa_acq_judge_last <= 1'b0;
      aoa_acq_end <= 1'b0;
      aoa_acq_end_status <= AOA_ST_OK;
      aoa_acq_symbols <= {SYM_COUNT_W{1'b0}};
      aoa_acq_base_time <= {TIME_W{1'b0}};
      aoa_acq_marker_time <= {TIME_W{1'b0}};
      aoa_acq_drift <= {AOA_DRIFT_W{1'b0}};
      aoa_acq_slip_start <= {AOA_SLIP_START_W{1'b0}};
      aoa_acq_busy <= 1'b0;
    end else begin
      aoa_acq_restart <= 1'b0;
      aoa_acq_period_start <= 1'b0;
      aoa_acq_stop <= 1'b0;
      aoa_acq_judge <= 1'b0;
      aoa_acq_end <= 1'b0;

      // boundaries and slips of the running frame
      if (aoa_tracking) begin
        aoa_bound_left <= aoa_bound_left - PAIR_SAMPLES + (aoa_bound_now ? PERIOD_SAMPLES : {LEFT_W{1'b0}}) +
            aoa_slip_add;
      end
      if (aoa_bound_now) begin
        aoa_bounds <= aoa_bounds + 1'b1;
        aoa_bound_time_prev <= aoa_bound_time;
        aoa_bound_time <= aoa_bound_stamp;
        if (aoa_bounds == {SYM_COUNT_W{1'b0}}) begin
          aoa_acq_base_time <= aoa_bound_stamp;
        end
      end
      // The tracked distance takes the slip a cycle after the output, which
      // keeps the close off the distance adder. A slip code is the slip in
      // two's complement.
      aoa_slip_adjust <= 2'sd0;
      if (aoa_slip_update) begin
        aoa_acq_slip <= aoa_slip_next;
        aoa_slip_adjust <= aoa_slip_next;
        if (aoa_slip_due) begin
          aoa_residual <= aoa_residual_wrapped;
        end
      end
      if (!aoa_est_done) begin
        aoa_residual <= {ACQ_DRIFT_W{1'b0}};
      end

      if (aoa_fsm == AOA_ACQ_RESULT) begin
        // A receive-path reset clears a result still being computed, so the
        // frame ends again as aborted unless its result goes out now.
        if (aoa_result_push) begin
          aoa_acq_busy <= 1'b0;
          if (aoa_rx_on) begin
            aoa_fsm <= AOA_ACQ_SEARCH;
            aoa_acq_restart <= 1'b1;
          end else begin
            aoa_fsm <= AOA_ACQ_IDLE;
          end
        end else if (host_rx_reset) begin
          end_frame(AOA_ST_ABORTED);
        end
      end else if (!aoa_rx_on) begin
        // disable, suspend or receive-path reset
        if (aoa_in_frame) begin
          end_frame(AOA_ST_ABORTED);
        end else begin
          if (aoa_fsm != AOA_ACQ_IDLE) begin
            aoa_acq_restart <= 1'b1;
          end
          aoa_fsm <= AOA_ACQ_IDLE;
        end
      end else begin
        case (aoa_fsm)
          AOA_ACQ_IDLE: begin
            aoa_fsm <= AOA_ACQ_SEARCH;
            aoa_acq_restart <= 1'b1;
          end

          AOA_ACQ_SEARCH: begin
            if (acq_det_hit) begin
              aoa_fsm <= AOA_ACQ_ESTIMATE;
              aoa_acq_busy <= 1'b1;
              aoa_min_symbols <= cfg_min_symbols;
              aoa_symbols_seen <= {SYM_COUNT_W{1'b0}};
              aoa_marker_seen <= 1'b0;
              aoa_start_armed <= 1'b1;
              aoa_start_cycle <= aoa_start_next;
              aoa_bounds <= {SYM_COUNT_W{1'b0}};
              aoa_closed_any <= 1'b0;
              aoa_pending <= 1'b0;
              aoa_est_wait <= 2'd0;
              aoa_est_done <= 1'b0;
            end
          end

          default: begin
            if (acq_trk_valid) begin
              aoa_symbols_seen <= aoa_symbols_seen + 1'b1;
            end

            // period 0
            if (aoa_start_now) begin
              aoa_start_armed <= 1'b0;
              aoa_acq_period_start <= 1'b1;
              aoa_tracking <= 1'b1;
              aoa_bound_left <= {{(LEFT_W - 1) {1'b0}}, START_LANE};
            end

            // The estimate counts as done once the first residual has been
            // through its pipeline. A period that begins in that cycle is
            // the first with slips.
            aoa_est_wait <= {aoa_est_wait[0], aoa_acq_estimated};
            if (aoa_est_wait[1] && !aoa_est_done) begin
              aoa_est_done <= 1'b1;
              aoa_fsm <= AOA_ACQ_SUM;
              aoa_slip_first_close <= aoa_bounds - 1'b1;
              aoa_acq_slip_start <= aoa_bounds[AOA_SLIP_START_W-1:0];
              aoa_acq_drift <= aoa_acq_drift_estimate[AOA_DRIFT_W-1:0];
            end

            if (aoa_taps_close) begin
              aoa_closed_any <= 1'b1;
              aoa_closed_period <= aoa_taps_period;
            end

            if (aoa_timeout) begin
              end_frame(AOA_ST_MARKER_TIMEOUT);
            end else if (aoa_lost) begin
              end_frame(AOA_ST_LOST_LOCK);
            end else if (aoa_short) begin
              end_frame(AOA_ST_SHORT_PREAMBLE);
            end else begin
              if (aoa_decide_live) begin
                if (aoa_acq_decide_marker) begin
                  aoa_marker_seen <= 1'b1;
                  aoa_acq_symbols <= aoa_decide_symbols;
                  aoa_acq_marker_time <= aoa_bound_time_prev;
                end
                if (!aoa_decide_closed) begin
                  aoa_pending <= 1'b1;
                  aoa_pending_period <= aoa_decide_period;
                  aoa_pending_last <= aoa_acq_decide_marker;
                end
              end
              if (aoa_pending_closed) begin
                aoa_pending <= 1'b0;
              end
              if (aoa_judge_now) begin
                aoa_acq_judge <= 1'b1;
                aoa_acq_judge_period <= aoa_judge_direct ? aoa_decide_period : aoa_pending_period;
                aoa_acq_judge_last <= aoa_judge_last_now;
                if (aoa_judge_last_now) begin
                  end_frame(AOA_ST_OK);
                end
              end
            end
          end
        endcase
      end
    end
  end

endmodule
