// DPI-C linkage check of the outside-device models
module sfu_models_tb;
  import sfu_models_pkg::*;

  localparam int FFT_N = 256;
  localparam int CHIPS = FFT_N / 4;
  localparam int PREAMBLE = 4;
  localparam int RX_DELAY = 200;
  localparam int TX_DELAY = 300;
  localparam real DISTANCE_M = 6.0;

  int failures = 0;

  task automatic expect_true(input bit ok, input string what);
    if (ok) begin
      $display("ok   %s", what);
    end else begin
      $display("FAIL %s", what);
      failures++;
    end
  endtask

  // fixed test code: +1, -1, 0 repeated
  function automatic int code_chip(input int k);
    case (k % 3)
      0: return 1;
      1: return -1;
      default: return 0;
    endcase
  endfunction

  function automatic longint signed40(input longint value);
    longint wrapped = value & TIME_MASK;
    return (wrapped >= (64'd1 << 39)) ? wrapped - (64'd1 << 40) : wrapped;
  endfunction

  // strongest sample near the marker arrival
  task automatic check_arrival();
    longint marker_remote;
    longint start;
    real arrival;
    real best_time;
    int best_power;
    int i0;
    int q0;
    int i1;
    int q1;

    marker_remote = sfu_model_remote_time(64'd400000);
    sfu_model_remote_tx(marker_remote, PREAMBLE);
    arrival = sfu_model_arrival_phys();
    start = (longint'(arrival) / UNITS_PER_CYCLE) * UNITS_PER_CYCLE - 4 * UNITS_PER_CYCLE;
    best_power = -1;
    best_time = 0.0;
    for (int c = 0; c < 8; c++) begin
      longint t = start + c * UNITS_PER_CYCLE;
      sfu_model_adc_pair(t, i0, q0, i1, q1);
      if (i0 * i0 + q0 * q0 > best_power) begin
        best_power = i0 * i0 + q0 * q0;
        best_time  = real'(t);
      end
      if (i1 * i1 + q1 * q1 > best_power) begin
        best_power = i1 * i1 + q1 * q1;
        best_time  = real'(t + UNITS_PER_SAMPLE);
      end
    end
    $display("info arrival %0.2f, strongest sample %0.0f", arrival, best_time);
    expect_true(best_time - arrival < 33.0 && arrival - best_time < 33.0,
                "strongest sample within half a sample of the arrival");
  endtask

  // double-sided two-way exchange on exact stamps
  task automatic check_two_way();
    longint poll_dac = 64'd1000000;
    longint rx1_remote;
    longint tx2_remote;
    longint rx3_remote;
    longint final_dac;
    real rx2;
    real ra;
    real da;
    real rb;
    real db;
    real tof;
    real truth;

    rx1_remote = sfu_model_remote_rx(poll_dac);
    tx2_remote = (rx1_remote + 64'd100000000) & TIME_MASK;
    sfu_model_remote_tx(tx2_remote, PREAMBLE);
    rx2 = sfu_model_arrival_phys() - RX_DELAY;
    final_dac = longint'(rx2) + 64'd150000000;
    rx3_remote = sfu_model_remote_rx(final_dac);
    ra = rx2 - real'(poll_dac + longint'(TX_DELAY));
    da = real'(final_dac + longint'(TX_DELAY)) - rx2;
    rb = real'(signed40(rx3_remote - tx2_remote));
    db = real'(signed40(tx2_remote - rx1_remote));
    tof = (ra * rb - da * db) / (ra + rb + da + db);
    truth = sfu_model_flight_units(0.0);
    $display("info DS-TWR %0.3f units, truth %0.3f", tof, truth);
    expect_true(tof - truth < 0.5 && truth - tof < 0.5, "DS-TWR flight within half a unit");
  endtask

  // one correct frame, then one with the marker not negated
  task automatic check_shaper();
    longint first = 64'd128000 + 64 + 9;
    int result;

    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < (PREAMBLE + 1) * CHIPS; k++) begin
        longint position = first + k * UNITS_PER_CHIP;
        int chip = code_chip(k % CHIPS);
        bit neg = (chip < 0);
        if (chip == 0) continue;
        if (k >= PREAMBLE * CHIPS && pass == 0) neg = !neg;
        sfu_shaper_pulse(position - (position % UNITS_PER_CYCLE), 1, int'(neg), 9);
      end
      result = sfu_shaper_check_frame(first, PREAMBLE);
      if (pass == 0) expect_true(result == SHAPER_OK, "shaper accepts a correct frame");
      else expect_true(result == SHAPER_WRONG_SIGN, "shaper rejects a wrong marker sign");
    end
  endtask

  initial begin
    sfu_model_init(1, FFT_N);
    for (int k = 0; k < CHIPS; k++) begin
      sfu_model_set_chip(k, code_chip(k));
    end
    sfu_model_set_link(200.0, DISTANCE_M, 0.0, 20.0, 64'd12345678);
    sfu_model_set_adc(0.0, 0.0, 60.0);
    sfu_model_set_anchor_delays(RX_DELAY, TX_DELAY);

    check_arrival();
    check_two_way();
    check_shaper();

    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL (%0d failures)", failures);
    end
    $finish;
  end

endmodule
