// Span edges, resets while idle and searching, zero drift and carrier steps beyond a quarter turn

class sfu_aoa_test_edges extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_edges", env);
  endfunction

  virtual task body();
    env.setup_anchor();
    pin_resets();
    span_edge(1);
    span_edge(0);
    env.set_span(-32768, 32767);
  endtask

  // rst_n with the receiver off, then searching with nothing on air
  task pin_resets();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    int state;
    bit in_flight;
    for (int searching = 0; searching < 2; searching++) begin
      env.set_rx_enable(searching);
      env.set_offset(12345);
      env.set_span(-1000, 1000);
      env.set_tag(8'h5A);
      env.set_angle_cfg('h55, 'h33);
      env.wait_cycles(64);
      rx_state(state, in_flight);
      if (state != (searching ? AOA_RX_SEARCH : AOA_RX_IDLE) || in_flight)
        error($sformatf("receive state %0d, in flight %0d with RX_ENABLE %0d", state, in_flight,
                        searching));

      env.apply_reset(8);
      env.learn_offset();
      env.coverage.sample_reset(0, state);

      check_reg(AOA_CTRL, 32'h0, 32'h1, "CTRL after rst_n");
      check_reg(AOA_STATUS, 32'h0, 32'h7F, "STATUS after rst_n");
      check_reg(AOA_OFFSET, 32'h0, 32'hFFFF, "OFFSET after rst_n");
      check_reg(AOA_SPAN, 32'h7FFF_8000, 32'hFFFF_FFFF, "SPAN after rst_n");
      check_reg(AOA_TAG, 32'h0, 32'hFF, "TAG after rst_n");
      check_reg(AOA_ANGLE_CFG, 32'h2040, 32'hFFFF, "ANGLE_CFG after rst_n");
      check_reg(AOA_FIFO_STATUS, 32'h100, 32'hFFFF_03FF, "FIFO_STATUS after rst_n");

      // the code and the table are gone with the reset, so the anchor is set up again
      env.setup_anchor();
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 20;
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("first frame after rst_n: %s", frame.sprint()), 1 << AOA_OK, item);
    end
  endtask

  // With both antennas fed the same samples, P is real and positive, so the CORDIC ends
  // next to zero and the raw phase is 1 or -1 unit. An OFFSET of raw - edge puts ψ on the
  // edge. The first try guesses a raw phase of 1, and a miss takes the raw phase it saw.
  task span_edge(bit high);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    int limit;
    int psi;
    int raw;
    bit hit;
    limit = high ? 11111 : -11111;
    env.set_span(-11111, 11111);
    env.set_offset((1 - limit) & 16'hFFFF);
    hit = 0;
    for (int i = 0; i < 8 && !hit; i++) begin
      frame = boresight_frame();
      receive(frame, $sformatf("psi at the %s edge, try %0d", high ? "high" : "low", i),
              (1 << AOA_OK) | (1 << AOA_OUTSIDE_SPAN), item, 1);
      if (item.entry == null || !item.entry.has_angle()) continue;
      raw = item.entry.raw_phase();
      psi = item.entry.cal_phase();
      if (raw != 1 && raw != 65535)
        error($sformatf("identical antennas: raw phase %0d, not 1 or 65535", raw));
      if (psi != limit) begin
        env.set_offset((raw - limit) & 16'hFFFF);
        continue;
      end
      hit = 1;
      if (item.entry.status() != AOA_OK)
        error($sformatf("psi %0d on the span's edge gave %s", psi,
                        aoa_status_name(item.entry.status())));
      if (item.entry.angle() != table_at(limit))
        error($sformatf("psi %0d on the span's edge: angle %0d, the table gives %0d", psi,
                        item.entry.angle(), table_at(limit)));
    end
    if (!hit) error($sformatf("no psi on the %s edge in eight frames", high ? "high" : "low"));
  endtask

  // noise-free, at boresight, with no chain phase, gain or clock offset
  function sfu_aoa_frame_item boresight_frame();
    sfu_aoa_frame_item frame;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 150;
    frame.chain_phase_deg = 180;
    frame.chain_gain_tenths_db = 10;
    frame.set_ppm(0.0);
    frame.set_angle(0.0);
    return frame;
  endfunction

  // linear interpolation of the loaded table
  function int table_at(int psi);
    int u;
    int i;
    int f;
    u = psi + 32768;
    i = u >> 10;
    f = u % 1024;
    return env.table_values[i] + (((env.table_values[i+1] - env.table_values[i]) * f) >>> 10);
  endfunction
endclass

class sfu_aoa_test_carrier extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_carrier", env);
  endfunction

  virtual task body();
    env.setup_anchor();
    zero_drift();
    quarter_turn(40.0);
    quarter_turn(-40.0);
  endtask

  // Without noise and at 0 ppm the carrier estimate ends within a few units of 2^-20 turn
  // of zero, and at N = 1,024 the drift is zero only for an estimate of 0 to 3 units. Most
  // frames land one unit below, so frames are drawn until one gives d = 0.
  task zero_drift();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    bit hit;
    hit = 0;
    for (int i = 0; i < 24 && !hit; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 150;
      frame.set_ppm(0.0);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("0 ppm without noise, try %0d: %s", i, frame.sprint()), 1 << AOA_OK,
              item);
      if (item.entry != null && item.entry.drift() == 0) hit = 1;
    end
    if (!hit) $display("no zero drift in 24 frames");
  endtask

  // Two clocks at opposite ends of +-20 ppm turn the carrier by more than a quarter turn
  // per symbol at N = 1,024, which the marker test must rotate back from the second or
  // third quadrant.
  task quarter_turn(real ppm);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    for (int i = 0; i < 2; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 20;
      frame.set_ppm(ppm);
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("%0.0f ppm, frame %0d: %s", ppm, i, frame.sprint()), 1 << AOA_OK,
              item, 7);
    end
  endtask
endclass
