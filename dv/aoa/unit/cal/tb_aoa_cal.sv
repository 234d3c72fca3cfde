// Unit testbench of the calibration sequence, run through the angle unit
`timescale 1ns / 1ps

module tb_aoa_cal;

  parameter int FFT_N = 1024;
  parameter int WINDOW = 32;

  `include "aoa_angle_env.svh"

  localparam int CAL_IDLE = 0;
  localparam int CAL_RUNNING = 1;
  localparam int CAL_DONE = 2;
  localparam int CAL_ABORTED = 3;
  localparam int DONE_WITHIN = 40;

  // the sequence as the specification gives it
  class cal_model;
    int state = CAL_IDLE;
    int count = 0;
    int frames = 0;
    int expect_phase = 0;
    longint sum_x = 0;
    longint sum_y = 0;
    bit done_due = 0;
    int offset_due = 0;

    function void start(int frames_setting, int expect_setting);
      state = CAL_RUNNING;
      count = 0;
      frames = (frames_setting == 0) ? 256 : frames_setting;
      expect_phase = expect_setting;
      sum_x = 0;
      sum_y = 0;
      done_due = 0;
    endfunction

    function void abort();
      if (state == CAL_RUNNING) begin
        state = CAL_ABORTED;
        done_due = 0;
      end
    endfunction

    function void frame(int status, int x, int y);
      int sigma;
      int norm_x;
      int norm_y;
      if (state != CAL_RUNNING || count == frames) return;
      if (status != 0 && status != 2 && status != 3) return;
      sum_x += x;
      sum_y += y;
      count++;
      if (count == frames) begin
        aoa_angle_model::normalize(sum_x, sum_y, sigma, norm_x, norm_y);
        offset_due = (aoa_angle_model::cordic(norm_x, norm_y) - expect_phase) & 16'hFFFF;
        done_due   = 1;
      end
    endfunction
  endclass

  cal_model model = new();
  int host_offset = 0;
  int dones = 0;
  int last_done_offset = 0;
  int sequences_done = 0;

  // The host takes the new offset with the done pulse.
  always @(posedge clk) begin
    if (rst_n && aoa_cal_done) begin
      dones++;
      last_done_offset = aoa_cal_offset;
      host_offset = aoa_cal_offset;
    end
  end

  task automatic pulse_cal(bit start, bit abort);
    @(negedge clk);
    host_cal_start = start;
    host_cal_abort = abort;
    @(negedge clk);
    host_cal_start = 1'b0;
    host_cal_abort = 1'b0;
  endtask

  task automatic start_cal(int frames_setting, int expect_setting);
    @(negedge clk);
    cfg_cal_frames = 8'(frames_setting);
    cfg_cal_expect = 16'(expect_setting);
    pulse_cal(1'b1, 1'b0);
    model.start(frames_setting, expect_setting);
    // settings changed in a run do not reach it
    cfg_cal_frames = $urandom;
    cfg_cal_expect = $urandom;
  endtask

  // state, count and the done pulse against the model, after a frame's push
  task automatic check_cal(string name);
    int seen = dones;
    repeat (DONE_WITHIN) @(negedge clk);
    if (model.done_due) begin
      model.done_due = 0;
      model.state = CAL_DONE;
      sequences_done++;
      if (dones != seen + 1 || last_done_offset != model.offset_due) begin
        errors++;
        $error("%s: %0d done pulses, offset %h, expected one with %h", name, dones - seen,
               last_done_offset, model.offset_due);
      end
    end else if (dones != seen) begin
      errors++;
      $error("%s: unexpected done", name);
    end
    if (aoa_cal_state !== 2'(model.state) || aoa_cal_count !== 9'(model.count)) begin
      errors++;
      $error("%s: state %0d count %0d, expected %0d and %0d", name, aoa_cal_state, aoa_cal_count,
             model.state, model.count);
    end
  endtask

  // a frame from a source near the given direction
  function automatic aoa_frame_sums near(real phase);
    return single_path(
        $urandom_range(
            2, WINDOW - 3
        ),
        2.0 ** ($urandom_range(
            220, 360
        ) / 10.0),
        phase + ($urandom_range(
            0, 200
        ) - 100) / 1000.0,
        $urandom_range(
            500, 2000
        ) / 1000.0,
        $urandom_range(
            500, 1000) / 1000.0
    );
  endfunction

  function automatic aoa_frame_info host_info();
    aoa_frame_info info = random_info();
    info.offset  = host_offset;
    info.span_lo = 16'h8000;
    info.span_hi = 16'h7FFF;
    return info;
  endfunction

  // One frame of a given kind, checked as an entry and by the model: a path
  // near the phase (0), no path (1), the path at tap 0 (2), saturated (4) or
  // an error end (5 to 8).
  task automatic cal_frame(int kind, real phase, string name, aoa_frame_info info = null);
    aoa_expected   prediction;
    aoa_frame_sums sums = near(phase);
    if (info == null) info = host_info();
    case (kind)
      2: sums = single_path(0, 2.0 ** 30, phase);
      1: begin
        sums.noise = 64'd137438953472;
        info.noise_factor = 8'hFF;
      end
      4: sums.saturated = 1;
      default: ;
    endcase
    if (kind >= 5) begin
      run_error(kind, name);
      model.frame(kind, 0, 0);
    end else begin
      run_frame(sums, info, $urandom_range(0, 2), name, prediction);
      model.frame(prediction.status, prediction.x, prediction.y);
    end
    check_cal(name);
  endtask

  task automatic test_success();
    $display("test: sequences that complete");
    for (int n = 0; n < 6; n++) begin
      int  frames = (n == 0) ? 1 : $urandom_range(2, 8);
      real phase = $urandom_range(0, 6283) / 1000.0;
      start_cal(frames, $urandom_range(0, 65535));
      for (int f = 0; f < frames + 1; f++) cal_frame(0, phase, $sformatf("success %0d.%0d", n, f));
    end
  endtask

  task automatic test_not_counted();
    $display("test: frames with other statuses are not counted");
    start_cal(6, 1234);
    for (int f = 0; f < 16; f++) begin
      int kind = (f % 3 == 2) ? 0 : (f < 8 ? 5 + f % 4 : (f % 2 ? 1 : 4));
      if (f == 12 || f == 13) kind = 2;
      cal_frame(kind, 0.7, $sformatf("mixed %0d kind %0d", f, kind));
    end
  endtask

  task automatic test_abort_restart();
    int offset_kept;
    $display("test: abort, restart, and both at once");
    // an abort after a completed sequence changes nothing
    pulse_cal(1'b0, 1'b1);
    model.abort();
    check_cal("abort when done");
    start_cal(5, 777);
    for (int f = 0; f < 3; f++) cal_frame(0, 2.0, $sformatf("to abort %0d", f));
    offset_kept = host_offset;
    pulse_cal(1'b0, 1'b1);
    model.abort();
    check_cal("abort");
    for (int f = 0; f < 6; f++) cal_frame(0, 2.0, $sformatf("after abort %0d", f));
    if (host_offset != offset_kept) begin
      errors++;
      $error("the offset changed after an abort");
    end
    // an abort of a sequence that no longer runs
    pulse_cal(1'b0, 1'b1);
    model.abort();
    check_cal("abort when aborted");

    start_cal(3, 100);
    for (int f = 0; f < 2; f++) cal_frame(0, -1.0, $sformatf("before restart %0d", f));
    start_cal(3, 200);
    check_cal("restart");
    for (int f = 0; f < 4; f++) cal_frame(0, 1.5, $sformatf("after restart %0d", f));

    start_cal(6, 300);
    cal_frame(0, 0.1, "before both");
    pulse_cal(1'b1, 1'b1);
    model.abort();
    check_cal("start and abort at once");
  endtask

  // a start in the cycle of a countable push, which is then not counted
  task automatic test_start_at_push();
    aoa_expected prediction;
    $display("test: start in the cycle of a push");
    start_cal(3, 4000);
    cal_frame(0, 1.0, "first");
    for (int n = 0; n < 3; n++) begin
      fork
        run_frame(near(1.0), host_info(), n % 3, $sformatf("push with start %0d", n), prediction);
        begin
          @(negedge clk iff aoa_result_push);
          cfg_cal_frames = 8'd2;
          cfg_cal_expect = 16'd50;
          host_cal_start = 1'b1;
          @(negedge clk);
          host_cal_start = 1'b0;
        end
      join
      model.start(2, 50);
      check_cal($sformatf("start at push %0d", n));
    end
    for (int f = 0; f < 2; f++) cal_frame(0, 1.0, $sformatf("after start at push %0d", f));
  endtask

  // a start or an abort after the last frame, before the offset is out
  task automatic test_closing();
    aoa_expected prediction;
    int dones_kept;
    $display("test: start and abort while the sums close");
    for (int n = 0; n < 2; n++) begin
      start_cal(1, 9);
      dones_kept = dones;
      fork
        run_frame(near(0.4), host_info(), 0, $sformatf("closing %0d", n), prediction);
        begin
          @(negedge clk iff aoa_result_push);
          repeat (3 + 4 * n) @(negedge clk);
          if (n == 0) host_cal_start = 1'b1;
          else host_cal_abort = 1'b1;
          @(negedge clk);
          host_cal_start = 1'b0;
          host_cal_abort = 1'b0;
        end
      join
      model.frame(prediction.status, prediction.x, prediction.y);
      model.done_due = 0;
      if (n == 0) model.start(1, 9);
      else model.state = CAL_ABORTED;
      check_cal($sformatf("closing %0d", n));
      if (dones != dones_kept) begin
        errors++;
        $error("closing case %0d still wrote the offset", n);
      end
    end
    cal_frame(0, 0.4, "after closing");
  endtask

  // An offset that moves the source outside the span, whose frames must
  // still count, and K of 0 for 256 frames.
  task automatic test_outside_span();
    aoa_frame_info info;
    int done_before_long;
    $display("test: a start from an offset that puts the source outside the span");
    host_offset = 16'h6000;
    start_cal(5, 0);
    for (int f = 0; f < 6; f++) begin
      info = host_info();
      info.span_lo = -2000;
      info.span_hi = 2000;
      cal_frame(0, 0.0, $sformatf("outside %0d", f), info);
    end
    if (host_offset == 16'h6000) begin
      errors++;
      $error("calibration outside the span did not complete");
    end
    $display("test: 256 frames");
    done_before_long = sequences_done;
    start_cal(0, 16384);
    for (int f = 0; f < 263; f++) cal_frame((f % 50 == 7) ? 6 : 0, 2.5, $sformatf("long %0d", f));
    if (sequences_done != done_before_long + 1) begin
      errors++;
      $error("the 256-frame sequence did not complete once");
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_cal("after reset");
    pulse_cal(1'b0, 1'b1);
    check_cal("abort when idle");

    test_success();
    test_not_counted();
    test_abort_restart();
    test_start_at_push();
    test_closing();
    test_outside_span();

    repeat (20) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d entries never pushed", expected.size());
    end
    $display("tb_aoa_cal W=%0d: %0d pushes (status 0..8: %0p), %0d sequences completed", WINDOW,
             pushes, status_count, sequences_done);
    if (errors == 0) $display("PASS tb_aoa_cal");
    else $display("FAIL tb_aoa_cal: %0d errors", errors);
    $finish;
  end

endmodule
