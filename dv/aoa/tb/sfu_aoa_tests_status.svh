// Result statuses: outside the span, first tap, no path and saturation

class sfu_aoa_test_status extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_status", env);
  endfunction

  virtual task body();
    env.setup_anchor();
    outside_span();
    span_edges();
    first_tap();
    no_path();
    if (env.fft_n == 256) begin
      saturation();
      marker_timeout();
    end
  endtask

  // Without noise a frame's ψ repeats within a unit or two, so a span edge set to the ψ of
  // one frame catches the next frames at, just inside or just beyond it. The model tells
  // which, exactly.
  task span_edges();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    int psi;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 150;
    frame.set_ppm(0.0);
    frame.set_angle(35.0);
    frame.distance_cm = 300;
    frame.lead_cycles = 1000;
    env.set_offset(chain_offset(frame));
    env.set_span(-32768, 32767);
    receive(frame, "span edge, first frame", 1 << AOA_OK, item);
    if (item.entry == null) return;
    psi = item.entry.cal_phase();
    for (int i = 0; i < 3; i++) begin
      env.set_span(-32768, psi);
      receive(frame, $sformatf("span hi at the last psi %0d", psi), (1 << AOA_OK) | (1 << AOA_OUTSIDE_SPAN),
              item);
      if (item.entry != null) psi = item.entry.cal_phase();
    end
    frame.set_angle(-35.0);
    env.set_span(-32768, 32767);
    receive(frame, "span edge, mirrored frame", 1 << AOA_OK, item);
    if (item.entry == null) return;
    psi = item.entry.cal_phase();
    for (int i = 0; i < 3; i++) begin
      env.set_span(psi, 32767);
      receive(frame, $sformatf("span lo at the last psi %0d", psi), (1 << AOA_OK) | (1 << AOA_OUTSIDE_SPAN),
              item);
      if (item.entry != null) psi = item.entry.cal_phase();
    end
    env.set_span(-32768, 32767);
  endtask

  // A preamble longer than the marker time-out leaves too little after it for a new
  // detection to see the marker, which may then end as LOST_LOCK.
  task marker_timeout();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    frame = new_frame(1024 + env.det_symbols + 2, 1024 + env.det_symbols + 2);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    env.setup_channel(frame);
    if (!env.rx_enabled) env.set_rx_enable(1);
    item = env.schedule(frame, "preamble past the marker time-out", 1 << AOA_MARKER_TIMEOUT);
    item.truth = 0;
    env.scoreboard.loose_mask = 1 << AOA_LOST_LOCK;
    env.wait_frame_end(item, 4 * env.fft_n);
    collect_all(1000);
    env.scoreboard.loose_mask = 0;
  endtask

  // ψ beyond each edge of a narrowed span, and a span edge at +-pi
  task outside_span();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    real angles[3];
    angles = '{50.0, -50.0, 55.0};
    env.set_span(-16384, 16384);
    for (int i = 0; i < 2; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 20;
      frame.set_angle(angles[i]);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("outside the span at %0.0f deg: %s", angles[i], frame.sprint()),
              1 << AOA_OUTSIDE_SPAN, item);
    end

    // OFFSET moves ψ near +-pi, into the outer table segments.
    env.set_span(-32768, 32767);
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    frame.set_angle(angles[2]);
    env.set_offset(chain_offset(frame) + true_phase(frame) - 32300);
    receive(frame, "calibrated phase near +pi", 1 << AOA_OK, item, 1);
    frame.set_angle(-angles[2]);
    env.set_offset(chain_offset(frame) + true_phase(frame) + 32300);
    receive(frame, "calibrated phase near -pi", 1 << AOA_OK, item, 1);
    env.set_offset(chain_offset(frame));
  endtask

  function int true_phase(sfu_aoa_frame_item frame);
    return sfu_aoa_ref_phase_units(3.14159265358979 * $sin(frame.angle_rad));
  endfunction

  // With ANGLE_CFG = 0 the threshold is 0, so tap 0 is the first path.
  task first_tap();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    env.set_angle_cfg(0, 0);
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    env.set_offset(chain_offset(frame));
    receive(frame, "threshold 0", 1 << AOA_FIRST_TAP, item, 0);
    if (item.entry != null && item.entry.tap() != 0)
      error($sformatf("threshold 0: first path at tap %0d", item.entry.tap()));
    env.set_angle_cfg('h40, 'h20);
  endtask

  // The largest noise factor over a weak signal leaves no tap above the threshold, which
  // is 15.9 times the noise floor, so the best tap's SNR per symbol must stay under about
  // 15 while acquisition, at a detection factor of 1.5, still holds the frame. The signal
  // starts at a tap SNR of 12 and moves by half a dB a frame: up when the frame is lost,
  // down when a path passes.
  task no_path();
    sfu_aoa_frame_item frame;
    int seen;
    int popped;
    real snr;
    snr = 10.0 * $log10(12.0 * 0.951 / env.fft_n);
    env.set_acq('h18, 3, 8, 'h80, 1);
    env.set_angle_cfg('hFF, 'h20);
    env.scoreboard.loose_mask = (1 << AOA_NO_PATH) | (1 << AOA_LOST_LOCK) | angle_statuses();
    seen = 0;
    for (int i = 0; i < 16 && seen == 0; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.amplitude = 60;
      env.setup_channel(frame);
      sfu_model_set_link(snr, frame.distance_cm / 100.0, 0.0, frame.ppm, frame.remote_offset);
      if (!env.rx_enabled) env.set_rx_enable(1);
      popped = env.scoreboard.done.size();
      schedule_only(frame);
      collect_all(4000);
      if (env.scoreboard.done.size() == popped) snr += 0.5;
      for (int j = popped; j < env.scoreboard.done.size(); j++) begin
        if (env.scoreboard.done[j].entry == null) continue;
        case (env.scoreboard.done[j].entry.status())
          AOA_NO_PATH: begin
            seen++;
            if (env.scoreboard.done[j].entry.energy() != 0 ||
                env.scoreboard.done[j].entry.angle() != 0 || env.scoreboard.done[j].entry.tap() != 0)
              error("NO_PATH entry with a path field set");
          end
          AOA_LOST_LOCK: snr += 0.5;
          default: snr -= 0.5;
        endcase
      end
      $display("no path, try %0d at %0.1f dB: %0d NO_PATH entries", i, snr, seen);
    end
    if (seen == 0) error("no NO_PATH entry in 16 frames");
    env.set_rx_enable(0);
    env.wait_cycles(2000);
    collect_all(0);
    env.scoreboard.loose_mask = 0;
    env.set_acq('h40, 3, 8, 'h80, 1);
    env.set_angle_cfg('h40, 'h20);
  endtask

  // schedules a frame that no entry is expected of, and waits for its end
  task schedule_only(sfu_aoa_frame_item frame);
    sfu_aoa_expect item;
    item = env.schedule(frame, "unchecked frame", 0);
    env.scoreboard.forget(item);
    env.wait_frame_end(item);
  endtask

  // everything in the FIFO, for frames whose detection is not certain
  task collect_all(int settle_cycles);
    int count;
    env.wait_cycles(settle_cycles);
    env.reader.drain(count);
  endtask

  // A loud frame over a long preamble overflows the sums at N = 256.
  task saturation();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    frame = new_frame(600, 600);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 30;
    frame.amplitude = 120;
    frame.set_ppm(0.0);
    env.set_offset(chain_offset(frame));
    receive(frame, "saturation", 1 << AOA_SATURATED, item);
    if (item.entry != null && sfu_aoa_ref_field(AOA_REF_F_SATURATION) == 0)
      error("the model does not see the saturation it was set up for");
  endtask
endclass
