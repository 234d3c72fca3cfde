// Back-to-back frames and constrained-random traffic

class sfu_aoa_test_back_to_back extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_back_to_back", env);
  endfunction

  // Each frame starts when the one before ends. The search starts again only after the
  // result is pushed, up to 600 cycles later, so a frame can lose its first few symbols.
  virtual task body();
    int frames;
    int gap;
    longint marker_remote;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect items[$];
    sfu_aoa_entry entries[$];
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 6;
    if (!$value$plusargs("GAP=%d", gap)) gap = 0;
    env.setup_anchor();
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    env.set_rx_enable(1);
    marker_remote = sfu_model_remote_time(longint'((env.vclk.cycle + 500) * 128 +
                                                   frame.preamble * env.fft_n * 64));
    for (int i = 0; i < frames; i++) begin
      if (i > 0) begin
        frame.preamble = $urandom_range(frame.min_preamble, frame.max_preamble);
        frame.angle_tenths = $urandom_range(0, 1200);
        frame.derive();
        sfu_model_set_path_angle(0, frame.angle_rad, 0.0);
        marker_remote = wrap40(marker_remote + (frame.preamble + 1) * env.fft_n * 64 + gap * 128);
      end
      items.push_back(env.schedule_marker(frame, marker_remote, $sformatf(
                      "back-to-back frame %0d: %s", i, frame.sprint()), 1 << AOA_OK));
      if (i > 0) items[i].lost_symbols = 1200 / env.fft_n + 1;

      // the channel holds up to eight frames, so the bench keeps a few ahead
      while (items.size() > 4 && env.vclk.cycle * 128.0 < items[items.size()-4].marker_end_phys)
        env.wait_cycles(256);
    end
    env.wait_frame_end(items[frames-1], 800);
    env.reader.collect(frames, 2000, entries);
  endtask
endclass

class sfu_aoa_test_random extends sfu_aoa_test_base;
  sfu_aoa_config_item settings;
  int dc_offset;

  function new(sfu_aoa_env env);
    super.new("aoa_random", env);
  endfunction

  virtual task body();
    int items;
    sfu_aoa_slot slot;
    if (!$value$plusargs("ITEMS=%d", items)) items = 30;
    settings = new(env.fft_n);
    expect_randomized(settings.randomize(), "settings");
    settings.dc_removal = $test$plusargs("DC_REMOVAL");
    dc_offset = settings.dc_removal ? $urandom_range(0, 6) - 3 : 0;
    $display("%s", settings.sprint());
    setup();
    slot = new();
    for (int i = 0; i < items; i++) begin
      expect_randomized(slot.randomize(), "slot");
      $display("[%0t] item %0d: %s", $time, i, slot.kind.name());
      case (slot.kind)
        AOA_SLOT_FRAME: one_frame(i);
        // With DC removal on, the model's bounds need 16 * 2^k cycles between frames.
        AOA_SLOT_BACK_TO_BACK:
        if (settings.dc_removal) one_frame(i);
        else burst(slot.count);
        AOA_SLOT_REGISTER: register_access();
        AOA_SLOT_SOFT_RESET: soft_reset(slot.delay_cycles);
        AOA_SLOT_CALIBRATION: calibration(slot.count);
        AOA_SLOT_PIN_RESET: pin_reset(slot.delay_cycles);
      endcase
    end
  endtask

  task setup();
    env.setup_anchor();
    env.configure(settings);
    env.adc_dc = dc_offset;
    env.set_tag(settings.first_tag);
  endtask

  function int usable();
    return (1 << AOA_OK) | (1 << AOA_NO_PATH) | (1 << AOA_FIRST_TAP) | (1 << AOA_OUTSIDE_SPAN) |
        (1 << AOA_SATURATED);
  endfunction

  // one frame with its fault, if any
  task one_frame(int index);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    int state;
    bit flight;
    string what;
    frame = new(env.fft_n, env.window, env.det_symbols + env.estimate_symbols + 8,
                (env.fft_n == 1024) ? 48 : 64);
    expect_randomized(frame.randomize(), "frame");
    what = $sformatf("random frame %0d: %s", index, frame.sprint());
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    if (!env.rx_enabled) env.set_rx_enable(1);
    case (frame.fault)
      AOA_FRAME_CLEAN: begin
        item = env.schedule(frame, what, usable());
        env.wait_frame_end(item);
        env.reader.collect(1, 2000, entries);
      end

      // a marker inside the estimate is not seen
      AOA_FRAME_NO_MARKER: begin
        frame.preamble = env.det_symbols + env.estimate_symbols - 1;
        item = env.schedule(frame, what, 1 << AOA_LOST_LOCK);
        item.truth = 0;
        env.wait_frame_end(item, 3 * env.fft_n);
        env.reader.collect(1, 2000, entries);
      end
      AOA_FRAME_SHORT: begin
        env.set_acq(settings.det_factor, settings.det_symbols, settings.estimate_symbols,
                    settings.marker_fraction, frame.preamble + 8);
        item = env.schedule(frame, what, 1 << AOA_SHORT_PREAMBLE);
        item.truth = 0;
        env.wait_frame_end(item);
        env.reader.collect(1, 2000, entries);
        env.set_acq(settings.det_factor, settings.det_symbols, settings.estimate_symbols,
                    settings.marker_fraction, settings.min_symbols);
      end
      default: begin
        item = env.schedule(frame, what, 1 << AOA_ABORTED);
        item.truth = 0;
        wait_state(AOA_RX_SUMMING, frame.preamble * env.fft_n, what);
        env.wait_cycles((frame.fault_symbol %
                         (frame.preamble - env.det_symbols - env.estimate_symbols - 5)) *
                        env.fft_n / 2);
        case (frame.fault)
          AOA_FRAME_DISABLED: env.set_rx_enable(0);
          AOA_FRAME_SUSPENDED: env.vctl.cb.rx_suspend <= 1'b1;
          default: begin
            env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_RX);
            env.set_rx_enable(0);
          end
        endcase
        env.wait_frame_end(item, 100);
        env.vctl.cb.rx_suspend <= 1'b0;

        // a fault after the marker leaves the frame clean
        env.reader.collect(1, 2000, entries);
      end
    endcase
  endtask

  task burst(int count);
    longint marker_remote;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect items[$];
    sfu_aoa_entry entries[$];
    frame = new(env.fft_n, env.window, env.det_symbols + env.estimate_symbols + 8,
                (env.fft_n == 1024) ? 48 : 64);
    expect_randomized(frame.randomize(), "frame");
    frame.profile = AOA_PATH_LOS;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    if (!env.rx_enabled) env.set_rx_enable(1);
    marker_remote = sfu_model_remote_time(longint'((env.vclk.cycle + 500) * 128 +
                                                   frame.preamble * env.fft_n * 64));
    for (int i = 0; i < count; i++) begin
      if (i > 0) marker_remote = wrap40(marker_remote + (frame.preamble + 1) * env.fft_n * 64);
      items.push_back(env.schedule_marker(frame, marker_remote, $sformatf(
                      "burst frame %0d: %s", i, frame.sprint()), usable()));
      if (i > 0) items[i].lost_symbols = 1200 / env.fft_n + 1;
    end
    env.wait_frame_end(items[count-1], 800);
    env.reader.collect(count, 2000, entries);
  endtask

  task register_access();
    bit [31:0] data;
    bit err;
    bit [31:0] values[3];
    case ($urandom_range(0, 4))
      0: begin
        env.read_reg(AOA_CONFIG_INFO, data);
        if (data[7:0] != $clog2(env.fft_n) || data[15:8] != env.window)
          error($sformatf("CONFIG_INFO 0x%08h", data));
      end
      1: begin
        env.apb.write(AOA_STATUS, $urandom(), err);
        if (!err) error("write to STATUS gave no PSLVERR");
      end
      2: begin
        env.apb.read(12'h070 + 12'(4 * $urandom_range(0, 19)), data, err);
        if (!err) error("read of an unmapped address gave no PSLVERR");
      end
      3: begin
        env.apb.write(AOA_CODE_BASE, $urandom(), err);
        if (err != env.rx_enabled)
          error($sformatf("code write with RX_ENABLE %0d gave PSLVERR %0d", env.rx_enabled, err));
        if (!err) env.write_reg(AOA_CODE_BASE, env.code_word(0));
      end
      default: begin
        env.read_reg(AOA_TAG, data);
        if (data[7:0] != env.scoreboard.next_tag)
          error($sformatf("TAG reads %0d, %0d expected", data[7:0], env.scoreboard.next_tag));
        env.set_tag($urandom());
      end
    endcase
  endtask

  task soft_reset(int delay);
    int count;
    bit [31:0] data;
    if ($urandom_range(0, 1)) begin
      env.reader.level(count, data);
      env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_FIFO);
      env.scoreboard.flushed();
      env.coverage.sample_reset(2, env.rx_enabled ? AOA_RX_SEARCH : AOA_RX_IDLE);
    end else begin
      env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_RX);
      env.coverage.sample_reset(1, env.rx_enabled ? AOA_RX_SEARCH : AOA_RX_IDLE);
    end
    env.wait_cycles(delay);
  endtask

  // a short sequence at a known angle; a third of them aborted after one frame
  task calibration(int frames);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    int expected;
    int angle;
    int chain;
    bit abort;
    abort = ($urandom_range(0, 2) == 0);
    frame = new(env.fft_n, env.window, env.det_symbols + env.estimate_symbols + 8,
                (env.fft_n == 1024) ? 48 : 64);
    expect_randomized(frame.randomize(), "frame");
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 25;
    expected = sfu_aoa_ref_phase_units(3.14159265358979 * $sin(frame.angle_rad));
    env.cal_start(expected, frames);
    env.coverage.sample_cal(AOA_CAL_RUNNING, 0);
    angle = frame.angle_tenths;
    chain = frame.chain_phase_deg;
    for (int i = 0; i < (abort ? 1 : frames); i++) begin
      // Inline constraints on the weighted fields fail in the coverage simulator, so the
      // path and the fault are set after the draw.
      expect_randomized(frame.randomize(), "calibration frame");
      frame.profile = AOA_PATH_LOS;
      frame.fault = AOA_FRAME_CLEAN;
      frame.angle_tenths = angle;
      frame.chain_phase_deg = chain;
      frame.derive();
      receive(frame, $sformatf("calibration frame %0d", i), usable(), item);
    end
    if (abort) begin
      env.cal_abort();
      env.coverage.sample_cal(AOA_CAL_ABORTED, 2);
      check_cal(AOA_CAL_ABORTED, 1, "random calibration aborted");
    end else begin
      check_cal(AOA_CAL_DONE, frames, "random calibration");
      check_offset();
    end
  endtask

  // Exact with DC removal off. With it on, the sums the sequence adds lie within the raw
  // phase bounds of its frames, and the model then takes the block's value.
  task check_offset();
    bit [31:0] data;
    int difference;
    env.read_reg(AOA_OFFSET, data);
    difference = int'($signed(16'(data[15:0] - env.scoreboard.offset)));
    if ((env.dc_shift == 0 && difference != 0) || abs_real(difference) > env.scoreboard.cal_slack + 1)
      error($sformatf("OFFSET %0d after a random calibration, the model gives %0d (slack %0d)",
                      data[15:0], env.scoreboard.offset, env.scoreboard.cal_slack));
    env.set_offset(data[15:0]);
  endtask

  // rst_n while idle or inside a frame, then the settings again
  task pin_reset(int delay);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    frame = new(env.fft_n, env.window, env.det_symbols + env.estimate_symbols + 8, 40);
    expect_randomized(frame.randomize(), "frame");
    env.setup_channel(frame);
    item = env.schedule(frame, "frame cut by rst_n", 0);
    env.scoreboard.forget(item);
    env.wait_cycles(delay);
    env.coverage.sample_reset(0, env.rx_enabled ? AOA_RX_SEARCH : AOA_RX_IDLE);
    env.apply_reset(1 + delay % 7);
    env.learn_offset();
    env.wait_frame_end(item, 100);
    setup();
  endtask
endclass
