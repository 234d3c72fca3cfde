// Schedule and frame assertions of the cross-product unit, bound to sfu_aoa_xprod

module sfu_aoa_xprod_checker #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    aoa_taps_close,
    aoa_taps_period,
    aoa_taps_hold_a,
    aoa_taps_hold_b,
    aoa_acq_judge,
    aoa_acq_judge_period,
    aoa_acq_judge_last,
    aoa_acq_end,
    aoa_acq_end_status,
    aoa_xprod_done,
    aoa_xprod_sat,
    aoa_angle_rd_tap,
    aoa_xprod_rd_p_re,
    aoa_xprod_rd_p_im,
    aoa_xprod_rd_e_a,
    aoa_xprod_rd_e_b,
    xprod_start,
    xprod_fetch,
    xprod_run,
    xprod_first,
    xprod_period_end_s7,
    xprod_lane_noise,
    xprod_lane_sat,
    xprod_window_update_s7,
    xprod_group_s7
);

  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  localparam MULS = AOA_MULTIPLIERS;
  localparam GROUPS = (WINDOW + MULS - 1) / MULS;
  localparam ROUNDS = (AOA_NOISE_TAPS + MULS - 1) / MULS;
  localparam SCHEDULE = 7 * GROUPS + 4 * ROUNDS;

  input logic clk;
  input logic rst_n;
  input logic aoa_taps_close;
  input logic [SYM_COUNT_W-1:0] aoa_taps_period;
  input logic [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  input logic [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  input logic aoa_acq_judge;
  input logic [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  input logic aoa_acq_judge_last;
  input logic aoa_acq_end;
  input logic [RES_STATUS_W-1:0] aoa_acq_end_status;
  input logic aoa_xprod_done;
  input logic aoa_xprod_sat;
  input logic [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;
  input logic [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  input logic [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  input logic [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  input logic [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;
  input logic xprod_start;
  input logic xprod_fetch;
  input logic xprod_run;
  input logic xprod_first;
  input logic xprod_period_end_s7;
  input logic [MULS-1:0] xprod_lane_noise;
  input logic [MULS-1:0] xprod_lane_sat;
  input logic xprod_window_update_s7;
  input logic [$clog2(GROUPS)-1:0] xprod_group_s7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // our own view of the judgments
  // A period counts as judged when its judgment came from its close up to
  // JD - 1 cycles after it, and a frame runs from period 0's close to an
  // end with an error or to its done.
  int xprod_since_close;
  logic [SYM_COUNT_W-1:0] xprod_closed_period;
  logic xprod_seen_judged;
  logic xprod_seen_last;
  logic xprod_in_frame;
  logic xprod_last_started;
  logic xprod_running_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_since_close <= 1 << 20;
      xprod_closed_period <= '0;
      xprod_seen_judged <= 1'b0;
      xprod_seen_last <= 1'b0;
      xprod_in_frame <= 1'b0;
      xprod_last_started <= 1'b0;
      xprod_running_last <= 1'b0;
    end else begin
      automatic int since = aoa_taps_close ? 0 : xprod_since_close;
      automatic
      logic [SYM_COUNT_W-1:0]
      period = aoa_taps_close ? aoa_taps_period : xprod_closed_period;
      automatic logic judged = aoa_taps_close ? 1'b0 : xprod_seen_judged;
      automatic logic last = aoa_taps_close ? 1'b0 : xprod_seen_last;
      if (aoa_acq_judge && aoa_acq_judge_period == period && since < AOA_JUDGE_DELAY) begin
        judged = 1'b1;
        last   = aoa_acq_judge_last;
      end
      xprod_since_close <= since + 1;
      xprod_closed_period <= period;
      xprod_seen_judged <= judged;
      xprod_seen_last <= last;
      if (aoa_acq_end && aoa_acq_end_status != AOA_ST_OK) xprod_in_frame <= 1'b0;
      else if (aoa_taps_close && aoa_taps_period == '0) xprod_in_frame <= 1'b1;
      else if (aoa_xprod_done) xprod_in_frame <= 1'b0;
      if (xprod_start) xprod_running_last <= xprod_seen_last;
      if (aoa_acq_end && aoa_acq_end_status != AOA_ST_OK) xprod_last_started <= 1'b0;
      else if (xprod_start && xprod_seen_last) xprod_last_started <= 1'b1;
      else if (aoa_xprod_done) xprod_last_started <= 1'b0;
    end
  end

  // products only for judged periods, at their time
  a_start_judged :
  assert property (xprod_start |-> xprod_seen_judged && xprod_in_frame)
  else $error("products started for a period that was not judged");

  a_start_on_time :
  assert property (xprod_start |-> xprod_since_close == AOA_JUDGE_DELAY)
  else $error("products started %0d cycles after the close", xprod_since_close);

  a_judged_starts :
  assert property (xprod_since_close == AOA_JUDGE_DELAY && xprod_seen_judged && xprod_in_frame &&
      !(aoa_acq_end && aoa_acq_end_status != AOA_ST_OK) |-> xprod_start)
  else $error("judged period %0d skipped", xprod_closed_period);

  // no product after the holding bank changes
  a_bank_read_in_time :
  assert property (aoa_taps_close |-> !xprod_run && !xprod_fetch)
  else $error("holding bank changed under a running period");

  a_schedule_length :
  assert property (xprod_start |=> xprod_run [* SCHEDULE] ##1 !xprod_run)
  else $error("the products of a period did not take %0d cycles", SCHEDULE);

  a_products_in_budget :
  assert property (xprod_start |-> ##[1:AOA_PROD_BUDGET+AOA_PROD_PIPE-1] xprod_period_end_s7)
  else $error("products not in the sums within %0d cycles", AOA_PROD_BUDGET + AOA_PROD_PIPE);

  a_noise_first :
  assert property (|xprod_lane_noise |-> !xprod_period_end_s7)
  else $error("noise and window updates in one cycle");

  // The marker period's products are in the sums JD + T + 7 cycles after
  // its close, and closes come further apart than that.
  a_done_latency :
  assert property (aoa_xprod_done |-> xprod_since_close == AOA_JUDGE_DELAY + SCHEDULE + 7)
  else $error("done %0d cycles after the close", xprod_since_close);

  // Rings
  // A multiplier's ring turns once per update, so the tap updated must be
  // the one at the head, and every ring is back in tap order at a close.
  for (genvar lane = 0; lane < MULS; lane++) begin : g_ring
    localparam ENTRIES = (WINDOW - lane + MULS - 1) / MULS;
    wire real_tap = lane + MULS * int'(xprod_group_s7) < WINDOW;
    int turn;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) turn <= 0;
      else if (xprod_window_update_s7 && real_tap) turn <= (turn == ENTRIES - 1) ? 0 : turn + 1;
    end

    a_ring_head :
    assert property (xprod_window_update_s7 && real_tap |-> int'(xprod_group_s7) == turn)
    else $error("lane %0d updated group %0d with ring turn %0d", lane, xprod_group_s7, turn);

    a_ring_home :
    assert property (aoa_taps_close |-> turn == 0)
    else $error("lane %0d ring left at turn %0d", lane, turn);
  end

  // done only after a judged last period
  a_done_pulse :
  assert property (aoa_xprod_done |=> !aoa_xprod_done)
  else $error("done longer than one cycle");

  a_done_after_last :
  assert property (aoa_xprod_done |-> xprod_last_started && xprod_running_last)
  else $error("done without a judged marker period");

  a_done_at_end :
  assert property (aoa_xprod_done |-> $past(xprod_period_end_s7))
  else $error("done before the last update of the period");

  // Sums per tap
  // We add every tap's own products into a copy of its sums when the unit
  // starts a period, with the bank of that period, and compare the read
  // port with the copy after each close and after done, when no update is
  // in flight. A product summed on another tap, or a period summed twice or
  // not at all, shows on the tap that is read.
  function automatic logic [AOA_SUM_W-1:0] add_signed(logic [AOA_SUM_W-1:0] old,
                                                      logic signed [35:0] value);
    logic signed [AOA_SUM_W+1:0] sum = (AOA_SUM_W + 2)'(signed'(old)) + (AOA_SUM_W + 2)'(value);
    if (sum > (AOA_SUM_W + 2)'(2 ** (AOA_SUM_W - 1) - 1)) return {1'b0, {(AOA_SUM_W - 1) {1'b1}}};
    if (sum < -(AOA_SUM_W + 2)'(2 ** (AOA_SUM_W - 1))) return {1'b1, {(AOA_SUM_W - 1) {1'b0}}};
    return sum[AOA_SUM_W-1:0];
  endfunction

  function automatic logic [AOA_SUM_W-1:0] add_unsigned(logic [AOA_SUM_W-1:0] old,
                                                        logic signed [35:0] value);
    logic [AOA_SUM_W:0] sum = {1'b0, old} + (AOA_SUM_W + 1)'(value);
    return sum[AOA_SUM_W] ? '1 : sum[AOA_SUM_W-1:0];
  endfunction

  function automatic logic signed [35:0] operand(logic [AOA_HOLD_W-1:0] hold, int tap, int part);
    return 36'(signed'(hold[AOA_TAP_PAIR_W*tap+AOA_TAP_W*part+AOA_OPND_SHIFT+:AOA_OPND_W]));
  endfunction

  logic [4*AOA_SUM_W-1:0] xprod_copy[WINDOW];
  logic xprod_copy_valid;
  logic xprod_compare;
  logic [AOA_TAP_INDEX_W-1:0] xprod_read_tap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_copy_valid <= 1'b0;
      xprod_compare <= 1'b0;
    end else begin
      if (xprod_start) xprod_copy_valid <= 1'b1;
      xprod_compare <= xprod_copy_valid && (aoa_taps_close || aoa_xprod_done);
    end
  end

  always_ff @(posedge clk) begin
    xprod_read_tap <= aoa_angle_rd_tap;
    if (xprod_start) begin
      for (int tap = 0; tap < WINDOW; tap++) begin
        automatic logic signed [35:0] a_i = operand(aoa_taps_hold_a, tap, 0);
        automatic logic signed [35:0] a_q = operand(aoa_taps_hold_a, tap, 1);
        automatic logic signed [35:0] b_i = operand(aoa_taps_hold_b, tap, 0);
        automatic logic signed [35:0] b_q = operand(aoa_taps_hold_b, tap, 1);
        automatic logic [4*AOA_SUM_W-1:0] old = xprod_first ? '0 : xprod_copy[tap];
        xprod_copy[tap] <= {
          add_unsigned(old[3*AOA_SUM_W+:AOA_SUM_W], b_i * b_i + b_q * b_q),
          add_unsigned(old[2*AOA_SUM_W+:AOA_SUM_W], a_i * a_i + a_q * a_q),
          add_signed(old[AOA_SUM_W+:AOA_SUM_W], a_i * b_q - a_q * b_i),
          add_signed(old[0+:AOA_SUM_W], a_i * b_i + a_q * b_q)
        };
      end
    end
  end

  logic [4*AOA_SUM_W-1:0] xprod_read_copy;

  always_comb begin
    xprod_read_copy = '0;
    for (int tap = 0; tap < WINDOW; tap++) begin
      if (int'(xprod_read_tap) == tap) xprod_read_copy = xprod_copy[tap];
    end
  end

  wire [4*AOA_SUM_W-1:0] xprod_read_sums = {
    aoa_xprod_rd_e_b, aoa_xprod_rd_e_a, aoa_xprod_rd_p_im, aoa_xprod_rd_p_re
  };

  a_sums :
  assert property (xprod_compare |-> xprod_read_sums == xprod_read_copy)
  else $error("tap %0d sums %h, expected %h", xprod_read_tap, xprod_read_sums, xprod_read_copy);

  // The flag moves only with an update, or clears when a frame's first
  // period starts.
  a_sat_with_update :
  assert property (!(|xprod_lane_sat) && !(xprod_start && xprod_first) |=> $stable(aoa_xprod_sat))
  else $error("saturation flag changed with no update");

endmodule

bind sfu_aoa_xprod sfu_aoa_xprod_checker #(
    .FFT_N (FFT_N),
    .WINDOW(WINDOW)
) u_aoa_xprod_checker (
    .clk(clk),
    .rst_n(rst_n),
    .aoa_taps_close(aoa_taps_close),
    .aoa_taps_period(aoa_taps_period),
    .aoa_taps_hold_a(aoa_taps_hold_a),
    .aoa_taps_hold_b(aoa_taps_hold_b),
    .aoa_acq_judge(aoa_acq_judge),
    .aoa_acq_judge_period(aoa_acq_judge_period),
    .aoa_acq_judge_last(aoa_acq_judge_last),
    .aoa_acq_end(aoa_acq_end),
    .aoa_acq_end_status(aoa_acq_end_status),
    .aoa_xprod_done(aoa_xprod_done),
    .aoa_xprod_sat(aoa_xprod_sat),
    .aoa_angle_rd_tap(aoa_angle_rd_tap),
    .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
    .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
    .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
    .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
    .xprod_start(xprod_start),
    .xprod_fetch(xprod_fetch),
    .xprod_run(xprod_run),
    .xprod_first(xprod_first),
    .xprod_period_end_s7(xprod_period_end_s7),
    .xprod_lane_noise(xprod_lane_noise),
    .xprod_lane_sat(xprod_lane_sat),
    .xprod_window_update_s7(xprod_window_update_s7),
    .xprod_group_s7(xprod_group_s7)
);
