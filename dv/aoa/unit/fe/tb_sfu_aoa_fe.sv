// Angle-of-arrival front end unit test
`timescale 1ns / 1ps

// Counts checks and reports the first failures.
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

// DC removal of one antenna, from the front end's description. The time
// constant is registered before use, a pair is corrected with the estimate
// of its own cycle, and the estimate of cycle c has learned the valid pairs up
// to cycle c - 3, so the update at the end of cycle c takes the pair of cycle
// c - 2 unless the freeze is high in cycle c.
class dc_reference;
  localparam int DC_FRAC = 20;
  localparam int ROUND_SHIFT = 18;
  localparam longint ESTIMATE_MAX = (64'sd1 <<< 27) - 1;
  localparam longint ESTIMATE_MIN = -(64'sd1 <<< 27);

  // estimates of I and Q in Q8.20, and the time constant in use
  longint estimate[2];
  int shift_used;

  // pairs of the last two cycles, newest first: valid, then i0, q0, i1, q1
  bit valid_history[2];
  int pair_history[2][4];

  // offset in Q8.2 subtracted from the pair of this cycle
  int offset_now[2];

  bit range_error;

  function void reset();
    estimate = '{0, 0};
    shift_used = 0;
    valid_history = '{0, 0};
    pair_history = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
    offset_now = '{0, 0};
  endfunction

  // E - (E >>> k) + (M >>> k), with M the pair's mean in Q8.20
  static function longint step(longint value, int first, int second, int shift);
    longint mean;
    mean = longint'(first + second) <<< (DC_FRAC - 1);
    return value - (value >>> shift) + (mean >>> shift);
  endfunction

  // Q8.20 rounded half up to Q8.2
  static function int round(longint value);
    return int'((value + (64'sd1 <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
  endfunction

  // One cycle: the offset that the pair of this cycle gets, then the
  // registers of the next cycle.
  function void advance(bit valid, int pair[4], int shift, bit freeze, output int offset[2]);
    for (int part = 0; part < 2; part++) begin
      offset[part] = (shift_used == 0) ? 0 : round(estimate[part]);
      if (shift_used == 0) begin
        estimate[part] = 0;
      end else if (valid_history[1] && !freeze) begin
        estimate[part] =
            step(estimate[part], pair_history[1][part], pair_history[1][part+2], shift_used);
        if (estimate[part] > ESTIMATE_MAX || estimate[part] < ESTIMATE_MIN) range_error = 1'b1;
      end
    end
    shift_used = shift;
    valid_history[1] = valid_history[0];
    pair_history[1] = pair_history[0];
    valid_history[0] = valid;
    pair_history[0] = pair;
  endfunction

  static function int saturate(int value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return value;
  endfunction
endclass

module tb_aoa_fe;

  localparam int LATENCY = 3;
  localparam int HISTORY = 1 << 12;
  localparam int ANTENNAS = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg adc_a_valid = 1'b0;
  reg [7:0] adc_a_i0 = 8'd0;
  reg [7:0] adc_a_q0 = 8'd0;
  reg [7:0] adc_a_i1 = 8'd0;
  reg [7:0] adc_a_q1 = 8'd0;
  reg adc_b_valid = 1'b0;
  reg [7:0] adc_b_i0 = 8'd0;
  reg [7:0] adc_b_q0 = 8'd0;
  reg [7:0] adc_b_i1 = 8'd0;
  reg [7:0] adc_b_q1 = 8'd0;
  reg [3:0] cfg_dc_shift = 4'd0;
  reg aoa_acq_dc_freeze = 1'b0;
  reg host_tb_load = 1'b0;
  reg [32:0] host_tb_load_value = 33'd0;
  wire [9:0] aoa_fe_a_i0;
  wire [9:0] aoa_fe_a_q0;
  wire [9:0] aoa_fe_a_i1;
  wire [9:0] aoa_fe_a_q1;
  wire [9:0] aoa_fe_b_i0;
  wire [9:0] aoa_fe_b_q0;
  wire [9:0] aoa_fe_b_i1;
  wire [9:0] aoa_fe_b_q1;
  wire [39:0] aoa_fe_time;
  wire [39:0] sys_time;

  scoreboard board;
  dc_reference model[ANTENNAS];

  // per-cycle history since the last reset
  int cycle;
  bit [39:0] time_seen[HISTORY];
  int expected_out[HISTORY][ANTENNAS][4];
  bit valid_seen[HISTORY][ANTENNAS];
  bit [39:0] time_expected;

  // stimulus settings read by the driver, per antenna and component
  int valid_percent[ANTENNAS];
  bit valid_tied;
  int offset[ANTENNAS][2];
  int noise[ANTENNAS];

  // what the run reached
  int clipped_high[ANTENNAS];
  int clipped_low[ANTENNAS];
  int frozen_pairs;
  int loads;

  // output means over a window, in ADC steps
  bit window_on;
  real window_sum[ANTENNAS][2];
  int window_count[ANTENNAS];

  always #1 clk = ~clk;

  sfu_aoa_fe u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_a_valid(adc_a_valid),
      .adc_a_i0(adc_a_i0),
      .adc_a_q0(adc_a_q0),
      .adc_a_i1(adc_a_i1),
      .adc_a_q1(adc_a_q1),
      .adc_b_valid(adc_b_valid),
      .adc_b_i0(adc_b_i0),
      .adc_b_q0(adc_b_q0),
      .adc_b_i1(adc_b_i1),
      .adc_b_q1(adc_b_q1),
      .cfg_dc_shift(cfg_dc_shift),
      .aoa_acq_dc_freeze(aoa_acq_dc_freeze),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .aoa_fe_a_i0(aoa_fe_a_i0),
      .aoa_fe_a_q0(aoa_fe_a_q0),
      .aoa_fe_a_i1(aoa_fe_a_i1),
      .aoa_fe_a_q1(aoa_fe_a_q1),
      .aoa_fe_b_i0(aoa_fe_b_i0),
      .aoa_fe_b_q0(aoa_fe_b_q0),
      .aoa_fe_b_i1(aoa_fe_b_i1),
      .aoa_fe_b_q1(aoa_fe_b_q1),
      .aoa_fe_time(aoa_fe_time),
      .sys_time(sys_time)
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
    int pairs[ANTENNAS][4];
    bit valids[ANTENNAS];
    int outputs[ANTENNAS][4];
    int offsets[2];
    int slot;
    if (!rst_n) begin
      cycle = 0;
      foreach (model[antenna]) model[antenna].reset();
    end else begin
      slot = cycle % HISTORY;
      valids = '{adc_a_valid, adc_b_valid};
      pairs[0] = '{signed8(adc_a_i0), signed8(adc_a_q0), signed8(adc_a_i1), signed8(adc_a_q1)};
      pairs[1] = '{signed8(adc_b_i0), signed8(adc_b_q0), signed8(adc_b_i1), signed8(adc_b_q1)};
      outputs[0] = '{
          signed10(aoa_fe_a_i0),
          signed10(aoa_fe_a_q0),
          signed10(aoa_fe_a_i1),
          signed10(aoa_fe_a_q1)
      };
      outputs[1] = '{
          signed10(aoa_fe_b_i0),
          signed10(aoa_fe_b_q0),
          signed10(aoa_fe_b_i1),
          signed10(aoa_fe_b_q1)
      };

      // expected outputs of this cycle's pairs, due LATENCY cycles on
      for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
        if (!valids[antenna]) pairs[antenna] = '{0, 0, 0, 0};
        model[antenna].advance(valids[antenna], pairs[antenna], cfg_dc_shift, aoa_acq_dc_freeze,
                               offsets);
        for (int part = 0; part < 4; part++) begin
          expected_out[slot][antenna][part] = valids[antenna] ?
              dc_reference::saturate(4 * pairs[antenna][part] - offsets[part%2]) : 0;
        end
      end
      valid_seen[slot] = valids;
      if (aoa_acq_dc_freeze && adc_a_valid) frozen_pairs++;
      time_seen[slot] = sys_time;

      // timebase
      if (cycle == 0) board.check(sys_time == 40'd0, "sys_time not zero after reset");
      else
        board.check(sys_time == time_expected, $sformatf(
                    "cycle %0d: sys_time %h, expected %h", cycle, sys_time, time_expected));
      time_expected = host_tb_load ? {host_tb_load_value, 7'd0} : sys_time + 40'd128;
      if (host_tb_load) loads++;

      // outputs against the pairs that entered LATENCY cycles ago, and zeros
      // before the first pair after reset
      for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
        for (int part = 0; part < 4; part++) begin
          int expected;
          expected = (cycle >= LATENCY) ? expected_out[(cycle-LATENCY)%HISTORY][antenna][part] : 0;
          board.check(outputs[antenna][part] == expected, $sformatf(
                      "cycle %0d antenna %0d component %0d: out %0d, expected %0d",
                      cycle,
                      antenna,
                      part,
                      outputs[antenna][part],
                      expected
                      ));
          if (outputs[antenna][part] == 511) clipped_high[antenna]++;
          if (outputs[antenna][part] == -512) clipped_low[antenna]++;
        end
        if (window_on && cycle >= LATENCY && valid_seen[(cycle-LATENCY)%HISTORY][antenna]) begin
          window_sum[antenna][0] += (outputs[antenna][0] + outputs[antenna][2]) / 4.0;
          window_sum[antenna][1] += (outputs[antenna][1] + outputs[antenna][3]) / 4.0;
          window_count[antenna] += 2;
        end
      end
      if (cycle >= LATENCY)
        board.check(aoa_fe_time == time_seen[(cycle-LATENCY)%HISTORY], $sformatf(
                    "cycle %0d: aoa_fe_time %h, expected %h",
                    cycle,
                    aoa_fe_time,
                    time_seen[(cycle-LATENCY)%HISTORY]
                    ));
      cycle++;
    end
  end

  // driver: new inputs after every falling edge
  always @(negedge clk) begin
    int values[ANTENNAS] [4];
    bit valids[ANTENNAS];
    for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
      for (int part = 0; part < 4; part++) begin
        values[antenna][part] = random_sample(offset[antenna][part%2], noise[antenna]);
      end
      valids[antenna] = ($urandom_range(99) < valid_percent[antenna]);
    end
    if (valid_tied) valids[1] = valids[0];
    adc_a_valid <= valids[0];
    adc_a_i0 <= values[0][0][7:0];
    adc_a_q0 <= values[0][1][7:0];
    adc_a_i1 <= values[0][2][7:0];
    adc_a_q1 <= values[0][3][7:0];
    adc_b_valid <= valids[1];
    adc_b_i0 <= values[1][0][7:0];
    adc_b_q0 <= values[1][1][7:0];
    adc_b_i1 <= values[1][2][7:0];
    adc_b_q1 <= values[1][3][7:0];
  end

  // a noise below zero asks for the full range with weight on the rails
  function automatic int random_sample(int center, int spread);
    int value;
    if (spread < 0) begin
      case ($urandom_range(
          5
      ))
        0: value = -128;
        1: value = 127;
        default: value = random_range(-128, 127);
      endcase
    end else begin
      value = center + random_range(-spread, spread);
    end
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return value;
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_offsets(int a_i, int a_q, int b_i, int b_q, int spread);
    offset = '{'{a_i, a_q}, '{b_i, b_q}};
    noise  = '{spread, spread};
  endtask

  // output means of both antennas over a window, against zero
  task automatic expect_removed(string what, int count, real tolerance);
    real mean;
    window_sum = '{'{0.0, 0.0}, '{0.0, 0.0}};
    window_count = '{0, 0};
    window_on = 1'b1;
    cycles(count);
    window_on = 1'b0;
    for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
      for (int part = 0; part < 2; part++) begin
        mean = window_sum[antenna][part] / window_count[antenna];
        $display("  %s: antenna %0d %s mean %.2f", what, antenna, part ? "Q" : "I", mean);
        board.check(mean < tolerance && mean > -tolerance, $sformatf(
                    "%s: antenna %0d residual DC %.2f", what, antenna, mean));
      end
    end
  endtask

  // full-scale pairs with DC removal bypassed, independent valids
  task automatic test_bypass();
    $display("test: bypass");
    cfg_dc_shift = 4'd0;
    valid_tied = 1'b0;
    valid_percent = '{80, 60};
    set_offsets(0, 0, 0, 0, -1);
    cycles(2000);
  endtask

  // convergence on offsets of both signs, and shift changes in flight
  task automatic test_convergence();
    int shifts[$] = '{3, 12, 1, 9, 15, 2};
    $display("test: DC convergence");
    valid_tied = 1'b1;
    valid_percent = '{90, 90};
    set_offsets(20, -13, -30, 45, 8);
    cfg_dc_shift = 4'd6;
    cycles(64 * 24);
    expect_removed("shift 6", 2000, 0.5);
    foreach (shifts[index]) begin
      cfg_dc_shift = shifts[index];
      cycles(random_range(1, 300));
    end
    cfg_dc_shift = 4'd4;
    cycles(16 * 24);
    expect_removed("shift 4 after changes", 2000, 0.5);
  endtask

  // A step while frozen passes through, and a large offset taken off
  // full-scale samples drives the outputs to both rails.
  task automatic test_freeze();
    $display("test: freeze and saturation");
    valid_tied = 1'b1;
    valid_percent = '{100, 100};
    cfg_dc_shift = 4'd3;
    set_offsets(-100, 100, 100, -100, 2);
    cycles(400);
    aoa_acq_dc_freeze = 1'b1;
    set_offsets(0, 0, 0, 0, -1);
    cycles(1500);
    aoa_acq_dc_freeze = 1'b0;
    cycles(200);

    // a freeze that toggles every few cycles
    valid_percent = '{70, 85};
    valid_tied = 1'b0;
    set_offsets(40, -60, 10, 25, 20);
    repeat (300) begin
      aoa_acq_dc_freeze = $urandom_range(1);
      cycles(random_range(1, 6));
    end
    aoa_acq_dc_freeze = 1'b0;
  endtask

  `include "fe_timebase_test.svh"

  // a reset with a settled estimate, then traffic from the first cycle
  task automatic test_reset();
    $display("test: reset in mid-traffic");
    valid_tied = 1'b1;
    valid_percent = '{100, 100};
    set_offsets(50, -50, -20, 30, 4);
    cfg_dc_shift = 4'd2;
    cycles(200);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(3);
    board.check(sys_time == 40'd0 && aoa_fe_a_i0 == 10'd0 && aoa_fe_b_q1 == 10'd0,
                "outputs not cleared in reset");
    rst_n = 1'b1;
    cycles(500);
  endtask

  // everything at random
  task automatic test_random(int steps);
    $display("test: random");
    repeat (steps) begin
      case ($urandom_range(
          5
      ))
        0: cfg_dc_shift = $urandom_range(15);
        1: aoa_acq_dc_freeze = !aoa_acq_dc_freeze;
        2: valid_percent = '{random_range(0, 100), random_range(0, 100)};
        3: valid_tied = $urandom_range(1);
        4: begin
          if ($urandom_range(3) == 0) set_offsets(0, 0, 0, 0, -1);
          else
            set_offsets(random_range(-100, 100), random_range(-100, 100), random_range(-100, 100),
                        random_range(-100, 100), random_range(0, 30));
        end
        default: time_load({$urandom, $urandom});
      endcase
      cycles(random_range(1, 200));
    end
    aoa_acq_dc_freeze = 1'b0;
  endtask

  initial begin
    board = new();
    foreach (model[antenna]) begin
      model[antenna] = new();
      model[antenna].reset();
    end
    valid_percent = '{100, 100};
    valid_tied = 1'b1;
    set_offsets(0, 0, 0, 0, -1);
    cycles(5);
    rst_n = 1'b1;
    cycles(20);

    test_bypass();
    test_convergence();
    test_freeze();
    fork
      test_timebase();
      test_bypass();
    join
    test_reset();
    test_random(400);
    cycles(10);

    for (int antenna = 0; antenna < ANTENNAS; antenna++) begin
      $display("antenna %0d: %0d outputs at 511, %0d at -512", antenna, clipped_high[antenna],
               clipped_low[antenna]);
      board.check(clipped_high[antenna] > 0 && clipped_low[antenna] > 0, $sformatf(
                  "antenna %0d never reached both rails", antenna));
      board.check(!model[antenna].range_error, $sformatf(
                  "antenna %0d: reference estimate left the Q8.20 range", antenna));
    end
    board.check(frozen_pairs > 1000, $sformatf("only %0d frozen pairs", frozen_pairs));
    board.check(loads > 20, $sformatf("only %0d time loads", loads));
    $display("%0d passed, %0d failed", board.passed, board.failed);
    if (board.failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
