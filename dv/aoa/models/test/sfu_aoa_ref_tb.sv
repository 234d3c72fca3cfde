// DPI-C linkage check of the angle-of-arrival reference model
module sfu_aoa_ref_tb;
  import sfu_models_pkg::*;
  import sfu_aoa_ref_pkg::*;

  localparam int FFT_N = 256;
  localparam int WINDOW = 16;
  localparam int PREAMBLE = 16;
  localparam real ANGLE = 0.5;
  localparam real CHAIN = -1.0;
  localparam real PPM = 20.0;
  localparam longint OFFSET = (64'd1 << 40) - 64'd300000;

  int failures = 0;

  task automatic expect_true(input bit ok, input string what);
    if (ok) begin
      $display("ok   %s", what);
    end else begin
      $display("FAIL %s", what);
      failures++;
    end
  endtask

  // Pseudo-random code, and a carrier offset that turns the samples from
  // chip to chip. Without noise, a code of period three or a still carrier
  // repeats the ADC's rounding error in every chip and moves the phase by
  // about 100 LSB.
  int code[FFT_N / 4];

  task automatic make_code();
    longint unsigned state = 64'd5;
    for (int k = 0; k < FFT_N / 4; k++) begin
      state = state * 64'd6364136223846793005 + 64'd1442695040888963407;
      code[k] = int'((state >> 33) % 3) - 1;
    end
  endtask

  // a noiseless frame driven through both antennas, the window placed from the truth
  task automatic check_frame();
    longint cycles;
    longint first_sample;
    longint base_time;
    int words[10];
    int codes[8];
    int result;
    int want;
    int phase_error;
    int drift;
    real tap;

    sfu_model_remote_tx(sfu_model_remote_time(64'd3000000), PREAMBLE);
    cycles = longint'(sfu_model_marker_end_phys() / 128.0) + 1000;
    for (longint c = 0; c < cycles; c++) begin
      sfu_aoa_ref_drive(c * UNITS_PER_CYCLE, (OFFSET + c * UNITS_PER_CYCLE) & TIME_MASK, 1,
                        codes[0], codes[1], codes[2], codes[3], codes[4], codes[5], codes[6],
                        codes[7]);
    end

    first_sample = longint'(sfu_model_frame_start_phys() / 64.0 + 0.5) - 3 * WINDOW / 4 + 2 * FFT_N;
    base_time = (OFFSET + first_sample * UNITS_PER_SAMPLE) & TIME_MASK;
    drift = int'(sfu_aoa_ref_ideal_drift(PPM));
    result = sfu_aoa_ref_frame(base_time, PREAMBLE - 1, drift, 2);
    expect_true(result == AOA_REF_DONE, "frame computed");

    tap = sfu_aoa_ref_expected_tap(sfu_model_arrival_phys() + real'(OFFSET), base_time,
                                   PREAMBLE - 1, drift, 2);
    expect_true(sfu_aoa_ref_field(AOA_REF_F_TAP) >= longint'(tap - 1.0) &&
                sfu_aoa_ref_field(AOA_REF_F_TAP) <= longint'(tap + 1.0), "tap near the truth");

    want = sfu_aoa_ref_phase_units(sfu_model_path_phase_b(0, 0.0) + CHAIN);
    phase_error = ((int'(sfu_aoa_ref_field(AOA_REF_F_RAW_PHASE)) - want + 32768) & 16'hFFFF) - 32768;
    $display("info raw phase %0d, ideal %0d", sfu_aoa_ref_field(AOA_REF_F_RAW_PHASE), want);
    expect_true(phase_error >= -40 && phase_error <= 40, "raw phase near pi*sin(angle) + chain");

    for (int w = 0; w < 10; w++) begin
      words[w] = sfu_aoa_ref_word(w);
    end
    expect_true(sfu_aoa_ref_check_entry(words[0], words[1], words[2], words[3], words[4],
                                        words[5], words[6], words[7], words[8], words[9]) == 0,
                "own entry passes");
    expect_true(sfu_aoa_ref_check_entry(words[0], words[1] + 1, words[2], words[3], words[4],
                                        words[5], words[6], words[7], words[8], words[9]) ==
                1 + AOA_REF_F_ANGLE, "angle off by one caught");
  endtask

  initial begin
    sfu_model_init(3, FFT_N);
    sfu_aoa_ref_init(FFT_N, WINDOW);
    sfu_aoa_ref_set_dc_shift(0);
    sfu_aoa_ref_load_ideal_table();
    make_code();
    for (int k = 0; k < FFT_N / 4; k++) begin
      sfu_model_set_chip(k, code[k]);
      sfu_aoa_ref_set_chip(k, code[k]);
    end
    sfu_model_set_link(200.0, 4.0, 0.0, PPM, 64'd0);
    sfu_model_set_adc(0.0, 0.0, 50.0);
    sfu_model_set_path_angle(0, ANGLE, 0.0);
    sfu_model_set_antenna_b(CHAIN, 0.0, 0.0, 0.0);

    expect_true(sfu_aoa_ref_cordic(0, 16384) == 16383, "CORDIC through DPI");
    expect_true(sfu_aoa_ref_ideal_table(48) == 5461, "ideal table through DPI");
    expect_true(sfu_aoa_ref_slip(3000000, 2, 5) == -1, "slip through DPI");

    check_frame();

    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL (%0d failures)", failures);
    end
    $finish;
  end

endmodule
