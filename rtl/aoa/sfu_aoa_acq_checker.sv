// Handshake and invariant assertions of the angle-of-arrival acquisition, bound to its frame control

module sfu_aoa_acq_checker #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    cfg_rx_enable,
    aoa_rx_on,
    acq_det_hit,
    aoa_taps_close,
    aoa_taps_period,
    aoa_result_push,
    aoa_acq_decide,
    aoa_acq_period_start,
    aoa_acq_slip,
    aoa_acq_stop,
    aoa_acq_judge,
    aoa_acq_judge_period,
    aoa_acq_judge_last,
    aoa_acq_end,
    aoa_acq_end_status,
    aoa_acq_busy,
    aoa_acq_state,
    aoa_acq_dc_freeze,
    aoa_tracking,
    aoa_bound_left,
    aoa_bound_now,
    aoa_bounds,
    aoa_est_done,
    aoa_decide_live
);

  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;
  input logic cfg_rx_enable;
  input logic aoa_rx_on;
  input logic acq_det_hit;
  input logic aoa_taps_close;
  input logic [SYM_COUNT_W-1:0] aoa_taps_period;
  input logic aoa_result_push;
  input logic aoa_acq_decide;
  input logic aoa_acq_period_start;
  input logic [1:0] aoa_acq_slip;
  input logic aoa_acq_stop;
  input logic aoa_acq_judge;
  input logic [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  input logic aoa_acq_judge_last;
  input logic aoa_acq_end;
  input logic [RES_STATUS_W-1:0] aoa_acq_end_status;
  input logic aoa_acq_busy;
  input logic [ACQ_STATE_W-1:0] aoa_acq_state;
  input logic aoa_acq_dc_freeze;
  input logic aoa_tracking;
  input logic signed [LOG2N+1:0] aoa_bound_left;
  input logic aoa_bound_now;
  input logic [SYM_COUNT_W-1:0] aoa_bounds;
  input logic aoa_est_done;
  input logic aoa_decide_live;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // period 0
  a_start_pulse :
  assert property (aoa_acq_period_start |=> !aoa_acq_period_start)
  else $error("period start longer than one cycle");

  a_start_once :
  assert property (aoa_acq_period_start |-> aoa_bounds == '0 && aoa_acq_state == AOA_ACQ_ESTIMATE)
  else $error("period start with %0d boundaries passed in state %0d", aoa_bounds, aoa_acq_state);

  a_start_is_boundary :
  assert property (aoa_acq_period_start |-> aoa_bound_now)
  else $error("period start off the tracked boundary");

  // boundaries and slips
  a_boundary_ahead :
  assert property (aoa_tracking |-> aoa_bound_left >= 0)
  else $error("boundary passed unseen, distance %0d", aoa_bound_left);

  a_slip_code :
  assert property (aoa_acq_slip inside {AOA_SLIP_NONE, AOA_SLIP_LATER, AOA_SLIP_EARLIER})
  else $error("slip code %b", aoa_acq_slip);

  a_slip_after_close :
  assert property (!$stable(aoa_acq_slip) |-> $past(aoa_taps_close) || aoa_acq_end)
  else $error("slip changed away from a close");

  a_slip_held :
  assert property (aoa_tracking && aoa_bound_left <= 17 |-> $stable(aoa_acq_slip))
  else $error("slip changed %0d samples before its boundary", aoa_bound_left);

  a_close_period :
  assert property (aoa_taps_close && aoa_tracking |->
      aoa_taps_period + 2'd2 == aoa_bounds + (aoa_bound_now ? 1'b1 : 1'b0))
  else $error("close of period %0d with %0d boundaries passed", aoa_taps_period, aoa_bounds);

  a_estimate_after_start :
  assert property ($rose(aoa_est_done) |-> aoa_bounds != '0)
  else $error("estimate done before period 0");

  // judgments
  logic [SYM_COUNT_W-1:0] aoa_next_judge;
  logic [SYM_COUNT_W-1:0] aoa_last_decided;
  logic aoa_decided_any;
  logic aoa_closed_any;
  logic [SYM_COUNT_W-1:0] aoa_closed_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_next_judge <= '0;
      aoa_last_decided <= '0;
      aoa_decided_any <= 1'b0;
      aoa_closed_any <= 1'b0;
      aoa_closed_period <= '0;
    end else begin
      if (aoa_taps_close) begin
        aoa_closed_any <= 1'b1;
        aoa_closed_period <= aoa_taps_period;
      end
      if (aoa_acq_period_start) begin
        aoa_next_judge <= '0;
        aoa_decided_any <= 1'b0;
        aoa_closed_any <= 1'b0;
      end else if (aoa_acq_judge) begin
        aoa_next_judge <= aoa_acq_judge_period + 1'b1;
      end
      if (aoa_decide_live) begin
        aoa_last_decided <= aoa_bounds;
        aoa_decided_any  <= 1'b1;
      end
    end
  end

  a_decide_once :
  assert property (aoa_decide_live |-> !aoa_decided_any || aoa_bounds != aoa_last_decided)
  else $error("two decisions between boundaries %0d and %0d", aoa_bounds - 1, aoa_bounds);

  a_decide_off_boundary :
  assert property (aoa_acq_decide && aoa_tracking |-> !aoa_bound_now)
  else $error("decision in the cycle of a boundary");

  a_judge_pulse :
  assert property (aoa_acq_judge |=> !aoa_acq_judge)
  else $error("judgment longer than one cycle");

  a_judge_order :
  assert property (aoa_acq_judge |-> aoa_acq_judge_period == aoa_next_judge)
  else $error("judged period %0d, expected %0d", aoa_acq_judge_period, aoa_next_judge);

  a_judge_after_close :
  assert property (aoa_acq_judge |-> aoa_closed_any && aoa_closed_period == aoa_acq_judge_period)
  else $error("period %0d judged before its close", aoa_acq_judge_period);

  a_judge_in_time :
  assert property (aoa_taps_close && aoa_tracking && !aoa_acq_end |->
      ##[1:AOA_JUDGE_DELAY-1] (aoa_acq_judge || aoa_acq_end))
  else $error("no judgment of period %0d within %0d cycles of its close", $sampled(aoa_taps_period),
               AOA_JUDGE_DELAY - 1);

  a_last_ends :
  assert property (aoa_acq_judge && aoa_acq_judge_last |-> aoa_acq_end &&
      aoa_acq_end_status == AOA_ST_OK)
  else $error("marker period judged without an OK end");

  // frame ends
  a_end_pulse :
  assert property (aoa_acq_end |=> !aoa_acq_end)
  else $error("end longer than one cycle");

  a_end_status :
  assert property (aoa_acq_end |-> aoa_acq_end_status inside {AOA_ST_OK, AOA_ST_LOST_LOCK,
      AOA_ST_MARKER_TIMEOUT, AOA_ST_SHORT_PREAMBLE, AOA_ST_ABORTED})
  else $error("end with status %0d", aoa_acq_end_status);

  a_ok_with_last :
  assert property (aoa_acq_end && aoa_acq_end_status == AOA_ST_OK |->
      aoa_acq_judge && aoa_acq_judge_last)
  else $error("OK end without the marker period's judgment");

  a_end_in_frame :
  assert property (aoa_acq_end |-> aoa_acq_busy && aoa_acq_state == AOA_ACQ_RESULT)
  else $error("end outside a frame");

  a_stop_with_end :
  assert property (aoa_acq_stop == aoa_acq_end)
  else $error("stop and end apart");

  a_busy_until_push :
  assert property (aoa_acq_busy && !aoa_result_push |=> aoa_acq_busy)
  else $error("busy dropped without a push");

  a_busy_ends_at_push :
  assert property (aoa_acq_state == AOA_ACQ_RESULT && aoa_result_push |=> !aoa_acq_busy)
  else $error("busy held after the push");

  a_freeze_busy :
  assert property (aoa_acq_dc_freeze == aoa_acq_busy)
  else $error("DC freeze apart from busy");

  a_state_code :
  assert property (aoa_acq_state inside {AOA_ACQ_IDLE, AOA_ACQ_SEARCH, AOA_ACQ_ESTIMATE,
      AOA_ACQ_SUM, AOA_ACQ_RESULT})
  else $error("state code %0d", aoa_acq_state);

  a_busy_state :
  assert property (aoa_acq_busy == (aoa_acq_state inside {AOA_ACQ_ESTIMATE, AOA_ACQ_SUM,
      AOA_ACQ_RESULT}))
  else $error("busy %0d in state %0d", aoa_acq_busy, aoa_acq_state);

  // code guard over the frame
  // A frame uses the code from its detection on: acquisition tracks, estimates and tests
  // for the marker on the correlator, which reads host_code in every cycle, until the
  // frame ends; the taps copy the code at period 0 and correlate every period with the
  // copy up to the marker period's close and judgment; the products of the judged
  // periods and the angle come from those taps up to the push. We follow each use from
  // its own handshakes, apart from busy. The guard's sources are RX_ENABLE and busy, and a
  // code write taken in one cycle changes the code at the edge after it, so a cycle of use
  // needs the guard in that cycle and in the one before.
  wire aoa_guard = cfg_rx_enable || aoa_acq_busy;
  wire aoa_det_accept = aoa_acq_state == AOA_ACQ_SEARCH && acq_det_hit && aoa_rx_on;
  logic aoa_use_acq;
  logic aoa_use_taps;
  logic aoa_use_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_use_acq <= 1'b0;
      aoa_use_taps <= 1'b0;
      aoa_use_result <= 1'b0;
    end else begin
      if (aoa_det_accept) aoa_use_acq <= 1'b1;
      else if (aoa_acq_end) aoa_use_acq <= 1'b0;
      if (aoa_acq_period_start) aoa_use_taps <= 1'b1;
      else if (aoa_acq_end || (aoa_acq_judge && aoa_acq_judge_last)) aoa_use_taps <= 1'b0;
      if (aoa_acq_end) aoa_use_result <= 1'b1;
      else if (aoa_result_push) aoa_use_result <= 1'b0;
    end
  end

  wire aoa_code_in_use = aoa_det_accept || aoa_use_acq || aoa_acq_period_start || aoa_use_taps ||
      aoa_acq_end || aoa_use_result;

  a_guard_over_code_use :
  assert property (aoa_code_in_use |-> aoa_guard && $past(aoa_guard))
  else $error("code in use (acquisition %0d, taps %0d, result %0d) without the guard: %s",
               $sampled(aoa_use_acq || aoa_det_accept), $sampled(aoa_use_taps ||
               aoa_acq_period_start), $sampled(aoa_use_result || aoa_acq_end), $sformatf(
               "RX_ENABLE %0d, busy %0d, before %0d", $sampled(cfg_rx_enable),
               $sampled(aoa_acq_busy), $past(aoa_guard)));

  a_sum_after_estimate :
  assert property (aoa_acq_state == AOA_ACQ_SUM |-> aoa_est_done)
  else $error("summing before the estimate");

endmodule

bind sfu_aoa_acq_frame sfu_aoa_acq_checker #(
    .FFT_N (FFT_N),
    .WINDOW(WINDOW)
) u_aoa_acq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_rx_enable(cfg_rx_enable),
    .aoa_rx_on(aoa_rx_on),
    .acq_det_hit(acq_det_hit),
    .aoa_taps_close(aoa_taps_close),
    .aoa_taps_period(aoa_taps_period),
    .aoa_result_push(aoa_result_push),
    .aoa_acq_decide(aoa_acq_decide),
    .aoa_acq_period_start(aoa_acq_period_start),
    .aoa_acq_slip(aoa_acq_slip),
    .aoa_acq_stop(aoa_acq_stop),
    .aoa_acq_judge(aoa_acq_judge),
    .aoa_acq_judge_period(aoa_acq_judge_period),
    .aoa_acq_judge_last(aoa_acq_judge_last),
    .aoa_acq_end(aoa_acq_end),
    .aoa_acq_end_status(aoa_acq_end_status),
    .aoa_acq_busy(aoa_acq_busy),
    .aoa_acq_state(aoa_acq_state),
    .aoa_acq_dc_freeze(aoa_acq_dc_freeze),
    .aoa_tracking(aoa_tracking),
    .aoa_bound_left(aoa_bound_left),
    .aoa_bound_now(aoa_bound_now),
    .aoa_bounds(aoa_bounds),
    .aoa_est_done(aoa_est_done),
    .aoa_decide_live(aoa_decide_live)
);
