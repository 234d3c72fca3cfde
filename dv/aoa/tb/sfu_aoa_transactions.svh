// Randomized frames, settings and traffic of the angle-of-arrival tests

typedef enum {
  AOA_PATH_LOS,
  AOA_PATH_ECHO,
  AOA_PATH_REFLECTOR
} sfu_aoa_profile_e;

typedef enum {
  AOA_FRAME_CLEAN,
  AOA_FRAME_NO_MARKER,
  AOA_FRAME_SHORT,
  AOA_FRAME_DISABLED,
  AOA_FRAME_SUSPENDED,
  AOA_FRAME_RX_RESET
} sfu_aoa_fault_e;

// One remote frame and the channel it crosses
class sfu_aoa_frame_item;
  int fft_n;
  int window;
  int min_preamble;
  int max_preamble;

  rand int angle_tenths;
  rand int snr_db;
  rand int clock_code;
  rand int preamble;
  rand sfu_aoa_profile_e profile;
  rand int second_angle_tenths;
  rand int second_delay_tenths_ns;
  rand int second_below_db;
  rand int chain_phase_deg;
  rand int chain_gain_tenths_db;
  rand int amplitude;
  rand int distance_cm;
  rand int lead_cycles;
  real start_phys;
  rand sfu_aoa_fault_e fault;
  rand int fault_symbol;

  // filled in post_randomize
  real angle_rad;
  real second_angle_rad;
  real ppm;
  real los_phase;
  real second_phase;
  real chain_phase_rad;
  real chain_gain_db;
  longint remote_offset;

  function new(int fft_n, int window, int min_preamble, int max_preamble);
    this.fft_n = fft_n;
    this.window = window;
    this.min_preamble = min_preamble;
    this.max_preamble = max_preamble;
    start_phys = 0.0;
  endfunction

  // Signed values are drawn with an offset, as in the baseband's items.
  constraint c_angle {
    angle_tenths inside {[0 : 1200]};
    angle_tenths dist {0 := 1, 600 := 1, 1200 := 1, [1 : 599] :/ 3, [601 : 1199] :/ 3};
  }

  constraint c_snr {snr_db inside {[10 : 30]};}

  // clock offset in 0.1 ppm from -20 ppm, the limits and zero weighted up
  constraint c_clock {
    clock_code inside {[0 : 400]};
    clock_code dist {0 := 1, 200 := 1, 400 := 1, [1 : 199] :/ 2, [201 : 399] :/ 2};
  }

  constraint c_preamble {preamble inside {[min_preamble : max_preamble]};}

  // A second path arrives 2 to 5 ns after the line of sight, 40 degrees away from it at most.
  constraint c_paths {
    profile dist {AOA_PATH_LOS := 6, AOA_PATH_ECHO := 2, AOA_PATH_REFLECTOR := 2};
    second_angle_tenths inside {[0 : 800]};
    second_delay_tenths_ns inside {[20 : 50]};
    second_below_db inside {[3 : 6]};
  }

  constraint c_chain {
    chain_phase_deg inside {[0 : 359]};
    chain_gain_tenths_db inside {[0 : 20]};
  }

  constraint c_level {
    amplitude inside {[24 : 64]};
    distance_cm inside {[50 : 2000]};
    lead_cycles inside {[200 : 3000]};
  }

  constraint c_fault {
    fault dist {
      AOA_FRAME_CLEAN := 12,
      AOA_FRAME_NO_MARKER := 1,
      AOA_FRAME_SHORT := 1,
      AOA_FRAME_DISABLED := 1,
      AOA_FRAME_SUSPENDED := 1,
      AOA_FRAME_RX_RESET := 1
    };
    fault_symbol inside {[0 : 1000]};
  }

  function void post_randomize();
    los_phase = $urandom_range(0, 628) / 100.0;
    second_phase = $urandom_range(0, 628) / 100.0;
    remote_offset = {$urandom(), $urandom()} & ((64'd1 << 40) - 1);
    derive();
  endfunction

  // real values of the drawn codes, again after a test sets a code itself
  function void derive();
    angle_rad = (angle_tenths - 600) / 10.0 * 3.14159265358979 / 180.0;
    second_angle_rad = angle_rad + (second_angle_tenths - 400) / 10.0 * 3.14159265358979 / 180.0;
    ppm = (clock_code - 200) / 10.0;
    chain_phase_rad = (chain_phase_deg - 180) * 3.14159265358979 / 180.0;
    chain_gain_db = (chain_gain_tenths_db - 10) / 10.0;
  endfunction

  function void set_angle(real degrees);
    angle_tenths = int'(degrees * 10.0) + 600;
    derive();
  endfunction

  function void set_ppm(real value);
    clock_code = int'(value * 10.0) + 200;
    derive();
  endfunction

  function string sprint();
    return $sformatf(
        "frame %0.1f deg %0d dB %0.1f ppm P=%0d %s (%0.1f deg, %0.1f ns, %0d dB) chain %0d deg %0.1f dB amp %0d %s",
        (angle_tenths - 600) / 10.0,
        snr_db,
        ppm,
        preamble,
        profile.name(),
        (second_angle_tenths - 400) / 10.0,
        second_delay_tenths_ns / 10.0,
        second_below_db,
        chain_phase_deg - 180,
        chain_gain_db,
        amplitude,
        fault.name()
    );
  endfunction
endclass

// Receiver and angle settings the host chooses
class sfu_aoa_config_item;
  int fft_n;

  rand int det_factor;
  rand int det_symbols;
  rand int estimate_symbols;
  rand int marker_fraction;
  rand int min_symbols;
  rand int noise_factor;
  rand int peak_fraction;
  rand int span_half;
  rand bit full_span;
  rand bit [7:0] first_tag;
  rand int dc_shift;
  bit dc_removal;

  function new(int fft_n);
    this.fft_n = fft_n;
  endfunction

  constraint c_receiver {
    det_factor inside {[8'h30 : 8'h60]};
    det_symbols inside {[2 : 4]};
    estimate_symbols inside {[6 : 10]};
    marker_fraction inside {[8'h40 : 8'hC0]};
    min_symbols inside {[1 : 8]};
  }

  // the peak fraction stays above the code's sidelobes
  constraint c_angle {
    noise_factor inside {[8'h30 : 8'h80]};
    peak_fraction inside {[8'h20 : 8'h50]};
  }

  // a narrowed span is still wide enough for +-60 degrees
  constraint c_span {
    full_span dist {1 := 3, 0 := 1};
    span_half inside {[28500 : 32767]};
  }

  // used only where the test turns DC removal on
  constraint c_dc {dc_shift inside {[6 : 8]};}

  function bit [31:0] acq_cfg0();
    return {16'd10082, 4'(estimate_symbols), 4'(det_symbols), 8'(det_factor)};
  endfunction

  function bit [31:0] acq_cfg1();
    return {5'd0, 11'(min_symbols), 8'd0, 8'(marker_fraction)};
  endfunction

  function bit [31:0] angle_cfg();
    return {16'd0, 8'(peak_fraction), 8'(noise_factor)};
  endfunction

  function bit [31:0] span();
    if (full_span) return {16'h7FFF, 16'h8000};
    return {16'(span_half), 16'(-span_half)};
  endfunction

  function string sprint();
    return $sformatf("settings ACQ_CFG0 0x%08h ACQ_CFG1 0x%08h ANGLE_CFG 0x%08h SPAN 0x%08h FE %0d",
                     acq_cfg0(), acq_cfg1(), angle_cfg(), span(), dc_removal ? dc_shift : 0);
  endfunction
endclass

typedef enum {
  AOA_SLOT_FRAME,
  AOA_SLOT_BACK_TO_BACK,
  AOA_SLOT_REGISTER,
  AOA_SLOT_SOFT_RESET,
  AOA_SLOT_CALIBRATION,
  AOA_SLOT_PIN_RESET
} sfu_aoa_slot_e;

// Next piece of random traffic
class sfu_aoa_slot;
  rand sfu_aoa_slot_e kind;
  rand int count;
  rand int delay_cycles;

  constraint c_kind {
    kind dist {
      AOA_SLOT_FRAME := 6,
      AOA_SLOT_BACK_TO_BACK := 2,
      AOA_SLOT_REGISTER := 2,
      AOA_SLOT_SOFT_RESET := 1,
      AOA_SLOT_CALIBRATION := 1,
      AOA_SLOT_PIN_RESET := 1
    };
  }

  constraint c_count {
    count inside {[2 : 4]};
    delay_cycles inside {[0 : 4000]};
  }
endclass
