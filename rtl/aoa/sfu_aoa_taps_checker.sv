// Period and slip assertions of the tap correlators, bound to sfu_aoa_taps

module sfu_aoa_taps_checker #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    aoa_acq_period_start,
    aoa_acq_stop,
    aoa_acq_slip,
    aoa_taps_close,
    aoa_taps_period,
    aoa_taps_hold_a,
    aoa_taps_hold_b,
    aoa_taps_noise_a,
    aoa_taps_noise_b,
    taps_active,
    taps_restart,
    taps_use0,
    taps_use1,
    taps_offset0,
    taps_offset1,
    taps_end,
    taps_slip,
    taps_take_slip,
    taps_fresh_s1,
    taps_close_s1,
    taps_close_s2,
    taps_pending,
    taps_code,
    host_code
);

  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;
  input logic aoa_acq_period_start;
  input logic aoa_acq_stop;
  input logic [1:0] aoa_acq_slip;
  input logic aoa_taps_close;
  input logic [SYM_COUNT_W-1:0] aoa_taps_period;
  input logic [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  input logic [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  input logic [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_a;
  input logic [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_b;
  input logic taps_active;
  input logic taps_restart;
  input logic taps_use0;
  input logic taps_use1;
  input logic [LOG2N-1:0] taps_offset0;
  input logic [LOG2N-1:0] taps_offset1;
  input logic taps_end;
  input logic [1:0] taps_slip;
  input logic taps_take_slip;
  input logic taps_fresh_s1;
  input logic taps_close_s1;
  input logic taps_close_s2;
  input logic taps_pending;
  input logic [CODE_W-1:0] taps_code;
  input logic [CODE_W-1:0] host_code;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // requests
  a_start_or_stop :
  assert property (!(aoa_acq_period_start && aoa_acq_stop))
  else $error("period start and stop in one cycle");

  a_slip_code :
  assert property (taps_take_slip |-> aoa_acq_slip != 2'b10)
  else $error("slip code 2'b10 taken");

  // close once per period
  a_close_spacing :
  assert property (aoa_taps_close |=> !aoa_taps_close [* FFT_N / 2 - 2])
  else $error("two closes within %0d cycles", FFT_N / 2 - 1);

  a_close_after_end :
  assert property (taps_end |-> ##3 aoa_taps_close)
  else $error("period ended without a close");

  a_close_from_end :
  assert property (aoa_taps_close |-> $past(taps_end, 3))
  else $error("close without a period end");

  logic [SYM_COUNT_W-1:0] taps_expect_period;
  logic taps_expect_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_expect_period <= '0;
      taps_expect_known  <= 1'b0;
    end else if (taps_restart) begin
      taps_expect_period <= '0;
      taps_expect_known  <= 1'b1;
    end else if (aoa_taps_close) begin
      taps_expect_period <= aoa_taps_period + 1'b1;
    end
  end

  a_period_order :
  assert property (aoa_taps_close && taps_expect_known && !$past(
      taps_restart
  ) && !$past(
      taps_restart, 2
  ) && !$past(
      taps_restart, 3
  ) |-> aoa_taps_period == taps_expect_period)
  else $error("closed period %0d, expected %0d", aoa_taps_period, taps_expect_period);

  // slips and bases
  // We count every sample the unit takes or skips from the start of period
  // 0, note the base of each period and check that the next base lies N
  // plus the slip later, and that a period holds N samples, or N - 1 after
  // a slip of -1.
  longint taps_sample;
  longint taps_base;
  int taps_taken;
  logic [1:0] taps_slip_used;
  logic taps_base_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_sample <= 0;
      taps_base <= 0;
      taps_taken <= 0;
      taps_slip_used <= AOA_SLIP_NONE;
      taps_base_known <= 1'b0;
    end else begin
      automatic longint sample = taps_restart ? 0 : taps_sample;
      automatic int taken = taps_restart ? 0 : taps_taken;
      automatic logic [1:0] slip_code = taps_end ? taps_slip : taps_slip_used;
      for (int lane = 0; lane < 2; lane++) begin
        automatic logic used = (lane == 0) ? taps_use0 : taps_use1;
        automatic logic [LOG2N-1:0] offset = (lane == 0) ? taps_offset0 : taps_offset1;
        if (used && offset == '0) begin
          if (taps_base_known && !taps_restart) begin
            automatic longint step = sample + lane - taps_base;
            automatic
            longint
            slip = slip_code == AOA_SLIP_LATER ? 1 : (slip_code == AOA_SLIP_EARLIER ? -1 : 0);
            a_base_step :
            assert (step == FFT_N + slip)
            else $error("base moved by %0d samples with a slip of %0d", step, slip);
            a_period_samples :
            assert (taken == FFT_N + ((slip < 0) ? -1 : 0))
            else $error("period of %0d samples with a slip of %0d", taken, slip);
          end
          taps_base <= sample + lane;
          taken = 0;
        end
        if (used) taken++;
      end
      taps_sample <= sample + 2;
      taps_taken  <= taken;
      if (taps_end) taps_slip_used <= taps_slip;
      if (taps_restart) taps_base_known <= 1'b1;
      else if (!taps_active) taps_base_known <= 1'b0;
    end
  end

  a_slip_between_bases :
  assert property (taps_end |-> taps_slip inside {AOA_SLIP_NONE, AOA_SLIP_LATER, AOA_SLIP_EARLIER})
  else $error("period ended with slip code %b", taps_slip);

  // The held taps change only when a period closes, and the adders restart
  // only after a close or at period 0, so a slip never moves a sum.
  a_hold_stable :
  assert property (!taps_close_s2 |=> $stable(
      {aoa_taps_hold_a, aoa_taps_hold_b, aoa_taps_noise_a, aoa_taps_noise_b}
  ))
  else $error("holding bank changed without a close");

  a_fresh_at_boundary :
  assert property (taps_fresh_s1 |-> $past(taps_close_s1 || taps_restart))
  else $error("adders restarted inside a period");

  // chip copy
  // In the cycle that adds offsets 4m to 4m + 3, entry j of the copy holds
  // chip m - j of the code, so every tap meets the chip of its own lag.
  logic [LOG2N-1:0] taps_waiting_offset;
  logic taps_turned;
  logic [LOG2N-3:0] taps_turn_chip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_waiting_offset <= '0;
      taps_turned <= 1'b0;
      taps_turn_chip <= '0;
    end else begin
      taps_turned <= (taps_use0 && taps_offset0[1:0] == 2'd0) || (taps_pending && !taps_restart);
      taps_turn_chip <= (taps_use0 && taps_offset0[1:0] == 2'd0) ? taps_offset0[LOG2N-1:2] :
          taps_waiting_offset[LOG2N-1:2];
      if (taps_use1 && taps_offset1[1:0] == 2'd0) taps_waiting_offset <= taps_offset1;
    end
  end

  for (genvar tap = 0; tap < WINDOW + AOA_NOISE_TAPS; tap++) begin : g_chip
    localparam ENTRY = ((tap < WINDOW) ? tap : AOA_NOISE_LAG + tap - WINDOW) / 4;
    wire [LOG2N-3:0] chip = taps_turn_chip - (LOG2N - 2)'(ENTRY);

    a_chip_copy :
    assert property (taps_turned |-> taps_code[2*ENTRY+:2] == host_code[2*chip+:2])
    else $error("tap %0d reads chip %b, the code has %b", tap, taps_code[2*ENTRY+:2],
        host_code[2*chip+:2]);
  end

  // The copy is taken from the code at period 0 and only turned after that, so the code
  // must hold from the copy until the stop that ends the frame, through the marker period.
  logic [CODE_W-1:0] taps_code_copied;

  always_ff @(posedge clk) begin
    if (taps_restart) taps_code_copied <= host_code;
  end

  a_code_held_while_correlating :
  assert property (taps_active && !taps_restart |-> host_code == taps_code_copied)
  else $error("code changed while the taps correlate a frame");

  // stop
  a_idle_after_stop :
  assert property (aoa_acq_stop |=> !taps_active)
  else $error("periods still counted after a stop");

  a_idle_takes_nothing :
  assert property (!taps_active && !aoa_acq_period_start |-> !taps_use0 && !taps_use1)
  else $error("sample taken while idle");

endmodule

bind sfu_aoa_taps sfu_aoa_taps_checker #(
    .FFT_N (FFT_N),
    .WINDOW(WINDOW)
) u_aoa_taps_checker (
    .clk(clk),
    .rst_n(rst_n),
    .aoa_acq_period_start(aoa_acq_period_start),
    .aoa_acq_stop(aoa_acq_stop),
    .aoa_acq_slip(aoa_acq_slip),
    .aoa_taps_close(aoa_taps_close),
    .aoa_taps_period(aoa_taps_period),
    .aoa_taps_hold_a(aoa_taps_hold_a),
    .aoa_taps_hold_b(aoa_taps_hold_b),
    .aoa_taps_noise_a(aoa_taps_noise_a),
    .aoa_taps_noise_b(aoa_taps_noise_b),
    .taps_active(taps_active),
    .taps_restart(taps_restart),
    .taps_use0(taps_use0),
    .taps_use1(taps_use1),
    .taps_offset0(taps_offset0),
    .taps_offset1(taps_offset1),
    .taps_end(taps_end),
    .taps_slip(taps_slip),
    .taps_take_slip(taps_take_slip),
    .taps_fresh_s1(taps_fresh_s1),
    .taps_close_s1(taps_close_s1),
    .taps_close_s2(taps_close_s2),
    .taps_pending(taps_pending),
    .taps_code(taps_code),
    .host_code(host_code)
);
