// Unit testbench of the accumulator read grid and its slip prediction
`timescale 1ns / 1ps

module tb_acq_grid;

  parameter int FFT_N = 256;
  parameter int ACC_WIDTH = 20;

  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"

  localparam int SYMBOL_CYCLES = FFT_N / 2;
  localparam int DELAY = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic acq_grid_restart = 1'b0;
  logic acq_grid_b0 = 1'b0;
  logic acq_grid_stop = 1'b0;
  logic [ACQ_DLY_CW-1:0] acq_grid_delay = DELAY;
  logic [ACQ_STEP_W-1:0] acq_grid_step = '0;
  logic [SYM_COUNT_W-1:0] acq_grid_acc_target = '0;
  logic [DRIFT_RATIO_W-1:0] cfg_drift_ratio = '0;
  wire acq_grid_drop;
  wire acq_grid_repeat;
  wire acq_grid_acc_en;
  wire acq_grid_acc_first;
  wire [ACQ_CYC_W-1:0] acq_grid_acc_pos;
  wire acq_grid_end;
  wire [SYM_COUNT_W-1:0] acq_grid_jm;
  wire [SYM_COUNT_W-1:0] acq_grid_kused;
  wire signed [SLIP_SUM_W-1:0] acq_grid_slip_sum;

  sfu_acq_grid #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .acq_grid_restart(acq_grid_restart),
      .acq_grid_b0(acq_grid_b0),
      .acq_grid_stop(acq_grid_stop),
      .acq_grid_delay(acq_grid_delay),
      .acq_grid_step(acq_grid_step),
      .acq_grid_acc_target(acq_grid_acc_target),
      .cfg_drift_ratio(cfg_drift_ratio),
      .acq_grid_drop(acq_grid_drop),
      .acq_grid_repeat(acq_grid_repeat),
      .acq_grid_acc_en(acq_grid_acc_en),
      .acq_grid_acc_first(acq_grid_acc_first),
      .acq_grid_acc_pos(acq_grid_acc_pos),
      .acq_grid_end(acq_grid_end),
      .acq_grid_jm(acq_grid_jm),
      .acq_grid_kused(acq_grid_kused),
      .acq_grid_slip_sum(acq_grid_slip_sum)
  );

  int errors = 0;
  longint cycle = 0;
  int drops;
  int repeats;

  always @(posedge clk) begin
    cycle++;
    if (acq_grid_drop) drops++;
    if (acq_grid_repeat) repeats++;
  end

  // cycle watchdog
  initial begin
    wait (cycle >= 2_000_000);
    $error("watchdog: no end after %0d cycles", cycle);
    $display("FAIL tb_acq_grid FFT_N=%0d", FFT_N);
    $finish;
  end

  // S(j) from the slip rule: e -= d, a slip when |e| passes 2^23
  function automatic void model_slips(int step, int ratio, int count, ref int slips[]);
    longint drift;
    longint residual;
    drift = (longint'(step) * longint'(ratio)) >>> ACQ_DRIFT_SHIFT;
    residual = 0;
    slips = new[count + 1];
    slips[0] = 0;
    for (int j = 1; j <= count; j++) begin
      residual -= drift;
      slips[j] = slips[j-1];
      if (residual > (longint'(1) << 23)) begin
        slips[j]++;
        residual -= longint'(1) << 24;
      end else if (residual < -(longint'(1) << 23)) begin
        slips[j]--;
        residual += longint'(1) << 24;
      end
    end
  endfunction

  task automatic run_grid(string name, int step, int ratio, int symbols, int target);
    int slips[];
    int sum;
    int want_kused;
    int guard;
    acq_grid_step <= step[ACQ_STEP_W-1:0];
    cfg_drift_ratio <= ratio[DRIFT_RATIO_W-1:0];
    acq_grid_acc_target <= target[SYM_COUNT_W-1:0];
    @(posedge clk);
    acq_grid_restart <= 1'b1;
    @(posedge clk);
    acq_grid_restart <= 1'b0;
    repeat (4) @(posedge clk);
    drops   = 0;
    repeats = 0;
    acq_grid_b0 <= 1'b1;
    @(posedge clk);
    acq_grid_b0 <= 1'b0;
    repeat (DELAY + symbols * SYMBOL_CYCLES) @(posedge clk);
    acq_grid_stop <= 1'b1;
    @(posedge clk);
    acq_grid_stop <= 1'b0;
    guard = 0;
    while (!acq_grid_end && guard < 2 * SYMBOL_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (!acq_grid_end) begin
      $error("%s: no grid_end", name);
      errors++;
      return;
    end
    model_slips(step, ratio, acq_grid_jm, slips);
    want_kused = (acq_grid_jm < target) ? acq_grid_jm : target;
    sum = 0;
    for (int j = 0; j < want_kused; j++) sum += slips[j];
    $display("%s: step %0d ratio %0d jm %0d used %0d slip sum %0d drops %0d repeats %0d", name,
             step, ratio, acq_grid_jm, acq_grid_kused, acq_grid_slip_sum, drops, repeats);
    if (acq_grid_kused != want_kused) begin
      $error("%s: used %0d, expected %0d", name, acq_grid_kused, want_kused);
      errors++;
    end
    if (acq_grid_slip_sum != sum) begin
      $error("%s: slip sum %0d, expected %0d", name, acq_grid_slip_sum, sum);
      errors++;
    end
    if (slips[acq_grid_jm] > 0 && drops != slips[acq_grid_jm]) begin
      $error("%s: %0d drops, expected %0d", name, drops, slips[acq_grid_jm]);
      errors++;
    end
    if (slips[acq_grid_jm] < 0 && repeats != -slips[acq_grid_jm]) begin
      $error("%s: %0d repeats, expected %0d", name, repeats, -slips[acq_grid_jm]);
      errors++;
    end
    repeat (SYMBOL_CYCLES) @(posedge clk);
  endtask

  initial begin
    int tie_step;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // a drift of exactly 2^17 puts the residual on +-2^23 at symbol 64,
    // which slips only one symbol later
    tie_step = 1 << (ACQ_DRIFT_SHIFT + 2);
    run_grid("tie_positive", -tie_step, 32768, 80, 100);
    run_grid("tie_negative", tie_step, 32768, 80, 100);
    run_grid("tie_short_target", -tie_step, 32768, 140, 70);
    run_grid("no_drift", 0, 10082, 20, 30);
    for (int n = 0; n < 8; n++) begin
      run_grid($sformatf("random_%0d", n), $urandom_range(0, 1 << 17) - (1 << 16), $urandom_range(
               1, 65535), $urandom_range(10, 90), $urandom_range(1, 100));
    end

    if (errors == 0) $display("PASS tb_acq_grid FFT_N=%0d", FFT_N);
    else $display("FAIL tb_acq_grid FFT_N=%0d with %0d errors", FFT_N, errors);
    $finish;
  end

endmodule
