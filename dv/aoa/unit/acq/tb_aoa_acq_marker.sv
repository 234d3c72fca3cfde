// Unit testbench of the acquisition's drift and marker test
`timescale 1ns / 1ps

module tb_aoa_acq_marker;

  parameter int FFT_N = 256;

  localparam ACC_WIDTH = 20;

  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"

  localparam real PI = 3.14159265358979;
  // The unit rounds the step to 2^-10 turn and reads a table of
  // round(2^11 sin), so a decision is only checked when the exact test
  // clears this fraction of |c(j) conj(c(j-1))|.
  localparam real ROTATION_ERROR = 2.0 * PI / 2048.0 + 1.4143 / 4096.0;
  // pairs placed this close to the decision, as fractions of the magnitude
  localparam real EDGE_LOW = 0.0040;
  localparam real EDGE_HIGH = 0.0075;
  localparam int PAIR_GAP = 10;
  localparam int DECIDE_LIMIT = 8;
  // a step above this turns the carrier by half a turn or more a symbol
  localparam longint STEP_LIMIT = (64'd1 << 27) / FFT_N;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic aoa_acq_restart = 1'b0;
  logic [DRIFT_RATIO_W-1:0] cfg_drift_ratio = 16'd10082;
  logic acq_cfo_done = 1'b0;
  logic [NCO_W-1:0] acq_cfo_step = '0;
  logic acq_cfo_dot_valid = 1'b0;
  logic [ACQ_PROD_W-1:0] acq_cfo_dot_re = '0;
  logic [ACQ_PROD_W-1:0] acq_cfo_dot_im = '0;
  logic [ACQ_PROD_W:0] acq_cfo_marker_limit = '0;
  wire aoa_acq_estimated;
  wire signed [ACQ_DRIFT_W-1:0] aoa_acq_drift_estimate;
  wire aoa_acq_decide;
  wire aoa_acq_decide_marker;

  sfu_aoa_acq_marker #(
      .FFT_N(FFT_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_acq_restart(aoa_acq_restart),
      .cfg_drift_ratio(cfg_drift_ratio),
      .acq_cfo_done(acq_cfo_done),
      .acq_cfo_step(acq_cfo_step),
      .acq_cfo_dot_valid(acq_cfo_dot_valid),
      .acq_cfo_dot_re(acq_cfo_dot_re),
      .acq_cfo_dot_im(acq_cfo_dot_im),
      .acq_cfo_marker_limit(acq_cfo_marker_limit),
      .aoa_acq_estimated(aoa_acq_estimated),
      .aoa_acq_drift_estimate(aoa_acq_drift_estimate),
      .aoa_acq_decide(aoa_acq_decide),
      .aoa_acq_decide_marker(aoa_acq_decide_marker)
  );

  typedef struct {
    longint cycle;
    bit checked;
    bit marker;
    string name;
  } pair_t;

  pair_t pending[$];
  int errors = 0;
  int pairs = 0;
  int checked_pairs = 0;
  int markers = 0;
  longint cycle = 0;

  // decisions in pair order
  always @(posedge clk) begin
    cycle++;
    if (rst_n && aoa_acq_decide) begin
      pair_t pair;
      if (pending.size() == 0) begin
        errors++;
        $error("decision without a pair");
      end else begin
        pair = pending.pop_front();
        if (cycle - pair.cycle > DECIDE_LIMIT) begin
          errors++;
          $error("%s: decision %0d cycles after the pair", pair.name, cycle - pair.cycle);
        end
        if (pair.checked && aoa_acq_decide_marker !== pair.marker) begin
          errors++;
          $error("%s: marker %b, expected %b", pair.name, aoa_acq_decide_marker, pair.marker);
        end
        if (!pair.checked && aoa_acq_decide_marker !== 1'b0 && aoa_acq_decide_marker !== 1'b1) begin
          errors++;
          $error("%s: marker decision unknown", pair.name);
        end
      end
    end else if (rst_n && aoa_acq_decide_marker) begin
      errors++;
      $error("marker without a decision");
    end
    if (pending.size() > 0 && cycle - pending[0].cycle > DECIDE_LIMIT) begin
      errors++;
      $error("%s: no decision", pending[0].name);
      void'(pending.pop_front());
    end
  end

  // cycle watchdog
  initial begin
    wait (cycle >= 2_000_000);
    $error("watchdog: no end after %0d cycles", cycle);
    $display("FAIL tb_aoa_acq_marker FFT_N=%0d", FFT_N);
    $finish;
  end

  // the carrier step per symbol in turns
  function automatic real step_turns(longint step);
    return real'(step) * FFT_N / 268435456.0;
  endfunction

  // Re(p e^(-i phi)) + limit
  function automatic real marker_test(longint re, longint im, longint limit, longint step);
    real phi = 2.0 * PI * step_turns(step);
    return real'(re) * $cos(phi) + real'(im) * $sin(phi) + real'(limit);
  endfunction

  // d = (step R) >> (20 - log2 N)
  function automatic longint drift_of(longint step, longint ratio);
    return (step * ratio) >>> (20 - LOG2N);
  endfunction

  task automatic restart();
    @(negedge clk);
    aoa_acq_restart = 1'b1;
    @(negedge clk);
    aoa_acq_restart = 1'b0;
  endtask

  // one pair, and its decision when the exact test is clear of the rounding
  task automatic send_pair(longint re, longint im, longint limit, longint step, bit armed,
                           string name);
    pair_t pair;
    real value = marker_test(re, im, limit, step);
    real magnitude = $sqrt(real'(re) * re + real'(im) * im);
    @(negedge clk);
    acq_cfo_dot_valid = 1'b1;
    acq_cfo_dot_re = re[ACQ_PROD_W-1:0];
    acq_cfo_dot_im = im[ACQ_PROD_W-1:0];
    acq_cfo_marker_limit = limit[ACQ_PROD_W:0];
    pair.cycle = cycle;
    pair.name = name;
    pair.marker = armed && (value < 0.0);
    pair.checked = !armed || (value > ROTATION_ERROR * magnitude + 2.0) ||
        (value < -ROTATION_ERROR * magnitude - 2.0);
    pending.push_back(pair);
    pairs++;
    if (pair.checked) checked_pairs++;
    if (pair.checked && pair.marker) markers++;
    @(negedge clk);
    acq_cfo_dot_valid = 1'b0;
    repeat (PAIR_GAP - 1) @(negedge clk);
  endtask

  // a pair of magnitude `magnitude` at angle `angle` from the rotation
  task automatic send_polar(real magnitude, real angle, longint limit, longint step, bit armed,
                            string name);
    real phi = 2.0 * PI * step_turns(step) + angle;
    longint re = longint'($floor(magnitude * $cos(phi) + 0.5));
    longint im = longint'($floor(magnitude * $sin(phi) + 0.5));
    send_pair(re, im, limit, step, armed, name);
  endtask

  function automatic real random_magnitude();
    return 2.0 ** ($urandom_range(120, 295) / 10.0);
  endfunction

  // One estimate: a few pairs before it, the step, then pairs all round the
  // rotation and pairs just either side of the decision.
  task automatic run_estimate(longint step, longint ratio, string name);
    longint expected;
    int wait_cycles;
    restart();
    if (aoa_acq_estimated !== 1'b0) begin
      errors++;
      $error("%s: estimate still flagged after the restart", name);
    end

    // no marker before the estimate, whatever the test says
    for (int n = 0; n < 3; n++) begin
      send_polar(random_magnitude(), PI, 0, step, 0, $sformatf("%s before %0d", name, n));
    end

    @(negedge clk);
    cfg_drift_ratio = ratio[DRIFT_RATIO_W-1:0];
    acq_cfo_step = step[NCO_W-1:0];
    acq_cfo_done = 1'b1;
    @(negedge clk);
    acq_cfo_done = 1'b0;
    wait_cycles = 0;
    while (!aoa_acq_estimated && wait_cycles < 16) begin
      @(negedge clk);
      wait_cycles++;
    end
    expected = drift_of(step, ratio);
    if (!aoa_acq_estimated) begin
      errors++;
      $error("%s: no estimate", name);
    end else if (longint'(aoa_acq_drift_estimate) != expected) begin
      errors++;
      $error("%s: drift %0d for step %0d and ratio %0d, expected %0d", name,
             aoa_acq_drift_estimate, step, ratio, expected);
    end

    for (int n = 0; n < 12; n++) begin
      real magnitude = random_magnitude();
      longint limit = longint'(magnitude * $urandom_range(0, 750) / 1000.0);
      send_polar(magnitude, 2.0 * PI * $urandom_range(0, 9999) / 10000.0, limit, step, 1,
                 $sformatf("%s round %0d", name, n));
    end

    // The test's value lies EDGE_LOW to EDGE_HIGH of the magnitude above or
    // below zero, on either side of the rotation.
    for (int n = 0; n < 16; n++) begin
      real magnitude = random_magnitude();
      real fraction = $urandom_range(0, 500) / 1000.0;
      real distance = EDGE_LOW + (EDGE_HIGH - EDGE_LOW) * $urandom_range(0, 1000) / 1000.0;
      real side = (n % 2) ? 1.0 : -1.0;
      real angle = $acos(side * distance - fraction);
      longint limit = longint'($floor(fraction * magnitude + 0.5));
      if ((n / 2) % 2) angle = -angle;
      send_polar(magnitude, angle, limit, step, 1, $sformatf("%s edge %0d", name, n));
    end
  endtask

  function automatic longint random_step();
    return longint'($urandom_range(0, 2 * STEP_LIMIT - 2)) - (STEP_LIMIT - 1);
  endfunction

  initial begin
    longint steps[$];
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // still, slow either way, every quadrant, near half a turn, and on the
    // rounding edges of 2^-10 turn
    steps = '{0, 1, -1, STEP_LIMIT / 10, -STEP_LIMIT / 10, STEP_LIMIT / 3, -STEP_LIMIT / 3,
              2 * STEP_LIMIT / 3, -2 * STEP_LIMIT / 3, STEP_LIMIT - 1, -(STEP_LIMIT - 1)};
    for (int k = 1; k < 8; k++) begin
      steps.push_back((k * STEP_LIMIT) / 8 + STEP_LIMIT / 1024);
      steps.push_back(-(k * STEP_LIMIT) / 8 - STEP_LIMIT / 1024);
    end
    foreach (steps[s]) run_estimate(steps[s], 10082, $sformatf("step %0d", steps[s]));
    for (int n = 0; n < 40; n++) begin
      run_estimate(random_step(), $urandom_range(0, 65535), $sformatf("random %0d", n));
    end

    repeat (2 * DECIDE_LIMIT) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d pairs without a decision", pending.size());
    end
    $display("tb_aoa_acq_marker N=%0d: %0d pairs, %0d checked, %0d markers", FFT_N, pairs,
             checked_pairs, markers);
    if (errors == 0) $display("PASS tb_aoa_acq_marker FFT_N=%0d", FFT_N);
    else $display("FAIL tb_aoa_acq_marker FFT_N=%0d with %0d errors", FFT_N, errors);
    $finish;
  end

endmodule
