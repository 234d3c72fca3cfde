// sfu_top and sfu_aoa side by side on antenna A's samples

class sfu_aoa_test_system extends sfu_aoa_test_base;
  sfu_apb_driver top;
  longint top_offset;
  int rx_delay;

  function new(sfu_aoa_env env);
    super.new("aoa_system", env);
  endfunction

  task top_write(bit [11:0] addr, bit [31:0] data);
    bit err;
    top.write(addr, data, err);
    if (err) error($sformatf("baseband: write of 0x%08h to 0x%03h gave PSLVERR", data, addr));
  endtask

  task top_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    top.read(addr, data, err);
    if (err) error($sformatf("baseband: read of 0x%03h gave PSLVERR", addr));
  endtask

  virtual task body();
    int frames;
    bit [7:0] first_tag;
    longint load_value;
    bit [31:0] low;
    bit [31:0] high;
    longint cycle;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    sfu_aoa_entry entry;
    bit [127:0] rx[$];
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 4;
    top = env.top_apb;
    if (top == null) begin
      error("the system test needs the baseband's APB bus");
      return;
    end
    first_tag = $urandom();
    rx_delay = $urandom_range(100, 2000);

    // one code in both blocks and the channel
    env.setup_anchor();
    for (int w = 0; w < env.fft_n / 64; w++) top_write(REG_CODE_BASE + 12'(4 * w), env.code_word(w));
    top_write(REG_CODE_COMMIT, 1);
    do begin
      env.wait_cycles(64);
      top_read(REG_STATUS, low);
    end while (low[STATUS_SPECTRUM_BUSY_BIT]);

    // the same time in both, loaded in the same cycle on the two buses
    load_value = {$urandom(), $urandom()} & (TIME_MOD - 1);
    env.write_reg(AOA_TIME_LOAD_LO, load_value[31:0]);
    env.write_reg(AOA_TIME_LOAD_HI, load_value[39:32]);
    top_write(REG_TIME_LOAD_LO, load_value[31:0]);
    top_write(REG_TIME_LOAD_HI, load_value[39:32]);
    @(env.vclk.cb);
    fork
      env.write_reg(AOA_TIME_LOAD, 1);
      top_write(REG_TIME_LOAD, 1);
    join
    env.learn_offset();
    top_read(REG_TIME_SNAP_LO, low);
    cycle = top.last_access_cycle;
    top_read(REG_TIME_SNAP_HI, high);
    top_offset = wrap40({high[7:0], low} - cycle * 128);
    $display("after the common load the blocks' times differ by %0d units",
             sdiff40(env.adc.time_offset, top_offset));

    // receivers: the baseband accumulates up to the marker, both tags alike
    sfu_model_set_anchor_delays(rx_delay, 0);
    top_write(REG_ANT_DELAY, rx_delay);
    top_write(REG_ACQ_CFG1, (1 << 16) | 0);
    top_write(REG_RX_TAG, first_tag);
    top_write(REG_CTRL, 1 << CTRL_RX_ENABLE_BIT);
    env.set_tag(first_tag);

    for (int i = 0; i < frames; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = 20;
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("system frame %0d: %s", i, frame.sprint()), 1 << AOA_OK, item);
      wait_top_result(item, rx);
    end
    pair(rx);
  endtask

  // the baseband's RX result, read through FIFO_DATA0..3
  task wait_top_result(sfu_aoa_expect item, ref bit [127:0] rx[$]);
    bit [31:0] word;
    bit [127:0] entry;
    longint start;
    start = env.vclk.cycle;
    forever begin
      top_read(REG_FIFO_DATA0, word);
      if (word[3:0] != 0) begin
        entry[31:0] = word;
        top_read(REG_FIFO_DATA1, entry[63:32]);
        top_read(REG_FIFO_DATA2, entry[95:64]);
        top_read(REG_FIFO_DATA3, entry[127:96]);
        if (entry[ENTRY_TYPE_LSB+:RES_TYPE_W] == RES_TYPE_RX) begin
          rx.push_back(entry);
          return;
        end
      end else if (env.vclk.cycle - start > 4000) begin
        error($sformatf("%s: no RX result from the baseband", item.what));
        return;
      end else begin
        env.wait_cycles(64);
      end
    end
  endtask

  // every angle with the RX result of its tag, by time as well
  task pair(bit [127:0] rx[$]);
    int paired;
    paired = 0;
    foreach (env.scoreboard.done[i]) begin
      sfu_aoa_entry entry;
      bit found;
      entry = env.scoreboard.done[i].entry;
      if (entry == null || !entry.has_angle()) continue;
      found = 0;
      foreach (rx[j]) begin
        longint stamp;
        longint error_units;
        if (rx[j][ENTRY_TAG_LSB+:TAG_W] != entry.tag()) continue;
        found = 1;
        if (rx[j][ENTRY_STATUS_LSB+:RES_STATUS_W] != ST_OK) begin
          error($sformatf("tag %0d: baseband RX status %0d", entry.tag(),
                          rx[j][ENTRY_STATUS_LSB+:RES_STATUS_W]));
          break;
        end
        // each time back to the bench's clock, in case the loads landed apart
        stamp = rx[j][ENTRY_TIME_LSB+:TIME_W];
        error_units = sdiff40(wrap40(entry.path_time() - env.adc.time_offset),
                              wrap40(stamp + rx_delay - top_offset));
        $display("tag %0d: angle %0.2f deg, path time 0x%010h, T_rx + RX delay 0x%010h (%0.2f samples)",
                 entry.tag(), entry.angle() * 180.0 / 32768.0, entry.path_time(),
                 wrap40(stamp + rx_delay), error_units / 64.0);
        if (error_units > 192 || error_units < -192)
          error($sformatf("tag %0d: path time %0.2f samples from the baseband's T_rx + RX delay",
                          entry.tag(), error_units / 64.0));
        else paired++;
        break;
      end
      if (!found) error($sformatf("tag %0d: no baseband RX result with that tag", entry.tag()));
    end
    $display("%0d angles paired with RX results", paired);
    if (paired == 0) error("no angle paired with an RX result");
  endtask
endclass
