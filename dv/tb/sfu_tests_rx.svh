// Receive errors, resets during accumulation and the CIR readout

class sfu_test_rx_base extends sfu_test_exchange_base;
  function new(string name, sfu_env env);
    super.new(name, env);
  endfunction

  // schedule a remote frame whose preamble starts lead symbols from now
  function void schedule_frame(int symbols, int lead);
    longint marker_phys;
    marker_phys = env.phys_now() + longint'(symbols + lead) * env.fft_n * 64;
    sfu_model_remote_tx(sfu_model_remote_time(marker_phys), symbols);
  endfunction

  // cycles until the scheduled frame's preamble symbol index arrives
  function longint cycles_to_symbol(int symbols, int index);
    real start;
    start = sfu_model_arrival_phys() - real'(symbols) * env.fft_n * 64 + real'(index) * env.fft_n * 64;
    return longint'((start - real'(env.phys_now())) / 128.0);
  endfunction

  task good_frame(string what);
    sfu_result rx;
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
  endtask
endclass

class sfu_test_rx_errors extends sfu_test_rx_base;
  function new(sfu_env env);
    super.new("rx_errors", env);
  endfunction

  virtual task body();
    sfu_result results[$];
    bit [31:0] data;
    bit err;
    int long_symbols;

    setup_anchor(0, 0);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    env.set_rx_enable(1);

    // a correct frame first, with the tag counter loaded near its wrap
    env.write_reg(REG_RX_TAG, 32'hFE);
    env.tlm.rx_tag = 'hFE;
    good_frame("first frame");

    // the receiver suspended for a TX in the accumulation
    schedule_frame(60, 2);
    env.wait_cycles(cycles_to_symbol(60, 18));
    env.tlm.expect_rx_error(ST_RX_ABORTED, "frame cut by a TX");
    transmit(launch_time(100, 0, 6'd0), 2, 8'h70, "TX during a reception");
    collect(1, 2000, results);
    env.set_rx_enable(0);
    env.wait_cycles(cycles_to_symbol(60, 62));
    env.set_rx_enable(1);
    good_frame("frame after the TX");

    // RX_ENABLE cleared in the accumulation
    schedule_frame(60, 2);
    env.wait_cycles(cycles_to_symbol(60, 20));
    env.tlm.expect_rx_error(ST_RX_ABORTED, "frame cut by RX_ENABLE");
    env.set_rx_enable(0);
    collect(1, 2000, results);
    env.wait_cycles(cycles_to_symbol(60, 62));
    env.set_rx_enable(1);
    good_frame("frame after RX_ENABLE cleared");

    // short preamble: the marker before the minimum accumulated count
    env.configure_rx(acc_symbols, 12);
    env.tlm.expect_rx_error(ST_RX_SHORT_PREAMBLE, "short preamble");
    schedule_frame(16, 2);
    collect(1, 26 * env.fft_n / 2 + 3000, results);
    env.configure_rx(acc_symbols, 1);
    good_frame("frame after the short preamble");

    // a preamble that stops: the ADC goes quiet in the accumulation
    schedule_frame(60, 2);
    env.wait_cycles(cycles_to_symbol(60, 20));
    env.adc.enabled = 0;
    env.tlm.expect_rx_error(ST_RX_LOST_LOCK, "preamble that stops");
    collect(1, 10 * env.fft_n / 2 + 2000, results);
    env.wait_cycles(cycles_to_symbol(60, 62));
    env.adc.enabled = 1;
    good_frame("frame after the lost lock");

    // a preamble longer than the marker timeout
    long_symbols = 1060;
    schedule_frame(long_symbols, 2);
    env.tlm.expect_rx_error(ST_RX_MARKER_TIMEOUT, "marker timeout");
    collect(1, (long_symbols + 4) * env.fft_n / 2 + 2000, results);
    env.set_rx_enable(0);
    env.wait_cycles(cycles_to_symbol(long_symbols, long_symbols + 2));
    env.set_rx_enable(1);
    good_frame("frame after the marker timeout");

    // receive-path reset in the accumulation
    schedule_frame(60, 2);
    env.wait_cycles(cycles_to_symbol(60, 20));
    env.tlm.expect_rx_error(ST_RX_ABORTED, "receive-path reset");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    env.set_rx_enable(0);
    check_reg(REG_CTRL, 0, 32'h3, "CTRL written right after the receive-path reset");
    collect(1, 2000, results);
    env.wait_cycles(cycles_to_symbol(60, 62));
    env.set_rx_enable(1);
    good_frame("frame after the receive-path reset");

    // asynchronous reset in the accumulation, first access right after it
    schedule_frame(60, 2);
    env.wait_cycles(cycles_to_symbol(60, 20));
    #0.3;
    env.vclk.rst_n = 1'b0;
    env.wait_cycles(5);
    env.scoreboard.clear();
    env.tlm.reset();
    @(env.vapb.cb);
    #0.3;
    env.vclk.rst_n = 1'b1;
    env.apb.last_edge = 0;
    env.apb.read(REG_ID, data, err);
    if (data != SFU_ID_VALUE || err)
      error($sformatf("first read after reset: 0x%08h err %0d", data, err));
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO empty after reset");
    env.learn_offset();
    setup_anchor(0, 0);
    env.wait_cycles(cycles_to_symbol(60, 62));
    env.set_rx_enable(1);
    good_frame("frame after the asynchronous reset");
  endtask
endclass

class sfu_test_cir_readout extends sfu_test_rx_base;
  int last_peak_index;

  function new(sfu_env env);
    super.new("cir_readout", env);
  endfunction

  virtual task body();
    sfu_result rx;
    sfu_cir_packet packet;
    bit [31:0] status;

    setup_anchor(0, 0);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK);
    env.axis.ready_percent = 60;
    env.set_rx_enable(1, 1);

    // complete packet under random backpressure
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame with capture", rx);
    wait_packet(packet, 4 * env.fft_n + 2000);
    check_packet(packet, rx, 0);

    // RX_PEAK names the strongest CIR sample
    env.read_reg(REG_RX_PEAK, status);
    if (status[16+:12] != last_peak_index)
      error($sformatf("RX_PEAK index %0d, strongest CIR sample %0d", status[16+:12], last_peak_index
            ));

    // stalled packet cut short by the next frame
    env.axis.hold = 1;
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame with a stalled packet", rx);
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame that takes the memory", rx);
    env.axis.hold = 0;
    env.axis.ready_percent = 100;
    wait_packet(packet, 2000);
    check_packet(packet, null, 1);
    env.read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_CIR_TRUNC_BIT]) error("IRQ_STATUS truncation bit not set");
    wait_packet(packet, 4 * env.fft_n + 2000);
    check_packet(packet, rx, 0);

    // a receive-path reset cuts a stalled packet short
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_CIR_TRUNC_BIT);
    env.axis.hold = 1;
    schedule_frame(reply_symbols, 2);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, "frame cut by a receive-path reset",
            rx);
    env.wait_cycles(20);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_RX_BIT);
    env.axis.hold = 0;
    wait_packet(packet, 2000);
    check_packet(packet, null, 1);
    env.read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_CIR_TRUNC_BIT]) error("IRQ_STATUS truncation bit not set after the reset");
  endtask

  task wait_packet(output sfu_cir_packet packet, input int max_cycles);
    packet = null;
    for (int i = 0; i < max_cycles && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
    if (env.axis.packets.size() == 0) error("no CIR packet");
    else packet = env.axis.packets.pop_front();
  endtask

  function void check_packet(sfu_cir_packet packet, sfu_result rx, bit truncated);
    bit [63:0] header;
    int peak_index;
    int peak_value;
    int value;
    int path_index;
    int distance;
    bit signed [15:0] part;
    if (packet == null) return;
    header = packet.beats[0];
    if (header[47:32] != env.fft_n) error($sformatf("CIR header N = %0d", header[47:32]));
    if (truncated) begin
      if (!packet.truncated) error("stalled packet not truncated");
      if (packet.beats[packet.beats.size()-1] != 0) error("truncation beat with nonzero TDATA");
      return;
    end
    if (packet.truncated) error("complete packet flagged as truncated");
    if (packet.beats.size() != env.fft_n / 2 + 1)
      error($sformatf(
            "CIR packet of %0d beats, expected %0d", packet.beats.size(), env.fft_n / 2 + 1));
    if (rx == null) return;
    if (header[7:0] != rx.tag || header[11:8] != rx.status)
      error($sformatf(
            "CIR header tag %0d status %0d, RX result tag %0d status %0d",
            header[7:0],
            header[11:8],
            rx.tag,
            rx.status
            ));

    // the strongest sample sits at the first path of a single-path channel
    peak_index = 0;
    peak_value = -1;
    for (int m = 1; m < packet.beats.size(); m++) begin
      for (int h = 0; h < 2; h++) begin
        part  = packet.beats[m][32*h+:16];
        value = (part < 0) ? -part : part;
        part  = packet.beats[m][32*h+16+:16];
        value = value + ((part < 0) ? -part : part);
        if (value > peak_value) begin
          peak_value = value;
          peak_index = 2 * (m - 1) + h;
        end
      end
    end
    last_peak_index = peak_index;
    path_index = (rx.value24 + 32) / 64;
    distance = (peak_index - path_index + env.fft_n) % env.fft_n;
    if (distance > env.fft_n / 2) distance = env.fft_n - distance;
    if (distance > 2)
      error($sformatf("CIR peak at sample %0d, first path at %0d/64", peak_index, rx.value24));
  endfunction
endclass
