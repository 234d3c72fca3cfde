// Front end, timebase and RAM wrapper unit test
`timescale 1ns / 1ps

// Counts checks and reports the first failures of each kind.
class scoreboard;
  int passed;
  int failed;
  int reported;

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reported < 40) begin
        reported++;
        $error("%s", what);
      end
    end
  endfunction
endclass

// Reference for the front end, written from its description: the gain rule,
// the NCO update and lane phases, and the time and valid delay.
class fe_reference;
  localparam int LATENCY = 7;
  localparam real TWO_PI = 6.283185307179586;

  // NCO state of the current cycle
  bit [27:0] word;
  bit [27:0] phase;

  function void reset();
    word  = 0;
    phase = 0;
  endfunction

  // the registers of the next cycle from this cycle's controls
  function void advance(bit clear, bit add, bit [27:0] step);
    bit [27:0] next_word;
    bit [27:0] next_phase;
    next_word = clear ? 28'd0 : (add ? word + step : word);
    next_phase = clear ? 28'd0 : phase + {word[26:0], 1'b0};
    word = next_word;
    phase = next_phase;
  endfunction

  static function int saturate(longint value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return int'(value);
  endfunction

  // out = saturate(round(x * gain / 16)), rounding half up
  static function int gain(int x, int gain_code);
    longint product;
    product = longint'(x) * gain_code + 8;
    return saturate(product >>> 4);
  endfunction

  // (i + jq) * exp(-j * 2 * pi * phase / 2^28), without quantization
  static function void rotate(int i, int q, bit [27:0] lane_phase, output real out_i,
                              output real out_q);
    real angle;
    angle = TWO_PI * real'(lane_phase) / 268435456.0;
    out_i = i * $cos(angle) + q * $sin(angle);
    out_q = q * $cos(angle) - i * $sin(angle);
  endfunction

  static function real clip(real value);
    if (value > 511.0) return 511.0;
    if (value < -512.0) return -512.0;
    return value;
  endfunction
endclass

module tb;

  localparam int HISTORY = 1 << 16;
  localparam real ROTATION_TOLERANCE = 3.0;

  // check modes of a source cycle
  localparam int MODE_NONE = 0;
  localparam int MODE_EXACT = 1;
  localparam int MODE_ROTATED = 2;

  localparam int RAM_BENCHES = 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // front end ports
  reg adc_valid = 1'b0;
  reg [7:0] adc_i0 = 8'd0;
  reg [7:0] adc_q0 = 8'd0;
  reg [7:0] adc_i1 = 8'd0;
  reg [7:0] adc_q1 = 8'd0;
  reg [3:0] cfg_dc_shift = 4'd0;
  reg [7:0] cfg_gain = 8'h40;
  reg acq_dc_freeze = 1'b0;
  reg acq_nco_clear = 1'b0;
  reg acq_nco_add = 1'b0;
  reg [27:0] acq_nco_step = 28'd0;
  reg host_tb_load = 1'b0;
  reg [32:0] host_tb_load_value = 33'd0;
  wire fe_valid;
  wire [9:0] fe_i0;
  wire [9:0] fe_q0;
  wire [9:0] fe_i1;
  wire [9:0] fe_q1;
  wire [39:0] fe_time;
  wire [27:0] fe_nco_word;
  wire [39:0] sys_time;

  scoreboard board;
  fe_reference model;

  // per-cycle history since the last reset
  int cycle;
  bit [39:0] time_seen[HISTORY];
  bit valid_in[HISTORY];
  int sample_in[HISTORY][4];
  int gain_in[HISTORY];
  int mode_in[HISTORY];
  bit [27:0] lane_phase[HISTORY][2];
  bit [39:0] time_expected;

  // stimulus settings read by the driver
  int mode_now;
  int valid_percent;
  bit tone_on;
  real tone_frequency;
  real tone_amplitude;
  real tone_start;
  int offset_i;
  int offset_q;
  int noise;
  longint sample_index;

  // DC window sums
  bit window_on;
  real window_sum_i;
  real window_sum_q;
  int window_count;

  // tone flatness
  bit flat_on;
  bit flat_first;
  real flat_reference;
  real flat_worst;

  // RAM wrapper benches
  bit ram_traffic;
  int ram_passed[RAM_BENCHES];
  int ram_failed[RAM_BENCHES];
  int ram_reads[RAM_BENCHES];

  always #1 clk = ~clk;

  sfu_fe #(
      .FFT_N(1024)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_i0(adc_i0),
      .adc_q0(adc_q0),
      .adc_i1(adc_i1),
      .adc_q1(adc_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_gain(cfg_gain),
      .acq_dc_freeze(acq_dc_freeze),
      .acq_nco_clear(acq_nco_clear),
      .acq_nco_add(acq_nco_add),
      .acq_nco_step(acq_nco_step),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .fe_valid(fe_valid),
      .fe_i0(fe_i0),
      .fe_q0(fe_q0),
      .fe_i1(fe_i1),
      .fe_q1(fe_q1),
      .fe_time(fe_time),
      .fe_nco_word(fe_nco_word),
      .sys_time(sys_time)
  );

  // In a macro build these sizes map to one 64-word register file, flops,
  // two 128-word register files, two rows of one-port macros and flops.
  ram_1r1w_bench #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_ram_64x48 (
      .clk(clk),
      .traffic(ram_traffic),
      .passed(ram_passed[0]),
      .failed(ram_failed[0]),
      .reads(ram_reads[0])
  );

  ram_1r1w_bench #(
      .DEPTH(32),
      .WIDTH(100)
  ) u_ram_32x100 (
      .clk(clk),
      .traffic(ram_traffic),
      .passed(ram_passed[1]),
      .failed(ram_failed[1]),
      .reads(ram_reads[1])
  );

  ram_1r1w_bench #(
      .DEPTH(128),
      .WIDTH(70)
  ) u_ram_128x70 (
      .clk(clk),
      .traffic(ram_traffic),
      .passed(ram_passed[2]),
      .failed(ram_failed[2]),
      .reads(ram_reads[2])
  );

  ram_sp_bench #(
      .DEPTH(320),
      .WIDTH(40)
  ) u_sp_320x40 (
      .clk(clk),
      .traffic(ram_traffic),
      .passed(ram_passed[3]),
      .failed(ram_failed[3]),
      .reads(ram_reads[3])
  );

  ram_sp_bench #(
      .DEPTH(16),
      .WIDTH(20)
  ) u_sp_16x20 (
      .clk(clk),
      .traffic(ram_traffic),
      .passed(ram_passed[4]),
      .failed(ram_failed[4]),
      .reads(ram_reads[4])
  );

  function automatic int signed8(bit [7:0] value);
    return int'($signed(value));
  endfunction

  function automatic int signed10(bit [9:0] value);
    return int'($signed(value));
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // monitor: every check runs on the values of one cycle before its edge
  always @(posedge clk) begin
    int source;
    int outputs[4];
    if (!rst_n) begin
      cycle = 0;
      model.reset();
    end else begin
      // record this cycle's inputs
      time_seen[cycle%HISTORY] = sys_time;
      valid_in[cycle%HISTORY] = adc_valid;
      sample_in[cycle%HISTORY] = '{
          adc_valid ? signed8(adc_i0) : 0,
          adc_valid ? signed8(adc_q0) : 0,
          adc_valid ? signed8(adc_i1) : 0,
          adc_valid ? signed8(adc_q1) : 0
      };
      gain_in[cycle%HISTORY] = cfg_gain;
      mode_in[cycle%HISTORY] = mode_now;

      // timebase
      if (cycle > 0)
        board.check(sys_time == time_expected, $sformatf(
                    "cycle %0d: sys_time %h, expected %h", cycle, sys_time, time_expected));
      board.check(sys_time[6:0] == 7'd0, "sys_time low bits not zero");
      time_expected = host_tb_load ? {host_tb_load_value, 7'd0} : sys_time + 40'd128;

      // NCO word, and the lane phases of the pair at the port this cycle
      board.check(fe_nco_word == model.word, $sformatf(
                  "cycle %0d: word %h, expected %h", cycle, fe_nco_word, model.word));
      model.advance(acq_nco_clear, acq_nco_add, acq_nco_step);
      lane_phase[cycle%HISTORY] = '{model.phase, model.phase + model.word};

      // outputs against the pair that entered LATENCY cycles ago
      if (cycle >= fe_reference::LATENCY) begin
        source  = cycle - fe_reference::LATENCY;
        outputs = '{signed10(fe_i0), signed10(fe_q0), signed10(fe_i1), signed10(fe_q1)};
        board.check(fe_time == time_seen[source%HISTORY], $sformatf(
                    "cycle %0d: fe_time %h, expected %h", cycle, fe_time, time_seen[source%HISTORY]
                    ));
        board.check(fe_valid == valid_in[source%HISTORY], $sformatf(
                    "cycle %0d: fe_valid %b", cycle, fe_valid));
        check_samples(source, outputs);
        if (window_on && fe_valid) begin
          window_sum_i += outputs[0] + outputs[2];
          window_sum_q += outputs[1] + outputs[3];
          window_count += 2;
        end
        if (flat_on && fe_valid) check_flat(outputs);
      end
      cycle++;
    end
  end

  task automatic check_samples(int source, int outputs[4]);
    int gained[4];
    real rotated_i;
    real rotated_q;
    int mode;
    mode = mode_in[source%HISTORY];
    if (mode == MODE_NONE) return;
    for (int k = 0; k < 4; k++) begin
      gained[k] = fe_reference::gain(sample_in[source%HISTORY][k], gain_in[source%HISTORY]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (mode == MODE_EXACT) begin
        board.check(outputs[2*lane] == gained[2*lane] && outputs[2*lane+1] == gained[2*lane+1],
                    $sformatf(
                    "cycle %0d lane %0d: out %0d,%0d, expected %0d,%0d",
                    source,
                    lane,
                    outputs[2*lane],
                    outputs[2*lane+1],
                    gained[2*lane],
                    gained[2*lane+1]
                    ));
      end else begin
        fe_reference::rotate(gained[2*lane], gained[2*lane+1], lane_phase[source%HISTORY][lane],
                             rotated_i, rotated_q);
        rotated_i = fe_reference::clip(rotated_i);
        rotated_q = fe_reference::clip(rotated_q);
        board.check(
            (outputs[2*lane] - rotated_i) <= ROTATION_TOLERANCE &&
            (rotated_i - outputs[2*lane]) <= ROTATION_TOLERANCE &&
            (outputs[2*lane+1] - rotated_q) <= ROTATION_TOLERANCE &&
            (rotated_q - outputs[2*lane+1]) <= ROTATION_TOLERANCE,
            $sformatf(
            "cycle %0d lane %0d: out %0d,%0d, expected %.2f,%.2f",
            source,
            lane,
            outputs[2*lane],
            outputs[2*lane+1],
            rotated_i,
            rotated_q
            ));
      end
    end
  endtask

  // angle of every derotated tone sample against the first one
  task automatic check_flat(int outputs[4]);
    real angle;
    real error;
    for (int lane = 0; lane < 2; lane++) begin
      angle = $atan2(real'(outputs[2*lane+1]), real'(outputs[2*lane]));
      if (!flat_first) begin
        flat_first = 1'b1;
        flat_reference = angle;
      end
      error = angle - flat_reference;
      if (error > 3.141592653589793) error -= 6.283185307179586;
      if (error < -3.141592653589793) error += 6.283185307179586;
      if (error < 0.0) error = -error;
      if (error > flat_worst) flat_worst = error;
    end
  endtask

  // driver: new inputs after every falling edge
  always @(negedge clk) begin
    real angle;
    int  values[4];
    for (int lane = 0; lane < 2; lane++) begin
      if (tone_on) begin
        angle = tone_start + 6.283185307179586 * tone_frequency * real'(sample_index + lane);
        values[2*lane] = $rtoi(tone_amplitude * $cos(angle) + 1000.5) - 1000;
        values[2*lane+1] = $rtoi(tone_amplitude * $sin(angle) + 1000.5) - 1000;
      end else begin
        values[2*lane]   = random_sample(offset_i);
        values[2*lane+1] = random_sample(offset_q);
      end
    end
    sample_index += 2;
    adc_valid <= ($urandom_range(99) < valid_percent);
    adc_i0 <= values[0][7:0];
    adc_q0 <= values[1][7:0];
    adc_i1 <= values[2][7:0];
    adc_q1 <= values[3][7:0];
  end

  function automatic int random_sample(int offset);
    int value;
    if (noise < 0) begin
      // full range with extra weight on the rails
      case ($urandom_range(
          5
      ))
        0: value = -128;
        1: value = 127;
        default: value = random_range(-128, 127);
      endcase
    end else begin
      value = offset + random_range(-noise, noise);
    end
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return value;
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // a control pulse for one cycle, set up after a falling edge
  task automatic nco_clear();
    @(negedge clk);
    acq_nco_clear <= 1'b1;
    @(negedge clk);
    acq_nco_clear <= 1'b0;
  endtask

  task automatic nco_add(bit [27:0] step);
    @(negedge clk);
    acq_nco_add  <= 1'b1;
    acq_nco_step <= step;
    @(negedge clk);
    acq_nco_add  <= 1'b0;
    acq_nco_step <= $urandom;
  endtask

  // gain and saturation with DC removal bypassed and the NCO cleared
  task automatic test_gain();
    int gains[$] = '{8'h40, 8'h00, 8'h10, 8'hFF, 8'h7F, 8'h80, 8'h01, 8'h41};
    repeat (4) gains.push_back($urandom_range(255));
    $display("test: gain and saturation");
    cfg_dc_shift = 4'd0;
    noise = -1;
    valid_percent = 80;
    nco_clear();
    // the gain is taken one cycle after the port, so we skip a few cycles
    // on either side of a change
    foreach (gains[index]) begin
      mode_now = MODE_NONE;
      cycles(4);
      cfg_gain = gains[index];
      cycles(4);
      mode_now = MODE_EXACT;
      cycles(300);
    end
    mode_now = MODE_NONE;
  endtask

  task automatic dc_window(int count, output real mean_i, output real mean_q);
    window_sum_i = 0.0;
    window_sum_q = 0.0;
    window_count = 0;
    window_on = 1'b1;
    cycles(count);
    window_on = 1'b0;
    mean_i = window_sum_i / window_count;
    mean_q = window_sum_q / window_count;
  endtask

  task automatic expect_mean(string what, real mean_i, real mean_q, real target_i, real target_q,
                             real tolerance);
    $display("  %s: mean %.2f, %.2f (expected %.1f, %.1f)", what, mean_i, mean_q, target_i,
             target_q);
    board.check(
        mean_i - target_i < tolerance && target_i - mean_i < tolerance &&
                    mean_q - target_q < tolerance && target_q - mean_q < tolerance,
        $sformatf("%s: DC mean %.2f, %.2f", what, mean_i, mean_q));
  endtask

  // DC removal converges, holds while frozen and restarts after
  task automatic test_dc();
    real mean_i;
    real mean_q;
    real decay;
    $display("test: DC removal");
    mode_now = MODE_NONE;
    nco_clear();
    cfg_gain = 8'h40;
    valid_percent = 90;
    noise = 8;
    offset_i = 20;
    offset_q = -13;
    cfg_dc_shift = 4'd6;
    cycles(64 * 24);
    dc_window(2000, mean_i, mean_q);
    expect_mean("converged", mean_i, mean_q, 0.0, 0.0, 1.2);

    // a step while frozen passes straight through, from an estimate that
    // settled without noise
    noise = 0;
    cycles(64 * 24);
    acq_dc_freeze = 1'b1;
    noise = 8;
    offset_i = 40;
    offset_q = 5;
    cycles(20);
    dc_window(2000, mean_i, mean_q);
    expect_mean("frozen", mean_i, mean_q, 80.0, 72.0, 1.2);
    acq_dc_freeze = 1'b0;
    cycles(64 * 24);
    dc_window(2000, mean_i, mean_q);
    expect_mean("released", mean_i, mean_q, 0.0, 0.0, 1.2);

    // the shortest time constant
    cfg_dc_shift = 4'd1;
    offset_i = -60;
    offset_q = 90;
    cycles(100);
    dc_window(2000, mean_i, mean_q);
    expect_mean("shift 1", mean_i, mean_q, 0.0, 0.0, 1.2);

    // The longest time constant is 32,768 cycles, so we check the decay
    // from a cleared estimate over its first eighth.
    cfg_dc_shift = 4'd0;
    valid_percent = 100;
    noise = 4;
    offset_i = 8;
    offset_q = -8;
    cycles(10);
    cfg_dc_shift = 4'd15;
    cycles(4096);
    dc_window(2000, mean_i, mean_q);
    decay = 32768.0 / 2000.0 * ($exp(-4096.0 / 32768.0) - $exp(-6096.0 / 32768.0));
    expect_mean("shift 15", mean_i, mean_q, 32.0 * decay, -32.0 * decay, 1.2);
    cfg_dc_shift = 4'd0;
  endtask

  // a rotating tone comes out with a fixed phase
  task automatic test_derotation(real frequency, int adds);
    bit [27:0] word;
    bit [27:0] part;
    $display("test: derotation at %.6f cycles per sample", frequency);
    cfg_dc_shift = 4'd0;
    cfg_gain = 8'h40;
    valid_percent = 100;
    tone_on = 1'b1;
    tone_frequency = frequency;
    tone_amplitude = 100.0;
    tone_start = 6.283185307179586 * $urandom_range(999) / 1000.0;
    mode_now = MODE_ROTATED;
    word = 28'($rtoi(frequency * 268435456.0 + (frequency < 0 ? -0.5 : 0.5)));
    nco_clear();
    // the word is built from several signed steps, as acquisition does
    for (int index = 0; index < adds; index++) begin
      part = (index == adds - 1) ? word : 28'($urandom);
      nco_add(part);
      word = word - part;
    end
    cycles(20);
    flat_first = 1'b0;
    flat_worst = 0.0;
    flat_on = 1'b1;
    cycles(3000);
    flat_on = 1'b0;
    $display("  worst phase drift %.4f rad", flat_worst);
    board.check(flat_worst < 0.03, $sformatf("derotated tone drifts by %.4f rad", flat_worst));
    tone_on  = 1'b0;
    mode_now = MODE_NONE;
  endtask

  `include "fe_timebase_test.svh"

  // a reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    $display("test: reset in mid-traffic");
    cfg_dc_shift = 4'd0;
    noise = -1;
    valid_percent = 100;
    nco_clear();
    cycles(10);
    mode_now = MODE_EXACT;
    cycles(50);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(3);
    board.check(fe_valid == 1'b0 && sys_time == 40'd0 && fe_nco_word == 28'd0,
                "outputs not cleared in reset");
    rst_n = 1'b1;
    cycles(200);
  endtask

  initial begin
    real mean_i;
    board = new();
    model = new();
    model.reset();
    mode_now = MODE_NONE;
    valid_percent = 100;
    noise = -1;
    sample_index = 0;
    cycles(5);
    rst_n = 1'b1;
    ram_traffic = 1'b1;
    cycles(20);

    test_gain();
    test_timebase();
    test_derotation(0.0123, 1);
    test_derotation(-0.0071, 3);
    test_derotation(0.00013, 2);
    fork
      test_derotation(0.031, 2);
      begin
        cycles(500);
        test_timebase();
      end
    join
    test_dc();
    test_reset();
    ram_traffic = 1'b0;
    cycles(20);

    for (int bench = 0; bench < RAM_BENCHES; bench++) begin
      board.passed += ram_passed[bench];
      board.failed += ram_failed[bench];
      board.check(ram_reads[bench] > 1000, $sformatf(
                  "RAM bench %0d checked only %0d reads", bench, ram_reads[bench]));
    end
    $display("%0d passed, %0d failed", board.passed, board.failed);
    if (board.failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
