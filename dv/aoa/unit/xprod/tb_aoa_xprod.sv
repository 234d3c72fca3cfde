// Unit testbench of the tap correlators and the cross-product unit

module tb_aoa_xprod;
  parameter FFT_N = 1024;
  parameter WINDOW = 32;

  localparam ACC_WIDTH = 20;

  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  `include "aoa_xprod_env.svh"

  localparam int MAX_CYCLES = 1 << 20;

  bit clk;
  bit rst_n;
  always #1 clk = !clk;

  // stimulus side
  logic [SAMPLE_W-1:0] aoa_fe_a_i0;
  logic [SAMPLE_W-1:0] aoa_fe_a_q0;
  logic [SAMPLE_W-1:0] aoa_fe_a_i1;
  logic [SAMPLE_W-1:0] aoa_fe_a_q1;
  logic [SAMPLE_W-1:0] aoa_fe_b_i0;
  logic [SAMPLE_W-1:0] aoa_fe_b_q0;
  logic [SAMPLE_W-1:0] aoa_fe_b_i1;
  logic [SAMPLE_W-1:0] aoa_fe_b_q1;
  logic [CODE_W-1:0] host_code;
  logic aoa_acq_period_start;
  logic aoa_acq_period_lane;
  logic [1:0] aoa_acq_slip;
  logic aoa_acq_stop;
  logic judge_driven;
  logic [SYM_COUNT_W-1:0] judge_period_driven;
  logic judge_last_driven;
  logic aoa_acq_end;
  logic [RES_STATUS_W-1:0] aoa_acq_end_status;
  logic [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;

  // unit outputs
  wire aoa_taps_close;
  wire [SYM_COUNT_W-1:0] aoa_taps_period;
  wire [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  wire [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_a;
  wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_b;
  wire aoa_xprod_done;
  wire aoa_xprod_sat;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;
  wire [AOA_FLOOR_W-1:0] aoa_xprod_noise;

  aoa_env env;

  // A judgment in the cycle of its close comes straight from the close.
  function automatic bit judge_with_close(logic close, logic [SYM_COUNT_W-1:0] period);
    return env != null && close === 1'b1 && env.judge_with_close(int'(period));
  endfunction

  function automatic bit marker_with_close(logic close, logic [SYM_COUNT_W-1:0] period);
    return env != null && close === 1'b1 && env.marker_with_close(int'(period));
  endfunction

  wire judge_now = judge_with_close(aoa_taps_close, aoa_taps_period);
  wire aoa_acq_judge = judge_driven || judge_now;
  wire [SYM_COUNT_W-1:0] aoa_acq_judge_period = judge_now ? aoa_taps_period : judge_period_driven;
  wire aoa_acq_judge_last = judge_now ? marker_with_close(
      aoa_taps_close, aoa_taps_period
  ) : judge_last_driven;

  sfu_aoa_taps #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_fe_a_i0(aoa_fe_a_i0),
      .aoa_fe_a_q0(aoa_fe_a_q0),
      .aoa_fe_a_i1(aoa_fe_a_i1),
      .aoa_fe_a_q1(aoa_fe_a_q1),
      .aoa_fe_b_i0(aoa_fe_b_i0),
      .aoa_fe_b_q0(aoa_fe_b_q0),
      .aoa_fe_b_i1(aoa_fe_b_i1),
      .aoa_fe_b_q1(aoa_fe_b_q1),
      .host_code(host_code),
      .aoa_acq_period_start(aoa_acq_period_start),
      .aoa_acq_period_lane(aoa_acq_period_lane),
      .aoa_acq_slip(aoa_acq_slip),
      .aoa_acq_stop(aoa_acq_stop),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_taps_hold_a(aoa_taps_hold_a),
      .aoa_taps_hold_b(aoa_taps_hold_b),
      .aoa_taps_noise_a(aoa_taps_noise_a),
      .aoa_taps_noise_b(aoa_taps_noise_b)
  );

  sfu_aoa_xprod #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_xprod (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_taps_hold_a(aoa_taps_hold_a),
      .aoa_taps_hold_b(aoa_taps_hold_b),
      .aoa_taps_noise_a(aoa_taps_noise_a),
      .aoa_taps_noise_b(aoa_taps_noise_b),
      .aoa_acq_judge(aoa_acq_judge),
      .aoa_acq_judge_period(aoa_acq_judge_period),
      .aoa_acq_judge_last(aoa_acq_judge_last),
      .aoa_acq_end(aoa_acq_end),
      .aoa_acq_end_status(aoa_acq_end_status),
      .aoa_angle_rd_tap(aoa_angle_rd_tap),
      .aoa_xprod_done(aoa_xprod_done),
      .aoa_xprod_sat(aoa_xprod_sat),
      .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
      .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
      .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
      .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
      .aoa_xprod_noise(aoa_xprod_noise)
  );

  // one cycle: check what the units gave in cycle `cycle`, drive cycle + 1
  longint cycle;
  bit running;

  always @(posedge clk) begin
    logic [4*2*SAMPLE_W-1:0] samples;
    logic start;
    logic lane;
    logic [1:0] slip;
    logic stop;
    logic judge;
    logic [SYM_COUNT_W-1:0] period;
    logic last;
    logic finish;
    logic [RES_STATUS_W-1:0] status;
    logic [AOA_TAP_INDEX_W-1:0] rd_tap;
    if (running) begin
      env.observe(cycle, aoa_taps_close, aoa_taps_period, aoa_taps_hold_a, aoa_taps_hold_b,
                  aoa_taps_noise_a, aoa_taps_noise_b, aoa_xprod_done, aoa_xprod_sat,
                  aoa_xprod_noise, {
                  aoa_xprod_rd_e_b, aoa_xprod_rd_e_a, aoa_xprod_rd_p_im, aoa_xprod_rd_p_re});
      env.drive(cycle + 1, samples, start, lane, slip, stop, judge, period, last, finish, status,
                rd_tap);
      {aoa_fe_b_q1, aoa_fe_b_i1, aoa_fe_a_q1, aoa_fe_a_i1, aoa_fe_b_q0, aoa_fe_b_i0, aoa_fe_a_q0,
       aoa_fe_a_i0} <= samples;
      aoa_acq_period_start <= start;
      aoa_acq_period_lane <= lane;
      aoa_acq_slip <= slip;
      aoa_acq_stop <= stop;
      judge_driven <= judge;
      judge_period_driven <= period;
      judge_last_driven <= last;
      aoa_acq_end <= finish;
      aoa_acq_end_status <= status;
      aoa_angle_rd_tap <= rd_tap;
    end
    cycle <= cycle + 1;
  end

  // random ternary code, with the spare code 2'b10 counting as zero
  function automatic logic [CODE_W-1:0] random_code(bit no_zero);
    logic [CODE_W-1:0] code;
    for (int k = 0; k < FFT_N / 4; k++) begin
      int roll = $urandom_range(0, 9);
      if (no_zero) code[2*k+:2] = roll < 5 ? 2'b01 : 2'b11;
      else if (roll < 4) code[2*k+:2] = 2'b01;
      else if (roll < 8) code[2*k+:2] = 2'b11;
      else if (roll < 9) code[2*k+:2] = 2'b00;
      else code[2*k+:2] = 2'b10;
    end
    return code;
  endfunction

  // run one frame from a gap of idle cycles to its end
  task automatic run_frame(string name, int periods, int slip_mode, int judge_mode, int loud,
                           int fail_status = -1, bit fail_after_marker = 0);
    aoa_frame plan;
    longint   start;
    longint   limit;
    host_code = random_code(loud != 0);
    env.reference.load_code(host_code);
    start = cycle + 20 + $urandom_range(0, 40);
    plan  = new(start, $urandom_range(0, 1), periods, slip_mode, judge_mode, loud);
    if (fail_status >= 0) begin
      plan.fail_at(start + $urandom_range(0, int'(plan.stop_cycle - start)), fail_status);
    end
    plan.fail_after_marker = fail_after_marker;
    env.begin_frame(plan);
    limit = plan.stop_cycle + FFT_N + 4 * WINDOW + 200;
    while (cycle < limit) @(posedge clk);
    env.finish_frame();
    $display("%s: %0d periods, slips %0d, lane %0d, %s, done %0d cycles after the marker's close",
             name, periods, slip_mode, plan.lane, plan.failed ? "failed" : "ok",
             plan.failed ? -1 : env.done_latency);
    if (loud != 0 && !plan.failed && !env.reference.sat) begin
      env.fail($sformatf("%s: the loud frame did not saturate", name));
    end
    env.frame = null;
  endtask

  initial begin
    int seed;
    int frames;
    int loud_periods;
    longint done_latency;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 8;
    if (!$value$plusargs("LOUD=%d", loud_periods)) loud_periods = 132;
    env = new(2 * MAX_CYCLES);
    host_code = '0;
    {aoa_fe_a_i0, aoa_fe_a_q0, aoa_fe_a_i1, aoa_fe_a_q1} = '0;
    {aoa_fe_b_i0, aoa_fe_b_q0, aoa_fe_b_i1, aoa_fe_b_q1} = '0;
    aoa_acq_period_start = 0;
    aoa_acq_period_lane = 0;
    aoa_acq_slip = AOA_SLIP_NONE;
    aoa_acq_stop = 0;
    judge_driven = 0;
    judge_period_driven = '0;
    judge_last_driven = 0;
    aoa_acq_end = 0;
    aoa_acq_end_status = AOA_ST_OK;
    aoa_angle_rd_tap = '0;
    running = 0;
    cycle = -4;
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    running = 1;
    repeat (10) @(posedge clk);

    // slips of every kind, then judgments at random
    run_frame("plain", 6, 0, 0, 0);
    run_frame("all_later", 10, 1, 0, 0);
    run_frame("all_earlier", 10, 2, 0, 0);
    run_frame("mixed_slips", 12, 3, 0, 0);
    done_latency = env.done_latency;
    for (int f = 0; f < frames; f++) begin
      run_frame($sformatf("random_%0d", f), $urandom_range(3, 14), $urandom_range(0, 3), 1, 0);
    end

    // frames cut short with an error drop their sums
    run_frame("lost_lock", 8, 3, 1, 0, AOA_ST_LOST_LOCK);
    run_frame("after_lost_lock", 5, 3, 1, 0);
    run_frame("aborted", 8, 3, 0, 0, AOA_ST_ABORTED);
    run_frame("short_preamble", 4, 3, 0, 0, AOA_ST_SHORT_PREAMBLE);
    run_frame("after_aborted", 4, 3, 0, 0);
    run_frame("aborted_after_marker", 6, 3, 0, 0, -1, 1);
    run_frame("after_marker_abort", 4, 3, 1, 0);
    run_frame("single_period", 1, 3, 0, 0);

    // full-scale samples until every kind of sum clips
    if (loud_periods > 0) begin
      run_frame("loud_window", loud_periods, 3, 0, 1);
      run_frame("loud_window_again", loud_periods, 3, 0, 1);
      run_frame("loud_one_tap", loud_periods, 3, 0, 2);
      run_frame("loud_noise", loud_periods, 3, 0, 3);
    end
    run_frame("after_loud", 5, 3, 1, 0);

    $display("close latency %0d to %0d cycles after a period's last sample, %0d taps compared",
             env.latency_min, env.latency_max, env.taps_checked);
    $display("%0d periods summed, %0d sums read, %0d saturated and %0d clean frames",
             env.periods_summed, env.reads_checked, env.sat_frames, env.clean_frames);
    $display("done latency FFT_N=%0d WINDOW=%0d M=%0d: %0d cycles from the marker's close", FFT_N,
             WINDOW, AOA_MULTIPLIERS, done_latency);
    if (env.errors == 0) $display("PASS tb_aoa_xprod FFT_N=%0d WINDOW=%0d", FFT_N, WINDOW);
    else
      $display("FAIL tb_aoa_xprod FFT_N=%0d WINDOW=%0d with %0d errors", FFT_N, WINDOW, env.errors);
    $finish;
  end

endmodule
