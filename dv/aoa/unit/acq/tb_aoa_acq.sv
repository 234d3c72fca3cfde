// Unit testbench of the angle-of-arrival acquisition

module tb_aoa_acq;
  parameter FFT_N = 256;
  parameter WINDOW = 32;

  localparam ACC_WIDTH = 20;

  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  `include "sfu_aoa.vh"
  `include "acq_stim.svh"
  `include "aoa_acq_env.svh"
  `include "sfu_aoa_drift.svh"

  localparam longint TIME_START = 64'h00FF_FFF0_0000;
  localparam longint TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam int DET_SYMBOLS = 3;
  localparam int CFO_SYMBOLS = 8;
  localparam real DRIFT_SIGMAS = 6.0;

  bit clk;
  bit rst_n;
  always #1 clk = !clk;

  // stimulus side
  logic [SAMPLE_W-1:0] aoa_fe_a_i0;
  logic [SAMPLE_W-1:0] aoa_fe_a_q0;
  logic [SAMPLE_W-1:0] aoa_fe_a_i1;
  logic [SAMPLE_W-1:0] aoa_fe_a_q1;
  logic [TIME_W-1:0] aoa_fe_time;
  logic cfg_rx_enable;
  logic [FACTOR_W-1:0] cfg_det_factor;
  logic [ACQ_SYM_CFG_W-1:0] cfg_det_symbols;
  logic [ACQ_SYM_CFG_W-1:0] cfg_cfo_symbols;
  logic [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  logic [FACTOR_W-1:0] cfg_marker_frac;
  logic [SYM_COUNT_W-1:0] cfg_min_symbols;
  logic [CODE_W-1:0] host_code;
  logic host_rx_reset;
  logic rx_suspend;
  logic aoa_taps_close;
  logic [SYM_COUNT_W-1:0] aoa_taps_period;
  logic aoa_result_push;

  // unit outputs
  wire aoa_acq_period_start;
  wire aoa_acq_period_lane;
  wire [1:0] aoa_acq_slip;
  wire aoa_acq_stop;
  wire aoa_acq_judge;
  wire [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  wire aoa_acq_judge_last;
  wire aoa_acq_end;
  wire [RES_STATUS_W-1:0] aoa_acq_end_status;
  wire [SYM_COUNT_W-1:0] aoa_acq_symbols;
  wire [TIME_W-1:0] aoa_acq_base_time;
  wire [TIME_W-1:0] aoa_acq_marker_time;
  wire [AOA_DRIFT_W-1:0] aoa_acq_drift;
  wire [AOA_SLIP_START_W-1:0] aoa_acq_slip_start;
  wire aoa_acq_busy;
  wire [ACQ_STATE_W-1:0] aoa_acq_state;
  wire aoa_acq_dc_freeze;

  sfu_aoa_acq #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_fe_a_i0(aoa_fe_a_i0),
      .aoa_fe_a_q0(aoa_fe_a_q0),
      .aoa_fe_a_i1(aoa_fe_a_i1),
      .aoa_fe_a_q1(aoa_fe_a_q1),
      .aoa_fe_time(aoa_fe_time),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_min_symbols(cfg_min_symbols),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .rx_suspend(rx_suspend),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_result_push(aoa_result_push),
      .aoa_acq_period_start(aoa_acq_period_start),
      .aoa_acq_period_lane(aoa_acq_period_lane),
      .aoa_acq_slip(aoa_acq_slip),
      .aoa_acq_stop(aoa_acq_stop),
      .aoa_acq_judge(aoa_acq_judge),
      .aoa_acq_judge_period(aoa_acq_judge_period),
      .aoa_acq_judge_last(aoa_acq_judge_last),
      .aoa_acq_end(aoa_acq_end),
      .aoa_acq_end_status(aoa_acq_end_status),
      .aoa_acq_symbols(aoa_acq_symbols),
      .aoa_acq_base_time(aoa_acq_base_time),
      .aoa_acq_marker_time(aoa_acq_marker_time),
      .aoa_acq_drift(aoa_acq_drift),
      .aoa_acq_slip_start(aoa_acq_slip_start),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_acq_state(aoa_acq_state),
      .aoa_acq_dc_freeze(aoa_acq_dc_freeze)
  );

  // stimulus and checking state
  acq_frame frame;
  acq_frame lure;
  acq_front_end front_end;
  aoa_taps_model taps;
  aoa_result_stub result;
  aoa_acq_monitor monitor;
  int code_chips[];
  longint cycle;
  bit rx_on_last;
  bit suspend_last;
  bit watch_cut;
  longint cut_cycle;
  int errors;
  int frames_ok;

  function automatic aoa_acq_view sample_view();
    aoa_acq_view view;
    view.period_start = aoa_acq_period_start;
    view.period_lane = aoa_acq_period_lane;
    view.slip = aoa_acq_slip;
    view.stop = aoa_acq_stop;
    view.judge = aoa_acq_judge;
    view.judge_period = int'(aoa_acq_judge_period);
    view.judge_last = aoa_acq_judge_last;
    view.end_pulse = aoa_acq_end;
    view.end_status = int'(aoa_acq_end_status);
    view.symbols = int'(aoa_acq_symbols);
    view.base_time = longint'(aoa_acq_base_time);
    view.marker_time = longint'(aoa_acq_marker_time);
    view.drift = int'($signed(aoa_acq_drift));
    view.slip_start = int'(aoa_acq_slip_start);
    view.busy = aoa_acq_busy;
    view.state = int'(aoa_acq_state);
    view.dc_freeze = aoa_acq_dc_freeze;
    return view;
  endfunction

  // Each edge closes the cycle in which pair `cycle` was at the front end's
  // output, so the unit's outputs sampled here belong to that pair.
  always @(posedge clk) begin
    aoa_acq_view view;
    bit close;
    int close_period;
    bit push;
    view = sample_view();
    if (watch_cut && cut_cycle < 0 && (host_rx_reset || rx_suspend || !cfg_rx_enable)) cut_cycle = cycle;
    if (rst_n) begin
      taps.clock(cycle, view, close, close_period);
      monitor.clock(cycle, view, aoa_result_push, rx_on_last);
      push = result.clock(cycle, view);
    end else begin
      close = 0;
      close_period = 0;
      push = 0;
    end
    rx_on_last = cfg_rx_enable && !suspend_last && !host_rx_reset;
    suspend_last = rx_suspend;
    aoa_taps_close <= close;
    aoa_taps_period <= close_period[SYM_COUNT_W-1:0];
    aoa_result_push <= push;

    // next pair
    cycle = cycle + 1;
    for (int lane = 0; lane < 2; lane++) begin
      automatic longint s = 2 * cycle + lane;
      real re;
      real im;
      real lure_re;
      real lure_im;
      int qi;
      int qq;
      re = 0.0;
      im = 0.0;
      if (frame != null) frame.sample(s, re, im);
      if (lure != null) begin
        lure.sample(s, lure_re, lure_im);
        re += lure_re;
        im += lure_im;
      end
      front_end.process(re, im, qi, qq);
      if (lane == 0) begin
        aoa_fe_a_i0 <= qi[SAMPLE_W-1:0];
        aoa_fe_a_q0 <= qq[SAMPLE_W-1:0];
      end else begin
        aoa_fe_a_i1 <= qi[SAMPLE_W-1:0];
        aoa_fe_a_q1 <= qq[SAMPLE_W-1:0];
      end
    end
    aoa_fe_time <= (TIME_START + 128 * cycle) & TIME_MASK;
  end

  function automatic longint sample_of(longint stamp);
    return ((stamp - TIME_START) & TIME_MASK) / 64;
  endfunction

  function void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // slips of the specification from the reported drift and first slip period
  function automatic int spec_slip(int drift, int slip_start, int boundary);
    longint residual;
    int slip;
    residual = 0;
    slip = 0;
    for (int j = slip_start + 1; j <= boundary; j++) begin
      residual -= drift;
      slip = 0;
      if (residual > (1 << 23)) begin
        slip = 1;
        residual -= (1 << 24);
      end else if (residual < -(1 << 23)) begin
        slip = -1;
        residual += (1 << 24);
      end
    end
    return slip;
  endfunction

  task automatic wait_end(longint limit, output bit seen);
    seen = 0;
    for (longint i = 0; i < limit; i++) begin
      @(posedge clk);
      if (monitor.ended) begin
        seen = 1;
        return;
      end
    end
  endtask

  task automatic wait_push(longint limit, output bit seen);
    seen = 0;
    for (longint i = 0; i < limit; i++) begin
      @(posedge clk);
      if (monitor.pushed) begin
        seen = 1;
        return;
      end
    end
  endtask

  // The front end adds the noise and rounds to a step, so the generator's samples are
  // the noiseless ones.
  function automatic sfu_aoa_drift_t expect_drift(acq_frame truth, longint aligned, int slip_start);
    real window_re[];
    real window_im[];
    longint first;
    first = aligned + sfu_aoa_drift::window_start(FFT_N, slip_start, CFO_SYMBOLS);
    window_re = new[sfu_aoa_drift::window_length(FFT_N, CFO_SYMBOLS)];
    window_im = new[window_re.size()];
    foreach (window_re[n]) begin
      real re;
      real im;
      truth.sample(first + n, re, im);
      window_re[n] = re;
      window_im[n] = im;
    end
    return sfu_aoa_drift::estimate(window_re, window_im, FFT_N, code_chips, CFO_SYMBOLS,
                                   front_end.noise * front_end.noise + 1.0 / 12.0, DRIFT_SIGMAS);
  endfunction

  // checks of an OK frame against the truth of its generator
  task automatic check_ok(string name, acq_frame truth, int preamble, real ppm);
    aoa_acq_view view;
    longint b0;
    longint marker_base;
    real symbol_time;
    real offset;
    real b0_offset;
    real true_drift;
    sfu_aoa_drift_t expected_drift;
    int k;
    int periods;
    view = monitor.end_view;

    // period 0 within a chip of a path position less 3W/4
    b0 = taps.bounds[0];
    symbol_time = real'(FFT_N) / (1.0 + ppm * 1.0e-6);
    k = int'($floor((real'(b0 + 3 * WINDOW / 4) - truth.start) / symbol_time + 0.5));
    offset = real'(b0 + 3 * WINDOW / 4) - truth.chip_time(longint'(k) * (FFT_N / 4));
    b0_offset = offset;
    if (offset < -4.5 || offset > 1.5) fail($sformatf("%s: b0 %0.2f samples off a path start", name, offset));
    if (sample_of(view.base_time) != b0 || view.base_time[5:0] != 0) begin
      fail($sformatf("%s: base time %0h is not that of sample %0d", name, view.base_time, b0));
    end

    // drift against the estimate of the noiseless frame, within 6 sigma of the noise
    true_drift = real'(FFT_N) * ppm * 1.0e-6 / (1.0 + ppm * 1.0e-6) * 16777216.0;
    expected_drift = expect_drift(truth, b0 + 3 * WINDOW / 4, view.slip_start);
    $display("  %s", sfu_aoa_drift::describe(expected_drift, view.drift));
    if (!sfu_aoa_drift::passes(expected_drift, view.drift)) begin
      fail($sformatf("%s: %s", name, sfu_aoa_drift::describe(expected_drift, view.drift)));
    end

    // every slip the taps took against the residual rule
    if (view.slip_start < 1 || view.slip_start > CFO_SYMBOLS + 3) begin
      fail($sformatf("%s: slips start at period %0d", name, view.slip_start));
    end
    foreach (taps.slips[j]) begin
      int expect_slip = (j + 1 <= view.slip_start) ? 0 : spec_slip(view.drift, view.slip_start, j + 1);
      if (taps.slips[j] != expect_slip) begin
        fail($sformatf("%s: slip %0d at boundary %0d, expected %0d", name, taps.slips[j], j + 1,
                       expect_slip));
      end
    end

    // periods and the marker period
    periods = monitor.next_judge;
    if (view.symbols != periods) fail($sformatf("%s: S %0d with %0d periods judged", name, view.symbols, periods));
    if (view.symbols < preamble - DET_SYMBOLS - 3 || view.symbols > preamble - DET_SYMBOLS + 1) begin
      fail($sformatf("%s: S %0d for a preamble of %0d", name, view.symbols, preamble));
    end
    if (periods >= taps.bounds.size()) begin
      fail($sformatf("%s: marker period %0d never started", name, periods - 1));
    end else begin
      marker_base = taps.bounds[periods-1];
      if (sample_of(view.marker_time) != marker_base || view.marker_time[5:0] != 0) begin
        fail($sformatf("%s: marker time %0h is not that of sample %0d", name, view.marker_time,
                       marker_base));
      end
      offset = real'(marker_base + 3 * WINDOW / 4) - truth.marker_time();
      $display("  b0 %0d, %0.2f samples from a path, marker period %0d at %0d, %0.2f samples from the marker, drift %0d (true %0.0f), slips from %0d",
               b0, b0_offset, periods - 1, marker_base, offset, view.drift, true_drift, view.slip_start);
      if (offset < -5.0 || offset > 2.0) begin
        fail($sformatf("%s: marker period base %0.2f samples off the marker less 3W/4", name, offset));
      end
    end
  endtask

  // one frame from its first chip to the push of its result
  task automatic run_frame(string name, real ppm, int offset, int preamble, bit marker,
                           int expect_status, int frac = 8'h80, int min_symbols = 1,
                           int abort_after = -1, int abort_kind = 0, int close_delay = -1);
    bit seen;
    longint begin_cycle;
    acq_frame truth;
    cfg_marker_frac = frac[FACTOR_W-1:0];
    cfg_min_symbols = min_symbols[SYM_COUNT_W-1:0];
    taps.close_delay = (close_delay >= 0) ? close_delay : $urandom_range(0, 3);
    taps.forget();
    monitor.clear();
    frame = new(FFT_N, code_chips);
    frame.set_ppm(ppm);
    frame.preamble = preamble;
    frame.marker = marker;
    frame.phase0 = $urandom_range(0, 999) / 1000.0;
    frame.start = real'(2 * cycle + 2 * FFT_N + offset);
    begin_cycle = cycle;
    cut_cycle = -1;
    if (abort_after >= 0) begin
      watch_cut = 1;
      repeat (abort_after) @(posedge clk);
      case (abort_kind)
        0: host_rx_reset <= 1'b1;
        1: rx_suspend <= 1'b1;
        default: cfg_rx_enable <= 1'b0;
      endcase
      @(posedge clk);
      host_rx_reset <= 1'b0;
      wait_end(8, seen);
      watch_cut = 0;
    end else begin
      wait_end(longint'(preamble + 1100) * FFT_N / 2, seen);
    end
    // the signal stops with the end, so a cut preamble is not found again
    truth = frame;
    frame = null;
    if (!seen) begin
      fail($sformatf("%s: no end", name));
      monitor.clear();
      settle_receiver();
      return;
    end
    if (monitor.end_view.end_status != expect_status) begin
      fail($sformatf("%s: status %0d, expected %0d", name, monitor.end_view.end_status, expect_status));
    end
    if (monitor.next_judge == 0) begin
      $display("%s: status %0d, no judgment, end after %0d cycles", name,
               monitor.end_view.end_status, cycle - begin_cycle);
    end else begin
      $display("%s: status %0d, S %0d, %0d judgments, %0d to %0d cycles after the close, end after %0d cycles",
               name, monitor.end_view.end_status, monitor.end_view.symbols, monitor.next_judge,
               monitor.frame_min, monitor.frame_max, cycle - begin_cycle);
    end
    if (abort_after >= 0) begin
      // a reset or disable acts in the next cycle, a suspend through its register one later
      longint expect_end = cut_cycle + ((abort_kind == 1) ? 2 : 1);
      if (monitor.end_cycle != expect_end) begin
        fail($sformatf("%s: aborted end in cycle %0d, expected %0d", name, monitor.end_cycle, expect_end));
      end
    end
    if (monitor.end_view.end_status == AOA_ST_OK) begin
      check_ok(name, truth, preamble, ppm);
      frames_ok++;
    end else begin
      aoa_acq_view view = monitor.end_view;
      if (view.symbols != 0 || view.base_time != 0 || view.marker_time != 0 || view.drift != 0 ||
          view.slip_start != 0) begin
        fail($sformatf("%s: frame information not zero after an error end", name));
      end
      if (monitor.last_judged) fail($sformatf("%s: marker period judged in an error frame", name));
    end
    wait_push(800, seen);
    if (!seen) fail($sformatf("%s: no push", name));
    settle_receiver();
  endtask

  // back to an enabled, unsuspended receiver with no signal
  task automatic settle_receiver();
    rx_suspend <= 1'b0;
    cfg_rx_enable <= 1'b1;
    repeat (4 * FFT_N) @(posedge clk);
  endtask

  // A receive-path reset after an OK end and before the push ends the frame
  // again as aborted, and the push that follows carries that status.
  task automatic reset_in_result(string name);
    bit seen;
    longint end_cycle;
    result.ok_delay_min = 400;
    result.ok_delay_max = 400;
    taps.forget();
    monitor.clear();
    taps.close_delay = 1;
    frame = new(FFT_N, code_chips);
    frame.preamble = 40;
    frame.start = real'(2 * cycle + 2 * FFT_N);
    wait_end(longint'(1200) * FFT_N / 2, seen);
    frame = null;
    if (!seen || monitor.end_view.end_status != AOA_ST_OK) begin
      fail($sformatf("%s: no OK end before the reset", name));
    end
    end_cycle = monitor.end_cycle;
    repeat (20) @(posedge clk);
    host_rx_reset <= 1'b1;
    @(posedge clk);
    host_rx_reset <= 1'b0;
    repeat (2) @(posedge clk);
    if (monitor.end_count != 2 || monitor.end_view.end_status != AOA_ST_ABORTED) begin
      fail($sformatf("%s: %0d ends, last status %0d, after the reset", name, monitor.end_count,
                     monitor.end_view.end_status));
    end
    wait_push(800, seen);
    if (!seen || monitor.push_seen > end_cycle + 30) begin
      fail($sformatf("%s: the aborted result was not pushed at once", name));
    end
    $display("%s: OK end, then aborted by the receive-path reset and pushed", name);
    result.ok_delay_min = 20;
    result.ok_delay_max = 600;
    settle_receiver();
  endtask

  // A drift of exactly 2^16 N/256 puts the residual on -2^23 at the
  // 2^23/d-th boundary after s_e, where the rule slips one boundary later.
  // The estimate from a noisy carrier never lands on such a value, so we
  // force it at the unit's input and run the frame at the matching 15.26 ppm.
  task automatic drift_tie(string name);
    longint tie;
    int tie_boundary;
    tie = (64'd1 << 16) * FFT_N / 256;
    force dut.aoa_acq_drift_estimate = tie[ACQ_DRIFT_W-1:0];
    run_frame(name, 1.0e6 / 65536.0, 1, 160, 1, AOA_ST_OK);
    release dut.aoa_acq_drift_estimate;
    tie_boundary = monitor.end_view.slip_start + int'((64'd1 << 23) / tie);
    if (monitor.end_view.drift != tie) begin
      fail($sformatf("%s: drift %0d, forced %0d", name, monitor.end_view.drift, tie));
    end
    if (taps.slips.size() <= tie_boundary) begin
      fail($sformatf("%s: %0d boundaries, the tie is at %0d", name, taps.slips.size(), tie_boundary));
    end
  endtask

  // A search stopped before detection, or a frame cut during its detection
  // symbols, ends nothing.
  task automatic stopped_search(string name);
    frame = new(FFT_N, code_chips);
    frame.preamble = 60;
    frame.start = real'(2 * cycle + 2 * FFT_N);
    taps.forget();
    monitor.clear();
    repeat (2 * FFT_N) @(posedge clk);
    cfg_rx_enable <= 1'b0;
    repeat (FFT_N) @(posedge clk);
    if (aoa_acq_state != AOA_ACQ_IDLE) fail($sformatf("%s: state %0d while disabled", name, aoa_acq_state));
    frame = null;
    repeat (FFT_N) @(posedge clk);
    cfg_rx_enable <= 1'b1;
    repeat (8 * FFT_N) @(posedge clk);
    if (monitor.end_count != 0 || aoa_acq_busy || monitor.start_seen) begin
      fail($sformatf("%s: %0d ends after a stopped search", name, monitor.end_count));
    end
    $display("%s: no end", name);
  endtask

  // block reset in the middle of a frame, then a frame at once
  task automatic block_reset(string name);
    frame = new(FFT_N, code_chips);
    frame.preamble = 60;
    frame.start = real'(2 * cycle + 2 * FFT_N);
    repeat (30 * FFT_N / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    frame = null;
    monitor.clear();
    taps.forget();
    result.pending = 0;
    @(posedge clk);
    if (aoa_acq_busy || aoa_acq_end || aoa_acq_state != AOA_ACQ_IDLE || aoa_acq_slip != AOA_SLIP_NONE) begin
      fail($sformatf("%s: state %0d busy %0d after the reset", name, aoa_acq_state, aoa_acq_busy));
    end
    repeat (4 * FFT_N) @(posedge clk);
    if (monitor.end_count != 0) fail($sformatf("%s: end after the reset", name));
  endtask

  // A short burst of the code at another chip phase just ahead of a frame is
  // detected first and ends with LOST_LOCK once it stops. The search that
  // starts after its push must still find the frame and its marker. The
  // settings match a random top-level frame that ended this way (M = 2,
  // K = 8, -20 ppm, P = 19, fraction 0xC0, at least 8 symbols).
  task automatic false_start(string name);
    bit seen;
    longint detect_cycle;
    int detected_symbols;
    acq_frame truth;
    cfg_det_factor = 8'h32;
    cfg_det_symbols = 4'd2;
    cfg_marker_frac = 8'hC0;
    cfg_min_symbols = 11'd8;
    taps.close_delay = $urandom_range(0, 3);
    taps.forget();
    monitor.clear();

    // the frame starts half a symbol and two chips after the burst
    lure = new(FFT_N, code_chips);
    lure.set_ppm(-20.0);
    lure.preamble = 2;
    lure.marker = 0;
    lure.phase0 = $urandom_range(0, 999) / 1000.0;
    lure.start = real'(2 * cycle + 2 * FFT_N);
    frame = new(FFT_N, code_chips);
    frame.set_ppm(-20.0);
    frame.preamble = 19;
    frame.phase0 = $urandom_range(0, 999) / 1000.0;
    frame.start = lure.chip_time(longint'(lure.preamble + 1) * (FFT_N / 4) - FFT_N / 8 + 2);

    // the burst
    wait_end(longint'(lure.preamble + 12) * FFT_N / 2, seen);
    lure = null;
    if (!seen) begin
      fail($sformatf("%s: no end of the burst", name));
    end else if (monitor.end_view.end_status != AOA_ST_LOST_LOCK) begin
      fail($sformatf("%s: burst ended with status %0d, LOST_LOCK expected", name,
                     monitor.end_view.end_status));
    end
    wait_push(800, seen);
    if (!seen) fail($sformatf("%s: no push after the burst", name));
    $display("%s: burst ended with status %0d and was pushed in cycle %0d", name,
             monitor.end_view.end_status, monitor.push_seen);
    monitor.clear();
    taps.forget();

    // The frame has lost the symbols that passed before its own detection.
    // check_ok takes DET_SYMBOLS off the preamble for the detection, so we
    // hand it the symbols left after the detection plus DET_SYMBOLS.
    detect_cycle = -1;
    for (int i = 0; i < 40 * FFT_N / 2 && detect_cycle < 0; i++) begin
      @(posedge clk);
      if (aoa_acq_state == AOA_ACQ_ESTIMATE) detect_cycle = cycle;
    end
    wait_end(longint'(frame.preamble + 1100) * FFT_N / 2, seen);
    truth = frame;
    frame = null;
    if (detect_cycle < 0 || !seen) begin
      fail($sformatf("%s: frame not detected or not ended after the burst", name));
    end else if (monitor.end_view.end_status != AOA_ST_OK) begin
      fail($sformatf("%s: frame ended with status %0d after the burst", name,
                     monitor.end_view.end_status));
    end else begin
      detected_symbols = int'($floor((real'(2 * detect_cycle) - truth.start) * (1.0 - 20.0e-6) / FFT_N));
      $display("%s: frame detected after %0d of its symbols, status %0d, S %0d", name, detected_symbols,
               monitor.end_view.end_status, monitor.end_view.symbols);
      check_ok(name, truth, truth.preamble - detected_symbols + DET_SYMBOLS, -20.0);
      frames_ok++;
    end
    wait_push(800, seen);
    if (!seen) fail($sformatf("%s: no push", name));

    cfg_det_factor = 8'h40;
    cfg_det_symbols = DET_SYMBOLS[ACQ_SYM_CFG_W-1:0];
    cfg_marker_frac = 8'h80;
    cfg_min_symbols = 11'd1;
    settle_receiver();
  endtask

  initial begin
    bit long_run;
    int seed;
    real noisy_sigma;
    long_run = $test$plusargs("LONG");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    front_end = new(seed);
    if (!$value$plusargs("NOISE=%f", front_end.noise)) front_end.noise = 1.5;
    // 14 per component is the baseband testbench's 10 dB frame
    if (!$value$plusargs("NOISY=%f", noisy_sigma)) noisy_sigma = 14.0;
    taps = new(FFT_N);
    result = new();
    monitor = new(taps, AOA_JUDGE_DELAY - 1);
    aoa_draw_code(FFT_N / 4, code_chips);
    for (int k = 0; k < FFT_N / 4; k++) begin
      host_code[2*k+:2] = (code_chips[k] == 0) ? CHIP_ZERO : ((code_chips[k] > 0) ? CHIP_PLUS : CHIP_MINUS);
    end
    cycle = 0;
    watch_cut = 0;
    cut_cycle = -1;
    errors = 0;
    frames_ok = 0;
    rx_on_last = 0;
    suspend_last = 0;
    aoa_fe_a_i0 = '0;
    aoa_fe_a_q0 = '0;
    aoa_fe_a_i1 = '0;
    aoa_fe_a_q1 = '0;
    aoa_fe_time = '0;
    cfg_rx_enable = 1'b0;
    cfg_det_factor = 8'h40;
    cfg_det_symbols = DET_SYMBOLS[ACQ_SYM_CFG_W-1:0];
    cfg_cfo_symbols = CFO_SYMBOLS[ACQ_SYM_CFG_W-1:0];
    cfg_drift_ratio = 16'd10082;
    cfg_marker_frac = 8'h80;
    cfg_min_symbols = 11'd1;
    host_rx_reset = 1'b0;
    rx_suspend = 1'b0;
    aoa_taps_close = 1'b0;
    aoa_taps_period = '0;
    aoa_result_push = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4 * FFT_N) @(posedge clk);
    cfg_rx_enable <= 1'b1;
    repeat (2 * FFT_N) @(posedge clk);

    if (long_run) begin
      run_frame("long_fast", 20.0, 1, 1024, 1, AOA_ST_OK, 8'hC0);
      run_frame("long_slow", -20.0, 2, 1024, 1, AOA_ST_OK, 8'hC0);
    end else begin
      run_frame("clean", 0.0, 0, 64, 1, AOA_ST_OK);
      run_frame("fast_20ppm", 20.0, 1, 64, 1, AOA_ST_OK);
      run_frame("slow_20ppm", -20.0, 2, 64, 1, AOA_ST_OK);
      // the marker at the largest fraction, with the carrier turning by 0.84 rad a symbol at N = 1,024
      run_frame("frac_c0_fast", 20.0, 3, 64, 1, AOA_ST_OK, 8'hC0);
      run_frame("frac_c0_slow", -20.0, 0, 64, 1, AOA_ST_OK, 8'hC0);
      run_frame("frac_c0_still", 0.0, 1, 64, 1, AOA_ST_OK, 8'hC0);
      // the tap unit closing later than the decision
      run_frame("slow_close", 20.0, 2, 64, 1, AOA_ST_OK, 8'h80, 1, -1, 0, 40);
      begin
        real saved_noise;
        saved_noise = front_end.noise;
        front_end.noise = noisy_sigma;
        run_frame("noisy_fast", 20.0, 3, 64, 1, AOA_ST_OK, 8'hC0);
        run_frame("noisy_slow", -20.0, 1, 64, 1, AOA_ST_OK);
        front_end.noise = saved_noise;
      end
      run_frame("short_minimum", 0.0, 0, 64, 1, AOA_ST_SHORT_PREAMBLE, 8'h80, 200);
      run_frame("lost_lock", 20.0, 0, 40, 0, AOA_ST_LOST_LOCK);
      run_frame("marker_in_estimate", -20.0, 1, 8, 1, AOA_ST_LOST_LOCK);
      run_frame("rx_reset_estimate", 0.0, 0, 60, 1, AOA_ST_ABORTED, 8'h80, 1, 7 * FFT_N / 2, 0);
      run_frame("rx_reset_summing", 20.0, 0, 60, 1, AOA_ST_ABORTED, 8'h80, 1, 30 * FFT_N / 2, 0);
      run_frame("suspend", -20.0, 1, 60, 1, AOA_ST_ABORTED, 8'h80, 1, 25 * FFT_N / 2, 1);
      run_frame("disable", 0.0, 2, 60, 1, AOA_ST_ABORTED, 8'h80, 1, 25 * FFT_N / 2, 2);
      reset_in_result("rx_reset_result");
      stopped_search("stopped_search");
      block_reset("block_reset");
      run_frame("after_block_reset", 10.0, 3, 64, 1, AOA_ST_OK);
      run_frame("timeout", 0.0, 0, 1100, 0, AOA_ST_MARKER_TIMEOUT);
      drift_tie("drift_tie");
      false_start("false_start");
    end

    errors += taps.errors + monitor.errors;
    $display("judgments %0d to %0d cycles after the close, limit %0d, and %0d to %0d cycles after the next period's first sample",
             monitor.latency_min, monitor.latency_max, AOA_JUDGE_DELAY - 1, monitor.after_bound_min,
             monitor.after_bound_max);
    if (errors == 0) $display("PASS tb_aoa_acq FFT_N=%0d WINDOW=%0d", FFT_N, WINDOW);
    else $display("FAIL tb_aoa_acq FFT_N=%0d WINDOW=%0d with %0d errors", FFT_N, WINDOW, errors);
    $finish;
  end

endmodule
