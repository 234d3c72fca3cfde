// Unit testbench of the angle unit against the specified result arithmetic
`timescale 1ns / 1ps

module tb_aoa_angle;

  parameter int FFT_N = 1024;
  parameter int WINDOW = 32;
  parameter int FRAMES = 300;

  `include "aoa_angle_env.svh"

  // a settings record with the full span and the ideal table
  function automatic aoa_frame_info plain_info();
    aoa_frame_info info = random_info();
    info.noise_factor = 8'h40;
    info.peak_frac = 8'h20;
    info.span_lo = 16'h8000;
    info.span_hi = 16'h7FFF;
    return info;
  endfunction

  function automatic real random_amplitude();
    return 2.0 ** ($urandom_range(200, 370) / 10.0);
  endfunction

  // the frame's prediction before it runs, to place psi where a case needs it
  function automatic aoa_expected preview(aoa_frame_sums sums, aoa_frame_info info);
    aoa_expected prediction = new();
    prediction.predict(sums, info);
    return prediction;
  endfunction

  task automatic test_single_path();
    aoa_expected prediction;
    $display("test: single path, random place, phase, size and end timing");
    for (int n = 0; n < 40; n++) begin
      aoa_frame_sums sums = single_path(
          $urandom_range(
              2, WINDOW - 3
          ),
          random_amplitude(),
          $urandom_range(
              0, 6283
          ) / 1000.0,
          $urandom_range(
              100, 3000
          ) / 1000.0,
          $urandom_range(
              200, 1000) / 1000.0
      );
      aoa_frame_info info = (n % 2) ? plain_info() : random_info();
      run_frame(sums, info, n % 3, $sformatf("single %0d", n), prediction);
    end
  endtask

  task automatic test_first_tap();
    aoa_expected prediction;
    $display("test: path at tap 0");
    for (int n = 0; n < 6; n++) begin
      aoa_frame_sums sums = single_path(0, random_amplitude(), $urandom_range(0, 6283) / 1000.0);
      run_frame(sums, plain_info(), n % 3, $sformatf("tap 0 %0d", n), prediction);
      if (prediction.status != 2) begin
        errors++;
        $error("tap 0 case %0d gave status %0d", n, prediction.status);
      end
    end
  endtask

  task automatic test_no_path();
    aoa_expected   prediction;
    aoa_frame_sums sums;
    aoa_frame_info info;
    $display("test: no path, E of 0, saturation flag");
    // silence
    sums = new(WINDOW);
    run_frame(sums, plain_info(), 0, "all zero", prediction);
    sums = new(WINDOW);
    sums.saturated = 1;
    sums.noise = random_length(39);
    run_frame(sums, plain_info(), 1, "all zero, saturated", prediction);
    // a floor above the peak
    for (int n = 0; n < 4; n++) begin
      sums = single_path(WINDOW / 2, random_amplitude(), 1.0);
      sums.noise = 64'd137438953472;
      sums.saturated = n % 2;
      info = plain_info();
      info.noise_factor = 8'hFF;
      run_frame(sums, info, n % 3, $sformatf("below floor %0d", n), prediction);
      if (prediction.found) begin
        errors++;
        $error("floor case %0d found a path", n);
      end
    end
    // a saturated frame with a path
    sums = single_path(WINDOW / 2, random_amplitude(), 2.0);
    sums.saturated = 1;
    run_frame(sums, plain_info(), 0, "saturated path", prediction);
    // a path with one antenna silent
    for (int n = 0; n < 4; n++) begin
      sums = single_path(WINDOW / 3, random_amplitude(), 0.5);
      if (n % 2) sums.e_a[WINDOW/3-1] = 0;
      else sums.e_b[WINDOW/3-1] = 0;
      if (n >= 2) begin
        sums.p_re[WINDOW/3-1] = 0;
        sums.p_im[WINDOW/3-1] = 0;
      end
      run_frame(sums, plain_info(), n % 3, $sformatf("silent antenna %0d", n), prediction);
    end
  endtask

  task automatic test_span_edges();
    aoa_expected prediction;
    $display("test: paths at the span edges");
    for (int n = 0; n < 24; n++) begin
      aoa_frame_sums sums = single_path(
          $urandom_range(2, WINDOW - 3), random_amplitude(), $urandom_range(0, 6283) / 1000.0
      );
      aoa_frame_info info = plain_info();
      aoa_expected guess = preview(sums, info);
      int edge_offset = (n % 3) - 1;
      if ((n / 3) % 2) begin
        info.span_lo = (guess.psi + edge_offset) & 16'hFFFF;
        info.span_hi = 16'h7FFF;
      end else begin
        info.span_hi = (guess.psi + edge_offset) & 16'hFFFF;
        info.span_lo = 16'h8000;
      end
      // the edges at the ends of the phase range too
      if (n >= 18) begin
        info.offset  = (guess.raw - ((n % 2) ? 32767 : -32768)) & 16'hFFFF;
        info.span_lo = (n % 2) ? 16'h7FFE : 16'h8000;
        info.span_hi = (n % 2) ? 16'h7FFF : 16'h8001;
      end
      run_frame(sums, info, n % 3, $sformatf("span edge %0d", n), prediction);
    end
  endtask

  task automatic test_table_edges();
    aoa_expected prediction;
    int targets[$];
    $display("test: table interpolation at segment edges and the ends of psi");
    targets = '{-32768, -32767, 32767, 32766, 0, -1};
    for (int i = 0; i < 64; i += 7) begin
      targets.push_back(-32768 + 1024 * i);
      targets.push_back(-32768 + 1024 * i + 1);
      targets.push_back(-32768 + 1024 * i + 1023);
      targets.push_back(-32768 + 1024 * i + 512);
    end
    foreach (targets[t]) begin
      aoa_frame_sums sums = single_path(
          WINDOW / 2, random_amplitude(), $urandom_range(0, 6283) / 1000.0
      );
      aoa_frame_info info = random_info();
      aoa_expected guess;
      info.span_lo = 16'h8000;
      info.span_hi = 16'h7FFF;
      guess = preview(sums, info);
      info.offset = (guess.raw - targets[t]) & 16'hFFFF;
      // extreme slopes at some edges
      if (t % 3 == 0) begin
        for (int i = 0; i < 65; i++) info.table_entry[i] = (i % 2) ? 32767 : -32768;
      end
      run_frame(sums, info, t % 3, $sformatf("psi %0d", targets[t]), prediction);
      if (prediction.psi != targets[t]) begin
        errors++;
        $error("table case missed its psi: %0d for %0d", prediction.psi, targets[t]);
      end
    end
  endtask

  task automatic test_magnitudes();
    aoa_expected prediction;
    $display("test: P and E of every size at the path");
    for (int n = 0; n < 60; n++) begin
      aoa_frame_sums sums = new(WINDOW);
      aoa_frame_info info = random_info();
      int path = $urandom_range(0, WINDOW - 1);
      for (int k = 0; k < WINDOW; k++) begin
        sums.e_a[k]  = (k < path) ? 0 : random_length($urandom_range(0, 20));
        sums.e_b[k]  = (k < path) ? 0 : random_length($urandom_range(0, 20));
        sums.p_re[k] = random_component();
        sums.p_im[k] = random_component();
      end
      sums.e_a[path] = (n % 5 == 0) ? 64'd274877906943 : random_length($urandom_range(21, 38));
      sums.e_b[path] = (n % 7 == 0) ? 0 : random_length($urandom_range(0, 38));
      if (n % 11 == 0) begin
        sums.p_re[path] = 0;
        sums.p_im[path] = 0;
      end
      sums.noise = 0;
      info.noise_factor = 0;
      info.peak_frac = 0;
      run_frame(sums, info, n % 3, $sformatf("magnitude %0d", n), prediction);
    end
  endtask

  task automatic test_extremes();
    aoa_expected   prediction;
    aoa_frame_sums sums;
    aoa_frame_info info;
    $display("test: full-scale sums and ties");
    sums = new(WINDOW);
    for (int k = 0; k < WINDOW; k++) begin
      sums.e_a[k]  = 64'd274877906943;
      sums.e_b[k]  = 64'd274877906943;
      sums.p_re[k] = -(64'sd1 <<< 37);
      sums.p_im[k] = -(64'sd1 <<< 37);
    end
    sums.noise = 64'd549755813887;
    sums.saturated = 1;
    info = random_info();
    info.noise_factor = 8'hFF;
    info.peak_frac = 8'hFF;
    run_frame(sums, info, 0, "full scale, high floor", prediction);
    info.noise_factor = 8'h00;
    run_frame(sums, info, 1, "full scale, equal taps", prediction);
    // equal peaks, and a tap one above the peak fraction
    sums = new(WINDOW);
    sums.e_a[5] = 1000;
    sums.e_a[WINDOW-1] = 1000;
    sums.e_b[3] = 125;
    sums.e_b[4] = 126;
    sums.p_re[3] = 77;
    sums.p_re[4] = -3;
    sums.p_im[4] = 5;
    info = plain_info();
    info.noise_factor = 0;
    info.peak_frac = 32;
    run_frame(sums, info, 2, "fraction edge", prediction);
    if (prediction.tap != 4) begin
      errors++;
      $error("fraction edge case took tap %0d", prediction.tap);
    end
  endtask

  // Ties with the noise threshold, and quality figures that neither
  // saturate nor vanish at the ends of the exponent range
  task automatic test_threshold_ties();
    aoa_expected prediction;
    $display("test: taps equal to the noise threshold");
    for (int n = 0; n < 12; n++) begin
      aoa_frame_sums sums = new(WINDOW);
      aoa_frame_info info = random_info();
      longint unsigned threshold;
      int path = $urandom_range(2, WINDOW - 1);
      info.noise_factor = $urandom_range(1, 255);
      info.peak_frac = 0;
      sums.noise = random_length($urandom_range(8, 39));
      threshold = (longint'(info.noise_factor) * sums.noise) >> 4;
      if (threshold >= 64'd274877906943) begin
        sums.noise = sums.noise >> 8;
        threshold  = (longint'(info.noise_factor) * sums.noise) >> 4;
      end
      // the taps before the path sit on the threshold or just below it, and
      // the path just above it
      for (int k = 0; k < path; k++) begin
        sums.e_a[k] = threshold - (threshold >> 1) - n % 2;
        sums.e_b[k] = threshold >> 1;
      end
      sums.e_a[path]  = threshold;
      sums.e_b[path]  = 1;
      sums.p_re[path] = random_component();
      sums.p_im[path] = random_component();
      run_frame(sums, info, n % 3, $sformatf("tie %0d", n), prediction);
      if (prediction.tap != path) begin
        errors++;
        $error("tie case %0d took tap %0d for %0d", n, prediction.tap, path);
      end
    end
  endtask

  task automatic test_quality_sweep();
    aoa_expected prediction;
    int chosen = 0;
    int tries = 0;
    $display("test: coherence and ratio at the ends of their exponents");
    while (chosen < 80 && tries < 40000) begin
      aoa_frame_sums sums = new(WINDOW);
      aoa_frame_info info = plain_info();
      aoa_expected guess;
      int path = $urandom_range(1, WINDOW - 1);
      int sigma = $urandom_range(0, 22);
      int sigma_a = $urandom_range(0, 22);
      int sigma_b = $urandom_range(0, 22);
      bit coherence_edge;
      bit ratio_edge;
      tries++;
      // a 38-bit sum has sigma 23 only at -2^37
      sums.p_re[path] = longint'(random_length(15 + sigma)) * ($urandom_range(1) ? -1 : 1);
      if ($urandom_range(15) == 0) sums.p_re[path] = -(64'sd1 <<< 37);
      sums.p_im[path] = longint'(random_length($urandom_range(0, 14 + sigma))) *
          ($urandom_range(1) ? -1 : 1);
      if ($urandom_range(1)) begin
        longint swap = sums.p_re[path];
        sums.p_re[path] = sums.p_im[path];
        sums.p_im[path] = swap;
      end
      sums.e_a[path] =
          random_length(sigma_a + ($urandom_range(3) == 0 ? $urandom_range(1, 16) : 16));
      sums.e_b[path] =
          random_length(sigma_b + ($urandom_range(3) == 0 ? $urandom_range(1, 16) : 16));
      info.noise_factor = 0;
      info.peak_frac = 0;
      guess = preview(sums, info);
      coherence_edge = guess.coherence != 0 && guess.coherence != 65535 &&
          (guess.coherence_exp >= 16 || guess.coherence_exp <= 0);
      ratio_edge = guess.ratio != 0 && guess.ratio != 65535 &&
          (guess.ratio_exp >= 20 || guess.ratio_exp <= 0);
      if (guess.found && (coherence_edge || ratio_edge || tries % 500 == 0)) begin
        chosen++;
        run_frame(sums, info, chosen % 3, $sformatf(
                  "quality %0d (exponents %0d, %0d)", chosen, guess.coherence_exp, guess.ratio_exp),
                  prediction);
      end
    end
    $display("  %0d cases from %0d draws", chosen, tries);
  endtask

  task automatic test_random();
    aoa_expected prediction;
    $display("test: random sums and settings");
    for (int n = 0; n < FRAMES; n++) begin
      run_frame(random_sums(), random_info(), $urandom_range(0, 2), $sformatf("random %0d", n),
                prediction);
    end
  endtask

  // error ends alone, in a computation, after a receive reset, and after an
  // OK end that a receive reset overtakes
  task automatic test_errors();
    aoa_expected prediction;
    $display("test: error ends");
    for (int status = 5; status <= 8; status++) run_error(status, $sformatf("error %0d", status));
    for (int n = 0; n < 24; n++) begin
      aoa_frame_sums sums = single_path(WINDOW / 2, random_amplitude(), 0.3);
      aoa_frame_info info = random_info();
      int status = 5 + n % 4;
      apply_settings(info);
      // with the OK end in, the error must come before the frame's push
      if (n % 4 == 3) pulse_end(0, info);
      pulse_done(sums);
      repeat ($urandom_range(0, (n % 4 == 3) ? WINDOW : LATENCY_TARGET - 20)) @(negedge clk);
      if (n % 2) begin
        // The reset alone drops the frame, even when the ABORTED end comes
        // after the time the push would have taken.
        host_rx_reset = 1'b1;
        @(negedge clk);
        host_rx_reset = 1'b0;
        repeat ((n % 4 == 3) ? $urandom_range(100, 200) : $urandom_range(0, 2)) @(negedge clk);
        status = 8;
      end
      run_error(status, $sformatf("error %0d in a run", n));
      repeat (LATENCY_TARGET) @(negedge clk);
      // the next frame runs as usual
      run_frame(single_path(WINDOW / 2, random_amplitude(), 1.1), random_info(), n % 3, $sformatf(
                "after error %0d", n), prediction);
    end
  endtask

  // the tag is the counter of the push cycle
  task automatic test_tags();
    aoa_expected prediction;
    bit running = 1;
    $display("test: tag changes around the push");
    fork
      begin
        while (running) begin
          @(negedge clk);
          host_tag = $urandom;
        end
      end
      begin
        for (int n = 0; n < 10; n++)
        run_frame(single_path(WINDOW / 2, random_amplitude(), 1.1), random_info(), n % 3, $sformatf(
                  "tag %0d", n), prediction);
        run_error(6, "tag error");
        running = 0;
      end
    join
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    test_single_path();
    test_first_tap();
    test_no_path();
    test_span_edges();
    test_table_edges();
    test_magnitudes();
    test_extremes();
    test_threshold_ties();
    test_quality_sweep();
    test_errors();
    test_tags();
    test_random();

    repeat (20) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d entries never pushed", expected.size());
    end
    if (latency_max > LATENCY_TARGET) begin
      errors++;
      $error("a push came %0d cycles after done, over %0d", latency_max, LATENCY_TARGET);
    end
    $display("tb_aoa_angle W=%0d N=%0d: %0d pushes (status 0..8: %0p)", WINDOW, FFT_N, pushes,
             status_count);
    $display("tb_aoa_angle: done to push %0d to %0d cycles over %0d frames with the end in first",
             latency_min, latency_max, latency_frames);
    if (errors == 0) $display("PASS tb_aoa_angle");
    else $display("FAIL tb_aoa_angle: %0d errors", errors);
    $finish;
  end

endmodule
