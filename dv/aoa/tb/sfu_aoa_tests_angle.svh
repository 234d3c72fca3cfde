// Angle tests: line of sight, two paths, clock offsets, the marker and a time wrap

class sfu_aoa_test_los extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_los", env);
  endfunction

  // evenly spaced angles from -60 to +60 degrees
  virtual task body();
    int frames;
    int snr;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 9;
    if (!$value$plusargs("SNR_DB=%d", snr)) snr = 20;
    env.setup_anchor();
    for (int i = 0; i < frames; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = snr;
      frame.set_angle(-60.0 + 120.0 * i / ((frames > 1) ? frames - 1 : 1));
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("line of sight %0d: %s", i, frame.sprint()), 1 << AOA_OK, item, 7);
    end
  endtask
endclass

class sfu_aoa_test_two_path extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_two_path", env);
  endfunction

  // The reflection is 6 dB stronger, 2 ns later and 40 degrees away, on either side.
  virtual task body();
    int frames;
    real tap_sum;
    real tap_worst;
    real angle_sum;
    real angle_worst;
    int counted;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 8;
    env.setup_anchor();
    tap_sum = 0.0;
    tap_worst = 0.0;
    angle_sum = 0.0;
    angle_worst = 0.0;
    counted = 0;
    for (int i = 0; i < frames; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_REFLECTOR;
      frame.snr_db = 20;
      frame.second_below_db = 6;
      frame.second_delay_tenths_ns = 20;
      frame.set_angle(-40.0 + 80.0 * i / ((frames > 1) ? frames - 1 : 1));
      frame.second_angle_tenths = (i % 2 == 0) ? 800 : 0;
      frame.derive();
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("two paths %0d: %s", i, frame.sprint()), angle_statuses(), item);
      if (item.entry != null && item.entry.has_angle()) begin
        counted++;
        tap_sum += item.tap_error;
        angle_sum += $abs(item.angle_error_units) * 180.0 / 32768.0;
        if ($abs(item.tap_error) > $abs(tap_worst)) tap_worst = item.tap_error;
        if ($abs(item.angle_error_units) * 180.0 / 32768.0 > angle_worst)
          angle_worst = $abs(item.angle_error_units) * 180.0 / 32768.0;
      end
    end
    if (counted == 0) error("no two-path frame gave an angle");
    else
      $display("two paths: %0d frames, first-path tap error mean %0.2f worst %0.2f samples, angle error mean %0.2f worst %0.2f deg",
               counted, tap_sum / counted, tap_worst, angle_sum / counted, angle_worst);
  endtask
endclass

// Clock offsets over short and long preambles: the slips keep the paths on their taps.
class sfu_aoa_test_ppm extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_ppm", env);
  endfunction

  virtual task body();
    int lengths[2];
    real offsets[3];
    int taps[3];
    int widths[3];
    real first_start;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    lengths = '{64, 1024};
    offsets = '{0.0, 20.0, -20.0};
    first_start = 0.0;
    if ($test$plusargs("SHORT_ONLY")) lengths[1] = 64;
    env.setup_anchor();
    foreach (lengths[l]) begin
      foreach (offsets[o]) begin
        frame = new_frame(lengths[l], lengths[l]);
        frame.profile = AOA_PATH_LOS;
        frame.snr_db = 20;
        frame.set_ppm(offsets[o]);
        frame.set_angle(25.0);

        // one geometry, so the frames differ by their clock offset alone; P of 1,024 loud
        // periods would clip its 38 bits
        frame.distance_cm = 300;
        frame.lead_cycles = 1000;
        frame.amplitude = 32;

        // the first chip at the first frame's phase within the receiver's symbols, as
        // far as that count runs on unbroken
        if (first_start > 0.0) begin
          frame.start_phys = first_start;
          while (frame.start_phys < real'(env.vclk.cycle + 1000) * 128.0)
            frame.start_phys += real'(env.fft_n) * 64.0;
        end
        frame.chain_gain_tenths_db = 10;
        frame.derive();
        env.set_offset(chain_offset(frame));
        receive(frame, $sformatf("%0d symbols at %0.0f ppm: %s", lengths[l], offsets[o],
                                 frame.sprint()), 1 << AOA_OK, item, 7);
        if (first_start == 0.0) first_start = item.start_phys;
        taps[o] = -1;
        widths[o] = -1;
        if (item.entry != null && item.entry.has_angle()) begin
          taps[o] = item.entry.tap();
          widths[o] = profile_width(item.entry);
        end
        $display("%0d symbols at %0.0f ppm: tap %0d, E profile %0d taps wide, d %0d, s_e %0d",
                 lengths[l], offsets[o], taps[o], widths[o],
                 (item.entry == null) ? 0 : item.entry.drift(),
                 (item.entry == null) ? 0 : item.entry.slip_start());
      end
      for (int o = 1; o < 3; o++) begin
        if (taps[o] < 0 || taps[0] < 0) continue;
        if (taps[o] - taps[0] > 1 || taps[0] - taps[o] > 1)
          error($sformatf("%0d symbols: tap %0d at %0.0f ppm, %0d at 0 ppm", lengths[l], taps[o],
                          offsets[o], taps[0]));
        if (widths[o] > widths[0] + 1)
          error($sformatf("%0d symbols: E profile %0d taps wide at %0.0f ppm, %0d at 0 ppm",
                          lengths[l], widths[o], offsets[o], widths[0]));
      end
    end
  endtask

  // Width of E = E_A + E_B over the window: taps at or above half the peak, in the sums of
  // the frame the model computed last, which is this entry's.
  function int profile_width(sfu_aoa_entry entry);
    longint energy[];
    longint peak;
    int width;
    energy = new[env.window];
    peak = 0;
    for (int k = 0; k < env.window; k++) begin
      energy[k] = sfu_aoa_ref_sum(AOA_REF_SUM_E_A, k) + sfu_aoa_ref_sum(AOA_REF_SUM_E_B, k);
      if (energy[k] > peak) peak = energy[k];
    end
    width = 0;
    for (int k = 0; k < env.window; k++) if (2 * energy[k] >= peak) width++;
    return width;
  endfunction
endclass

// Marker detection at the largest allowed marker fraction
class sfu_aoa_test_marker extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_marker", env);
  endfunction

  virtual task body();
    real offsets[3];
    int snr;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    offsets = '{20.0, -20.0, 0.0};
    if (!$value$plusargs("SNR_DB=%d", snr)) snr = 15;
    env.setup_anchor();
    env.set_acq('h40, 3, 8, 'hC0, 1);
    foreach (offsets[o]) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = snr;
      frame.set_ppm(offsets[o]);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("marker fraction 0xC0 at %0.0f ppm: %s", offsets[o],
                               frame.sprint()), 1 << AOA_OK, item);
    end
  endtask
endclass

// The system time wraps inside the preamble, and in another frame inside the marker period
class sfu_aoa_test_time_wrap extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_time_wrap", env);
  endfunction

  virtual task body();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    longint ahead;
    env.setup_anchor();
    for (int i = 0; i < 2; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 20;
      frame.lead_cycles = 1000;

      // cycles from the load to the wrap: mid-preamble, then just before the marker
      ahead = (i == 0) ? 1000 + frame.preamble * env.fft_n / 4 :
          1000 + frame.preamble * env.fft_n / 2 - 300;
      env.time_load(TIME_MOD - ahead * 128 - 300);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("time wrap %0d: %s", i, frame.sprint()), 1 << AOA_OK, item);
      if (item.entry != null && !item.entry.is_error()) begin
        if (item.entry.base_time() < TIME_MOD / 2)
          error($sformatf("time wrap %0d: base time 0x%010h is already past the wrap", i,
                          item.entry.base_time()));
        if (item.entry.path_time() > TIME_MOD / 2)
          error($sformatf("time wrap %0d: path time 0x%010h is before the wrap", i,
                          item.entry.path_time()));
      end
    end
  endtask
endclass

// Latency of every frame at the clock-offset limits and at zero
class sfu_aoa_test_latency extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_latency", env);
  endfunction

  virtual task body();
    real offsets[3];
    int lowest;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    offsets = '{0.0, 20.0, -20.0};
    lowest = 1 << 30;
    env.setup_anchor();
    for (int i = 0; i < 6; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.set_ppm(offsets[i%3]);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("latency %0d: %s", i, frame.sprint()), 1 << AOA_OK, item);
      if (item.latency < 0) error($sformatf("latency %0d: no push seen on irq", i));
      else if (item.latency < lowest) lowest = item.latency;
    end
    $display("latency: %0d to %0d cycles over 6 frames", lowest, env.scoreboard.max_latency);
  endtask
endclass
