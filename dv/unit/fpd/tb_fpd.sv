// Unit testbench of the first-path detector
`timescale 1ns / 1ps

module tb_fpd;

  parameter int FFT_N = 1024;

  localparam int ACC_WIDTH = 20;
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"

  localparam int MAX_CYCLES = 4 * FFT_N;
  localparam int FULL_SCALE = (1 << (CIR_W - 1)) - 1;

  // ------------------------------------------------------------------
  // Reference model and CIR generator
  // ------------------------------------------------------------------

  class fpd_cir;
    int re[FFT_N];
    int im[FFT_N];

    function void clear();
      foreach (re[i]) begin
        re[i] = 0;
        im[i] = 0;
      end
    endfunction

    function int clip(real value);
      if (value > FULL_SCALE) return FULL_SCALE;
      if (value < -FULL_SCALE - 1) return -FULL_SCALE - 1;
      return $rtoi(value);
    endfunction

    // complex Gaussian noise of a given RMS per component
    function void add_noise(real rms);
      foreach (re[i]) begin
        re[i] = clip(re[i] + rms * gauss());
        im[i] = clip(im[i] + rms * gauss());
      end
    endfunction

    // a pulse about one sample wide, placed at a fractional position
    function void add_path(real position, real amplitude, real phase);
      for (int k = -3; k <= 3; k++) begin
        int  index = ($rtoi($floor(position)) + k + FFT_N) % FFT_N;
        real offset = ($floor(position) + k) - position;
        real shape = (offset == 0.0) ? 1.0 : $sin(3.14159265 * offset) / (3.14159265 * offset);
        shape = shape * (0.54 + 0.46 * $cos(3.14159265 * offset / 4.0));
        re[index] = clip(re[index] + amplitude * shape * $cos(phase));
        im[index] = clip(im[index] + amplitude * shape * $sin(phase));
      end
    endfunction

    static function real gauss();
      real u1 = ($urandom_range(1, 1_000_000)) / 1_000_001.0;
      real u2 = ($urandom_range(0, 1_000_000)) / 1_000_001.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265 * u2);
    endfunction
  endclass

  class fpd_model;
    longint mag[FFT_N];
    int edge_index;
    longint peak;
    int peak_index;
    longint noise_mean;
    longint threshold;
    bit found;
    int edge_at;

    function void run(fpd_cir cir, int noise_factor, int peak_frac, int search_back);
      longint noise_sum = 0;
      int window;
      int start;
      foreach (mag[i]) begin
        longint a = (cir.re[i] < 0) ? -cir.re[i] : cir.re[i];
        longint b = (cir.im[i] < 0) ? -cir.im[i] : cir.im[i];
        mag[i] = (a > b) ? a + b / 2 : b + a / 2;
      end
      peak = -1;
      foreach (mag[i]) begin
        if (mag[i] > peak) begin
          peak = mag[i];
          peak_index = i;
        end
        if (i >= 3 * FFT_N / 4) noise_sum += mag[i];
      end
      noise_mean = noise_sum / (FFT_N / 4);
      threshold  = noise_factor * noise_mean / 16;
      if (peak_frac * peak / 256 > threshold) threshold = peak_frac * peak / 256;
      window  = (search_back == 0) ? FFT_N / 8 : search_back;
      start   = (peak_index - window + FFT_N) % FFT_N;
      found   = 1'b0;
      edge_at = -1;
      for (int k = 0; k <= window; k++) begin
        int i = (start + k) % FFT_N;
        if (mag[i] > threshold) begin
          found = 1'b1;
          edge_at = k;
          edge_index = i;
          break;
        end
      end
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Design, CIR memory and stimulus
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [FACTOR_W-1:0] cfg_noise_factor = 8'h40;
  logic [FACTOR_W-1:0] cfg_peak_frac = 8'h20;
  logic [INDEX_W-1:0] cfg_search_back = '0;
  logic host_rx_reset = 1'b0;
  logic fft_cir_done = 1'b0;

  wire fpd_cir_rd_en;
  wire [GROUP_W-1:0] fpd_cir_rd_group;
  logic [BANKS*CIR_WORD_W-1:0] cir_rd_data;
  wire fpd_busy;
  wire fpd_done;
  wire fpd_found;
  wire [POS_W-1:0] fpd_first_path;
  wire [PEAK_W-1:0] fpd_peak_mag;
  wire [INDEX_W-1:0] fpd_peak_index;

  sfu_fpd #(
      .FFT_N(FFT_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_search_back(cfg_search_back),
      .host_rx_reset(host_rx_reset),
      .fft_cir_done(fft_cir_done),
      .fpd_cir_rd_en(fpd_cir_rd_en),
      .fpd_cir_rd_group(fpd_cir_rd_group),
      .cir_rd_data(cir_rd_data),
      .fpd_busy(fpd_busy),
      .fpd_done(fpd_done),
      .fpd_found(fpd_found),
      .fpd_first_path(fpd_first_path),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index)
  );

  // CIR memory with the two-cycle group read of the correlation engine
  fpd_cir memory = new();
  logic [BANKS*CIR_WORD_W-1:0] read_stage;

  always @(posedge clk) begin
    if (fpd_cir_rd_en) begin
      for (int lane = 0; lane < BANKS; lane++) begin
        read_stage[lane*CIR_WORD_W+:CIR_W] <= memory.re[fpd_cir_rd_group*BANKS+lane][CIR_W-1:0];
        read_stage[lane*CIR_WORD_W+CIR_W+:CIR_W] <= memory.im[fpd_cir_rd_group*BANKS+lane][CIR_W-1:0];
      end
    end else begin
      read_stage <= 'x;
    end
    cir_rd_data <= read_stage;
  end

  // reads only while busy
  int errors = 0;
  int runs = 0;
  int found_runs = 0;
  int longest = 0;

  always @(posedge clk) begin
    if (rst_n && fpd_cir_rd_en && !fpd_busy) begin
      errors++;
      $error("read outside the busy window");
    end
    if (rst_n && fpd_done && fpd_busy) begin
      errors++;
      $error("busy still high with done");
    end
  end

  fpd_model model = new();

  task automatic check_run(string name, int noise_factor, int peak_frac, int search_back,
                           bit expect_found = 1'b0, bit check_expect = 1'b0);
    int cycles = 0;
    int offset;
    cfg_noise_factor <= 8'(noise_factor);
    cfg_peak_frac <= 8'(peak_frac);
    cfg_search_back <= INDEX_W'(search_back);
    model.run(memory, noise_factor, peak_frac, search_back);
    @(posedge clk);
    fft_cir_done <= 1'b1;
    @(posedge clk);
    fft_cir_done <= 1'b0;
    // the configuration is taken at the start, so it may change now
    cfg_noise_factor <= 8'($urandom);
    cfg_search_back <= INDEX_W'($urandom);
    while (!fpd_done && cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    runs++;
    if (cycles > longest) longest = cycles;
    if (!fpd_done) begin
      errors++;
      $error("%s: no done", name);
      return;
    end
    // the interpolation core's grid runs from e - 1 to e - 1 + 31/8
    offset = (int'(fpd_first_path) - (model.edge_index - 1) * 64 + 2 * FFT_N * 64) % (FFT_N * 64);
    if (fpd_found !== model.found ||
        (model.found && !(offset <= 31 * 8 + 4 || offset >= FFT_N * 64 - 4)) ||
        fpd_peak_index !== INDEX_W'(model.peak_index) ||
        fpd_peak_mag !== PEAK_W'(model.peak >> (CIR_W + 1 - PEAK_W))) begin
      errors++;
      $error(
          "%s: found %b path %0d peak %0d at %0d, expected %b near edge %0d, peak %0d at %0d (thr %0d)",
          name, fpd_found, fpd_first_path, fpd_peak_mag, fpd_peak_index, model.found,
          model.edge_index, model.peak >> (CIR_W + 1 - PEAK_W), model.peak_index, model.threshold);
    end
    if (check_expect && (model.found != expect_found || (expect_found && fpd_found !== 1'b1))) begin
      errors++;
      $error("%s: the case does not show what it should (found %b)", name, model.found);
    end
    if (model.found) found_runs++;
    @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_single_path();
    $display("test: single path in noise, random place and phase");
    for (int n = 0; n < 40; n++) begin
      memory.clear();
      memory.add_noise(2000.0);
      memory.add_path($urandom_range(0, FFT_N * 3 / 4 - 1) + $urandom_range(0, 99) / 100.0,
                      1_000_000.0 + $urandom_range(0, 3_000_000), $urandom_range(0, 628) / 100.0);
      check_run($sformatf("single %0d", n), 64, 32, 0);
    end
  endtask

  // the reported first path is within a sample of a given index
  function automatic bit near(int index);
    real error = path_error(fpd_first_path, index);
    return (error >= -1.0) && (error <= 1.0);
  endfunction

  // position error in samples, with the wrap of the CIR
  function automatic real path_error(int position, real truth);
    real error = position / 64.0 - truth;
    if (error > FFT_N / 2) error -= FFT_N;
    if (error < -FFT_N / 2) error += FFT_N;
    return error;
  endfunction

  task automatic test_weak_first_path();
    real position;
    real error;
    real square_sum = 0.0;
    real square_sum_edge = 0.0;
    int  gross = 0;
    $display("test: first path 6 dB below an echo 2 samples later");
    for (int n = 0; n < 32; n++) begin
      memory.clear();
      memory.add_noise(1500.0);
      position = FFT_N / 8 + n * (FFT_N / 128) + (n % 8) / 8.0;
      memory.add_path(position, 1_000_000.0, 0.3 * n);
      memory.add_path(position + 2.0, 2_000_000.0, 0.3 * n + (n % 4) * 0.8);
      check_run($sformatf("6 dB %0d", n), 64, 64, 0);
      error = path_error(fpd_first_path, position);
      square_sum += error * error;
      square_sum_edge += (model.edge_index - position) * (model.edge_index - position);
      if (error > 1.0 || error < -1.0) gross++;
    end
    $display("  RMS error %0.3f samples (edge sample %0.3f), %0d of 32 off by more than one sample",
             $sqrt(square_sum / 32), $sqrt(square_sum_edge / 32), gross);
  endtask

  task automatic test_single_accuracy(int peak_frac);
    real position;
    real error;
    real square_sum = 0.0;
    int  gross = 0;
    $display("test: single path accuracy over sub-sample offsets, peak fraction %0d/256",
             peak_frac);
    for (int n = 0; n < 32; n++) begin
      memory.clear();
      memory.add_noise(3000.0);
      position = FFT_N / 4 + n / 32.0 * 4.0;
      memory.add_path(position, 2_000_000.0, 0.7 * n);
      check_run($sformatf("single offset %0d", n), 64, peak_frac, 0);
      error = path_error(fpd_first_path, position);
      square_sum += error * error;
      if (error > 0.5 || error < -0.5) gross++;
    end
    $display("  RMS error %0.3f samples, %0d of 32 off by more than half a sample",
             $sqrt(square_sum / 32), gross);
  endtask

  task automatic test_search_back_noise();
    $display("test: first path below the peak fraction, found against the noise");
    memory.clear();
    memory.add_noise(1000.0);
    memory.add_path(FFT_N / 8, 300_000.0, 0.5);
    memory.add_path(FFT_N / 8 + 30, 3_000_000.0, 1.7);
    // a low peak fraction lets the noise term set the threshold
    check_run("below fraction, noise threshold", 80, 4, 0, 1'b1, 1'b1);
    if (!near(FFT_N / 8)) begin
      errors++;
      $error("weak path not taken: %0d", fpd_first_path);
    end
    // a fraction of one quarter hides it behind the echo
    check_run("hidden by the peak fraction", 80, 64, 0, 1'b1, 1'b1);
    if (!near(FFT_N / 8 + 30)) begin
      errors++;
      $error("echo not taken: %0d", fpd_first_path);
    end
  endtask

  task automatic test_windows();
    $display("test: windows that wrap, full window, ties, no path");
    // peak near index 0, window wraps through the end
    memory.clear();
    memory.add_noise(1000.0);
    memory.add_path(3.0, 2_000_000.0, 0.0);
    memory.add_path(FFT_N - 20.0, 800_000.0, 1.0);
    check_run("wrap", 40, 16, FFT_N / 8);
    // the widest window starts right after the peak
    memory.clear();
    memory.add_noise(1000.0);
    memory.add_path(FFT_N / 8, 2_000_000.0, 0.0);
    memory.add_path(FFT_N / 8 + 10, 900_000.0, 0.0);
    check_run("full window", 40, 16, FFT_N - 1);
    check_run("one sample", 40, 16, 1);
    // equal peaks, the lower index wins
    memory.clear();
    memory.re[FFT_N/16] = 5_000_000;
    memory.re[FFT_N/8]  = -5_000_000;
    memory.im[FFT_N/10] = 3_000_000;
    check_run("tie", 16, 16, 64);
    // an edge exactly W samples before the peak is inside the window
    memory.clear();
    memory.re[FFT_N/4] = 1_000_000;
    memory.re[FFT_N/4+10] = 4_000_000;
    check_run("window start", 16, 16, 10, 1'b1, 1'b1);
    if (!near(FFT_N / 4)) begin
      errors++;
      $error("window start case takes %0d", fpd_first_path);
    end
    // a plateau ahead of a stronger echo
    memory.clear();
    memory.re[FFT_N/8]   = 1_000_000;
    memory.re[FFT_N/8+1] = 1_000_000;
    memory.re[FFT_N/8+3] = 4_000_000;
    check_run("plateau", 16, 16, 0, 1'b1, 1'b1);
    if (!near(FFT_N / 8)) begin
      errors++;
      $error("plateau case takes %0d", fpd_first_path);
    end
    // A narrow pulse one sample after the edge, with silence before it, as
    // the correlation engine gives for a single path. Ringing of the
    // interpolation ahead of the edge must not be taken for the path.
    memory.clear();
    begin
      int pulse_re[6] = '{-3458, 150639, 898526, 161100, 335, -7781};
      int pulse_im[6] = '{903, 63918, 359540, 65641, 388, -2339};
      for (int k = 0; k < 6; k++) begin
        memory.re[FFT_N/8+k] = pulse_re[k];
        memory.im[FFT_N/8+k] = pulse_im[k];
      end
    end
    check_run("narrow pulse", 64, 32, 0, 1'b1, 1'b1);
    if (path_error(
            fpd_first_path, FFT_N / 8 + 2
        ) > 0.25 || path_error(
            fpd_first_path, FFT_N / 8 + 2
        ) < -0.25) begin
      errors++;
      $error("narrow pulse at %0d taken at %0.3f", FFT_N / 8 + 2, fpd_first_path / 64.0);
    end
    // flat magnitude with a high noise factor leaves nothing above
    memory.clear();
    foreach (memory.re[i]) memory.re[i] = (i % 2) ? 1000 : -1000;
    check_run("no path", 255, 0, 0, 1'b0, 1'b1);
    // full-scale components
    memory.clear();
    memory.add_noise(500.0);
    memory.re[FFT_N/2] = -FULL_SCALE - 1;
    memory.im[FFT_N/2] = -FULL_SCALE - 1;
    check_run("full scale", 16, 128, 0);
  endtask

  task automatic test_random();
    $display("test: random multipath channels and settings");
    for (int n = 0; n < 60; n++) begin
      int  paths = $urandom_range(1, 5);
      real first = $urandom_range(FFT_N / 16, FFT_N / 2);
      memory.clear();
      memory.add_noise($urandom_range(100, 20000));
      for (int p = 0; p < paths; p++)
      memory.add_path(first + p * $urandom_range(1, 12) + $urandom_range(0, 9) / 10.0,
                      $urandom_range(100_000, 4_000_000), $urandom_range(0, 628) / 100.0);
      check_run($sformatf("random %0d", n), $urandom_range(0, 255), $urandom_range(0, 255),
                (n % 4 == 0) ? 0 : $urandom_range(1, FFT_N - 1));
    end
  endtask

  task automatic test_reset_abort();
    int cycles = 0;
    $display("test: receive reset in mid-run");
    memory.clear();
    memory.add_path(77.0, 1_000_000.0, 0.0);
    fft_cir_done <= 1'b1;
    @(posedge clk);
    fft_cir_done <= 1'b0;
    repeat (FFT_N / 32) @(posedge clk);
    host_rx_reset <= 1'b1;
    @(posedge clk);
    host_rx_reset <= 1'b0;
    repeat (4 * FFT_N / 16) begin
      @(posedge clk);
      if (fpd_done || fpd_busy) cycles++;
    end
    if (cycles != 0) begin
      errors++;
      $error("detector still busy or done after the reset");
    end
    // a run right after the reset
    check_run("after reset", 64, 32, 0);
  endtask

  initial begin
    cir_rd_data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    test_single_path();
    test_weak_first_path();
    test_single_accuracy(32);
    test_single_accuracy(80);
    test_search_back_noise();
    test_windows();
    test_random();
    test_reset_abort();

    if (errors == 0)
      $display(
          "PASS tb_fpd FFT_N=%0d: %0d runs, %0d with a path, longest %0d cycles",
          FFT_N,
          runs,
          found_runs,
          longest
      );
    else $display("FAIL tb_fpd FFT_N=%0d: %0d errors", FFT_N, errors);
    $finish;
  end

endmodule
