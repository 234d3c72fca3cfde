// Register, transmit, timebase and FIFO tests

class sfu_test_reg_access extends sfu_test_base;
  function new(sfu_env env);
    super.new("reg_access", env);
  endfunction

  // the first access starts in the cycle after the reset release
  virtual task body();
    bit [31:0] data;
    bit err;
    int log2n;
    bit [31:0] index_mask;
    sfu_result results[$];

    log2n = $clog2(env.fft_n);
    index_mask = (env.fft_n - 1) << 16;

    // reset again and read at once
    #0.3;
    env.vclk.rst_n = 1'b0;
    env.wait_cycles(3);
    env.tlm.reset();
    @(env.vapb.cb);
    #0.3;
    env.vclk.rst_n = 1'b1;
    env.apb.last_edge = 0;
    env.apb.read(REG_ID, data, err);
    if (data != SFU_ID_VALUE || err)
      error($sformatf("first read after reset: ID 0x%08h err %0d", data, err));
    env.learn_offset();

    // reset values
    check_reg(REG_ID, SFU_ID_VALUE, '1, "ID");
    check_reg(REG_CONFIG_INFO, {8'(env.fifo_depth), 8'(env.acc_width), 8'(env.ctrl_count), 8'(log2n)
              }, '1, "CONFIG_INFO");
    check_reg(REG_CTRL, 0, '1, "CTRL reset");
    check_reg(REG_STATUS, 0, 32'h0000_0FF8, "STATUS reset");
    check_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS reset");
    check_reg(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE reset");
    check_reg(REG_FE_CFG, 32'h0000_400A, 32'h0000_FF0F, "FE_CFG reset");
    check_reg(REG_ACQ_CFG0, {16'd10082, 4'd8, 4'd3, 8'h40}, '1, "ACQ_CFG0 reset");
    check_reg(REG_ACQ_CFG1, {5'd0, 11'd1, 5'd0, 11'd64}, 32'h07FF_07FF, "ACQ_CFG1 reset");
    check_reg(REG_ACQ_CFG2, ((env.fft_n / 8) << 16) | 32'h80, index_mask | 32'hFF,
              "ACQ_CFG2 reset");
    check_reg(REG_FPD_CFG, ((env.fft_n / 8) << 16) | 32'h2040, index_mask | 32'hFFFF,
              "FPD_CFG reset");
    check_reg(REG_ANT_DELAY, 0, '1, "ANT_DELAY reset");
    check_reg(REG_TX_CFG, 64, 32'hFFFF, "TX_CFG reset");
    check_reg(REG_RX_TAG, 0, 32'hFF, "RX_TAG reset");
    check_reg(REG_TIME_LOAD_LO, 0, '1, "TIME_LOAD_LO reset");
    check_reg(REG_TIME_LOAD_HI, 0, 32'hFF, "TIME_LOAD_HI reset");
    check_reg(REG_TRK_ALPHA, 32'h4000, 32'hFFFF, "TRK_ALPHA reset");
    check_reg(REG_TRK_BETA, 32'h0800, 32'hFFFF, "TRK_BETA reset");
    check_reg(REG_TRK_DT_LIMIT, 50_000_000, '1, "TRK_DT_LIMIT reset");
    check_reg(REG_PRES_TIME_LO, 0, '1, "PRES_TIME_LO reset");
    check_reg(REG_PRES_TIME_HI, 0, 32'hFF, "PRES_TIME_HI reset");
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO_STATUS reset");
    check_reg(REG_RX_CFO, 0, '1, "RX_CFO reset");
    check_reg(REG_RX_PEAK, 0, '1, "RX_PEAK reset");

    // write-only registers read 0
    check_reg(REG_SOFT_RESET, 0, '1, "SOFT_RESET read");
    check_reg(REG_CODE_COMMIT, 0, '1, "CODE_COMMIT read");
    check_reg(REG_TIME_LOAD, 0, '1, "TIME_LOAD read");
    check_reg(REG_TX_REQ, 0, '1, "TX_REQ read");
    check_reg(REG_PREDICT_REQ, 0, '1, "PREDICT_REQ read");

    // read/write registers
    rw_check(REG_IRQ_ENABLE, 32'h7F);
    rw_check(REG_FE_CFG, 32'hFF0F);
    rw_check(REG_ACQ_CFG0, 32'hFFFF_FFFF);
    rw_check(REG_ACQ_CFG1, 32'h07FF_07FF);
    rw_check(REG_ACQ_CFG2, index_mask | 32'hFF);
    rw_check(REG_FPD_CFG, index_mask | 32'hFFFF);
    rw_check(REG_ANT_DELAY, 32'hFFFF_FFFF);
    rw_check(REG_TX_CFG, 32'hFFFF);
    rw_check(REG_TIME_LOAD_LO, 32'hFFFF_FF80);
    rw_check(REG_TIME_LOAD_HI, 32'hFF);
    rw_check(REG_TX_TIME_LO, 32'hFFFF_FFFF);
    rw_check(REG_TX_TIME_HI, 32'hFF);
    rw_check(REG_TRK_ALPHA, 32'hFFFF);
    rw_check(REG_TRK_BETA, 32'hFFFF);
    rw_check(REG_TRK_DT_LIMIT, 32'h7FFF_FFFF);
    rw_check(REG_PRES_TIME_LO, 32'hFFFF_FFFF);
    rw_check(REG_PRES_TIME_HI, 32'hFF);
    rw_check(REG_RNG_CMD, 32'hFFFF_FF07);
    rw_check(REG_RNG_RX1, 32'hFFFF_FFFF);
    rw_check(REG_RNG_TX2, 32'hFFFF_FFFF);
    rw_check(REG_RNG_RX3, 32'hFFFF_FFFF);
    for (int w = 0; w < env.fft_n / 64; w++) rw_check(REG_CODE_BASE + 12'(4 * w), 32'hFFFF_FFFF);

    // RX_TAG reads back the last value written
    env.write_reg(REG_RX_TAG, 32'h5A);
    check_reg(REG_RX_TAG, 32'h5A, 32'hFF, "RX_TAG");
    env.tlm.rx_tag = 'h5A;

    // read-only registers refuse writes
    ro_check(REG_ID);
    ro_check(REG_CONFIG_INFO);
    ro_check(REG_STATUS);
    ro_check(REG_TIME_SNAP_LO);
    ro_check(REG_TIME_SNAP_HI);
    ro_check(REG_RX_CFO);
    ro_check(REG_RX_PEAK);
    ro_check(REG_FIFO_DATA0);
    ro_check(REG_FIFO_DATA1);
    ro_check(REG_FIFO_DATA2);
    ro_check(REG_FIFO_DATA3);

    // unmapped addresses
    unmapped_check(12'h01C);
    unmapped_check(12'h044);
    unmapped_check(12'h064);
    unmapped_check(12'h07C);
    unmapped_check(12'h098);
    unmapped_check(12'h0B4);
    unmapped_check(12'h0D4);
    unmapped_check(12'h0E8);
    unmapped_check(12'h3FC);
    unmapped_check(REG_CODE_BASE + 12'(4 * (env.fft_n / 64)));
    unmapped_check(12'hFFC);

    // byte strobes
    env.write_reg(REG_TX_TIME_LO, 32'hFFFF_FFFF);
    env.write_reg(REG_TX_TIME_LO, 32'h1234_5678, 4'b0101);
    check_reg(REG_TX_TIME_LO, 32'hFF34_FF78, '1, "PSTRB 0101");
    env.write_reg(REG_RNG_RX1, 32'h0);
    env.write_reg(REG_RNG_RX1, 32'hA5C3_9617, 4'b1000);
    check_reg(REG_RNG_RX1, 32'hA500_0000, '1, "PSTRB 1000");
    env.write_reg(REG_CODE_BASE, 32'h0);
    env.write_reg(REG_CODE_BASE, 32'hDEAD_BEEF, 4'b0010);
    check_reg(REG_CODE_BASE, 32'h0000_BE00, '1, "PSTRB on the code");

    // a command register acts whatever the strobes
    env.tlm.predict_command(8'h01, env.sys_now(), "PREDICT_REQ with PSTRB 0");
    env.write_reg(REG_PREDICT_REQ, 32'h1, 4'b0000);
    env.wait_fifo_status(1, 32'hFF, 500, "PREDICT result");
    env.wait_cycles(2);

    // interrupt status, enable and the irq level
    check_reg(REG_IRQ_STATUS, (1 << IRQ_TRK_BIT) | (1 << IRQ_ERROR_BIT),
              (1 << IRQ_TRK_BIT) | (1 << IRQ_ERROR_BIT), "IRQ_STATUS after a NO_STATE result");
    env.write_reg(REG_IRQ_ENABLE, 0);
    env.wait_cycles(2);
    if (env.vprobe.irq !== 1'b0) error("irq high with IRQ_ENABLE = 0");
    env.write_reg(REG_IRQ_ENABLE, 1 << IRQ_TRK_BIT);
    env.wait_cycles(2);
    if (env.vprobe.irq !== 1'b1) error("irq low with a pending enabled tracker interrupt");
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_TRK_BIT);
    check_reg(REG_IRQ_STATUS, 1 << IRQ_ERROR_BIT, (1 << IRQ_TRK_BIT) | (1 << IRQ_ERROR_BIT),
              "IRQ_STATUS after W1C of the tracker bit");
    env.wait_cycles(2);
    if (env.vprobe.irq !== 1'b0) error("irq high after its status bit was cleared");
    env.write_reg(REG_IRQ_STATUS, 1 << IRQ_ERROR_BIT);
    check_reg(REG_IRQ_STATUS, 0, 1 << IRQ_ERROR_BIT, "IRQ_STATUS after W1C of the error bit");

    // FIFO level and pop
    check_reg(REG_FIFO_STATUS, 1, 32'h0000_03FF, "FIFO_STATUS with one entry");
    collect(1, 100, results);
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO_STATUS after the pop");
    check_reg(REG_FIFO_DATA0, 0, '1, "FIFO_DATA0 when empty");
    check_reg(REG_FIFO_DATA3, 0, '1, "FIFO_DATA3 when empty");
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO_STATUS after an empty pop");

    code_guard();
  endtask

  task rw_check(bit [11:0] addr, bit [31:0] mask);
    bit [31:0] pattern;
    bit [31:0] original;
    bit err;
    env.apb.read(addr, original, err);
    for (int i = 0; i < 3; i++) begin
      pattern = (i == 0) ? mask : (i == 1) ? 32'h0 : $urandom();
      if (addr == REG_TRK_DT_LIMIT) pattern[31] = 0;
      env.write_reg(addr, pattern);
      check_reg(addr, pattern, mask, $sformatf("RW 0x%03h", addr));
    end
    env.write_reg(addr, original);
  endtask

  task ro_check(bit [11:0] addr);
    bit [31:0] original;
    bit [31:0] reread;
    bit err;
    env.apb.read(addr, original, err);
    env.apb.write(addr, ~original, err);
    if (!err) error($sformatf("write to read-only 0x%03h gave no PSLVERR", addr));
    if (addr != REG_TIME_SNAP_LO && addr != REG_STATUS) begin
      env.apb.read(addr, reread, err);
      if (reread != original)
        error($sformatf("refused write changed 0x%03h from 0x%08h to 0x%08h", addr, original, reread
              ));
    end
  endtask

  task unmapped_check(bit [11:0] addr);
    bit [31:0] data;
    bit err;
    env.apb.read(addr, data, err);
    if (!err) error($sformatf("read of unmapped 0x%03h gave no PSLVERR", addr));
    env.apb.write(addr, 32'hFFFF_FFFF, err);
    if (!err) error($sformatf("write to unmapped 0x%03h gave no PSLVERR", addr));
  endtask

  // code writes and commits are refused while the code is in use
  task code_guard();
    bit [31:0] original;
    bit [31:0] status;
    bit err;
    longint launch;
    longint req_cycle;
    sfu_result results[$];

    env.read_reg(REG_CODE_BASE, original);

    // receiver enabled
    env.set_rx_enable(1);
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    if (!status[11]) error("STATUS code guard low with RX_ENABLE set");
    env.apb.write(REG_CODE_BASE, ~original, err);
    if (!err) error("code write with RX_ENABLE set gave no PSLVERR");
    env.apb.write(REG_CODE_COMMIT, 1, err);
    if (!err) error("code commit with RX_ENABLE set gave no PSLVERR");
    check_reg(REG_CODE_BASE, original, '1, "code after a refused write");
    env.set_rx_enable(0);
    env.wait_cycles(4);

    // TX pending
    launch = launch_time(20000, 0, 0);
    env.tlm.expect_tx(launch, 4, 8'h33, ST_TX_ABORTED, "aborted pending TX");
    env.tx_request(launch, 4, 8'h33, req_cycle);
    env.read_reg(REG_STATUS, status);
    if (!status[8] || !status[11]) error($sformatf("STATUS 0x%08h with a TX pending", status));
    env.apb.write(REG_CODE_BASE, ~original, err);
    if (!err) error("code write with a TX pending gave no PSLVERR");
    check_reg(REG_CODE_BASE, original, '1, "code after a refused write");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
    collect(1, 200, results);
    env.read_reg(REG_STATUS, status);
    if (status[8] || status[11]) error($sformatf("STATUS 0x%08h after the TX abort", status));
    env.apb.write(REG_CODE_BASE, ~original, err);
    if (err) error("code write after the guard cleared gave PSLVERR");
    check_reg(REG_CODE_BASE, ~original, '1, "code write after the guard");
  endtask
endclass

class sfu_test_tx_launch extends sfu_test_base;
  function new(sfu_env env);
    super.new("tx_launch", env);
  endfunction

  virtual task body();
    int launches;
    int symbols;
    bit lane;
    bit [5:0] fine;
    longint launch;
    longint second;
    longint req_cycle;
    sfu_launch seen;
    sfu_result results[$];

    if (!$value$plusargs("LAUNCHES=%d", launches)) launches = 32;
    env.load_code(1);
    env.set_antenna_delays(0, $urandom_range(0, 3000));

    // random launches over both lanes and the fine codes
    for (int i = 0; i < launches; i++) begin
      symbols = $urandom_range(1, 3);
      lane = i[0];
      fine = 6'((i * 37 + $urandom_range(0, 1)) % 64);
      launch = launch_time($urandom_range(100, 1500), lane, fine);
      transmit(launch, symbols, 8'(i), $sformatf("launch %0d", i));
    end

    // late: in the past, then just below any valid lead
    late_request(launch_time(-50, 1, 6'd17), 8'hA0, "late by 50 cycles");
    late_request(launch_time(0, 0, 6'd5), 8'hA1, "launch at the request cycle");
    launch = launch_time(300, 1, 6'd63);
    transmit(launch, 2, 8'hA2, "launch after a late request");
    lead_boundary();

    // busy: a second request while the first is pending
    launch = launch_time(600, 0, 6'd9);
    second = launch_time(700, 1, 6'd1);
    env.tlm.expect_tx(second, 1, 8'hB1, ST_TX_BUSY, "busy request");
    env.tlm.expect_tx(launch, 2, 8'hB0, ST_OK, "launch with a busy request behind it");
    env.tx_request(launch, 2, 8'hB0, req_cycle);
    env.tx_request(second, 1, 8'hB1, req_cycle);
    env.wait_launch(4000, seen);
    env.check_launch(seen, launch, 2, "launch with a busy request behind it");
    collect(2, 400, results);

    // abort in flight
    launch = launch_time(200, 1, 6'd40);
    env.tlm.expect_tx(launch, 3, 8'hC0, ST_TX_ABORTED, "aborted TX");
    env.tx_request(launch, 3, 8'hC0, req_cycle);
    while (env.vdac.tx_active !== 1'b1) @(env.vclk.cb);
    env.wait_cycles(env.fft_n / 2);
    env.write_reg(REG_SOFT_RESET, 1 << SRST_TX_ABORT_BIT);
    env.wait_cycles(2);
    if (env.vdac.tx_active !== 1'b0) error("DAC still active after the TX abort");
    env.wait_launch(100, seen);
    if (seen == null || !seen.aborted) error("aborted frame not seen as aborted");
    $display("the shaper model reports the aborted frame as incomplete, which is expected here");
    void'(sfu_shaper_check_frame(env.phys_of_sys(launch), 3));
    collect(1, 400, results);
    launch = launch_time(300, 0, 6'd21);
    transmit(launch, 1, 8'hC1, "launch after an abort");
  endtask

  // launch times one cycle under and exactly at the minimum lead
  task lead_boundary();
    int lead_cycles;
    longint req_cycle;
    longint start;
    longint delay;
    longint launch;
    bit [31:0] data;
    sfu_launch seen;
    sfu_result results[$];

    // minimum lead of the specification, in cycles
    if (!$value$plusargs("TX_MIN_LEAD_CYCLES=%d", lead_cycles)) lead_cycles = 8;

    // cycles from a finished access to the request pulse of a TX request issued right after it
    env.tx_request_cycles.delete();
    launch = launch_time(2000, 0, 6'd0);
    env.tlm.expect_tx(launch, 1, 8'hA3, ST_OK, "launch that times the request");
    env.read_reg(REG_ID, data);
    start = env.apb.last_access_cycle;
    env.tx_request(launch, 1, 8'hA3, req_cycle);
    env.wait_cycles(4);
    if (env.tx_request_cycles.size() != 1) begin
      error($sformatf("%0d TX request pulses for one TX_REQ write", env.tx_request_cycles.size()));
      return;
    end
    delay = env.tx_request_cycles[0] - start;
    env.wait_launch(4000, seen);
    env.check_launch(seen, launch, 1, "launch that times the request");
    collect(1, 400, results);

    // one cycle short of the lead
    env.read_reg(REG_ID, data);
    launch = env.sys_of_phys((env.apb.last_access_cycle + delay + lead_cycles - 1) * 128);
    env.tlm.expect_tx(launch, 1, 8'hA4, ST_TX_LATE, "launch one cycle under the minimum lead");
    env.tx_request(launch, 1, 8'hA4, req_cycle);
    collect(1, 400, results);
    if (sfu_shaper_pulse_count() != 0) error("a request under the minimum lead reached the DAC");

    // exactly the lead
    env.read_reg(REG_ID, data);
    launch = env.sys_of_phys((env.apb.last_access_cycle + delay + lead_cycles) * 128);
    env.tlm.expect_tx(launch, 1, 8'hA5, ST_OK, "launch at the minimum lead");
    env.tx_request(launch, 1, 8'hA5, req_cycle);
    env.wait_launch(4000, seen);
    env.check_launch(seen, launch, 1, "launch at the minimum lead");
    collect(1, 400, results);
  endtask

  task late_request(longint launch, bit [7:0] tag, string what);
    longint req_cycle;
    sfu_launch seen;
    sfu_result results[$];
    env.tlm.expect_tx(launch, 2, tag, ST_TX_LATE, what);
    env.tx_request(launch, 2, tag, req_cycle);
    collect(1, 400, results);
    env.wait_cycles(3 * env.fft_n);
    env.wait_launch(1, seen);
    if (seen != null) error($sformatf("%s: a frame was launched", what));
    if (sfu_shaper_pulse_count() != 0)
      error($sformatf("%s: %0d pulses reached the DAC", what, sfu_shaper_pulse_count()));
  endtask
endclass

class sfu_test_timebase extends sfu_test_base;
  function new(sfu_env env);
    super.new("timebase", env);
  endfunction

  virtual task body();
    longint load_value;
    longint snap_expected;
    longint old_offset;
    longint launch;
    longint load_cycle;
    longint load_delay;
    longint req_cycle;
    sfu_result jump_expect;
    sfu_expect item;
    sfu_result results[$];
    bit [31:0] low;
    bit [31:0] high;

    env.load_code();

    // load with bits 6:0 set
    load_value = {$urandom(), $urandom()} & TIME_MASK;
    load_value[6:0] = 7'h5B;
    env.write_reg(REG_TIME_LOAD_LO, load_value[31:0]);
    env.write_reg(REG_TIME_LOAD_HI, {24'h0, load_value[39:32]});
    check_reg(REG_TIME_LOAD_LO, {load_value[31:7], 7'h0}, '1, "TIME_LOAD_LO low bits");
    env.write_reg(REG_TIME_LOAD, 32'h1);
    load_cycle = env.apb.last_access_cycle;
    old_offset = env.time_offset;
    env.learn_offset();
    snap_expected = wrap40({load_value[39:7], 7'h0} - load_cycle * 128);
    load_delay = sdiff40(snap_expected, env.time_offset) / 128;
    if (sdiff40(snap_expected, env.time_offset) % 128 != 0 || load_delay < 0 || load_delay > 4)
      error($sformatf(
            "after TIME_LOAD the time is %0d units from the loaded value at the write",
            sdiff40(
                env.time_offset, snap_expected
            )
            ));
    $display("system time equals the loaded value %0d cycles after the TIME_LOAD access",
             load_delay);

    // two snapshots differ by the cycles between them
    env.read_reg(REG_TIME_SNAP_LO, low);
    load_cycle = env.apb.last_access_cycle;
    env.read_reg(REG_TIME_SNAP_HI, high);
    if ({high[7:0], low} != env.sys_of_phys(load_cycle * 128))
      error(
          $sformatf(
          "snapshot 0x%010h, expected 0x%010h", {high[7:0], low}, env.sys_of_phys(load_cycle * 128)
          ));

    // exact launches after the load
    launch = launch_time(400, 1, 6'd33);
    transmit(launch, 1, 8'h10, "launch after TIME_LOAD");

    // a wrap of 2^40 between the request and the launch
    load_value = TIME_MOD - 1500 * 128;
    env.write_reg(REG_TIME_LOAD_LO, load_value[31:0]);
    env.write_reg(REG_TIME_LOAD_HI, {24'h0, load_value[39:32]});
    env.write_reg(REG_TIME_LOAD, 32'h1);
    env.learn_offset();
    launch = launch_time(1600, 0, 6'd7);
    if (launch > env.sys_now() && env.sys_now() > 0) error("wrap test launch does not wrap");
    transmit(launch, 2, 8'h11, "launch across the wrap");

    // a load that moves the time past a pending launch: nothing is sent
    launch = launch_time(3000, 0, 6'd0);
    jump_expect = new();
    jump_expect.kind = RES_TYPE_TX;
    jump_expect.status = ST_TX_LATE;
    jump_expect.tag = 8'h13;
    jump_expect.stamp = launch;
    item = new(jump_expect, "launch passed by a time load");
    item.ignore(ENTRY_STATUS_LSB, RES_STATUS_W);
    env.tlm.push(item);
    env.tx_request(launch, 2, 8'h13, req_cycle);
    env.wait_cycles(100);
    load_value = wrap40(launch + 5000 * 128);
    env.write_reg(REG_TIME_LOAD_LO, load_value[31:0]);
    env.write_reg(REG_TIME_LOAD_HI, {24'h0, load_value[39:32]});
    env.write_reg(REG_TIME_LOAD, 32'h1);
    env.learn_offset();
    collect(1, 6000, results);
    if (results.size() == 1 && results[0].status != ST_TX_LATE && results[0].status != ST_TX_ABORTED)
      error($sformatf("launch passed by a time load ended with status %0d", results[0].status));
    env.wait_cycles(3000);
    if (env.dac.launches.size() != 0 || sfu_shaper_pulse_count() != 0)
      error("a launch passed by a time load reached the DAC");

    // the TX timestamp wraps too
    load_value = TIME_MOD - 700 * 128;
    env.write_reg(REG_TIME_LOAD_LO, load_value[31:0]);
    env.write_reg(REG_TIME_LOAD_HI, {24'h0, load_value[39:32]});
    env.write_reg(REG_TIME_LOAD, 32'h1);
    env.learn_offset();
    launch = launch_time(300, 1, 6'd50);
    transmit(launch, 3, 8'h12, "TX timestamp across the wrap");
  endtask
endclass

class sfu_test_fifo_overflow extends sfu_test_base;
  function new(sfu_env env);
    super.new("fifo_overflow", env);
  endfunction

  virtual task body();
    sfu_result results[$];
    int count;

    // one NO_STATE result per request, more than the FIFO holds
    for (int i = 0; i < env.fifo_depth + 3; i++) begin
      env.tlm.predict_command(8'h01, env.sys_now(), $sformatf("predict %0d", i));
      env.write_reg(REG_PREDICT_REQ, 32'h1);
    end
    env.wait_fifo_status(1 << 16, 1 << 16, 1000, "overflow");
    // the ranging unit takes a request every ten cycles, so the last
    // predictions arrive after the overflow is first seen
    env.wait_cycles(100);
    check_reg(REG_FIFO_STATUS, {
              15'h0, env.tlm.fifo_overflow, 6'h0, 1'b1, 1'b0, 8'(env.tlm.fifo_level)},
              32'h0001_03FF, "FIFO_STATUS when full and overflowed");
    check_reg(REG_IRQ_STATUS, 1 << IRQ_OVERFLOW_BIT, 1 << IRQ_OVERFLOW_BIT, "overflow interrupt");

    // overflow is sticky and W1C
    collect(2, 100, results);
    check_reg(REG_FIFO_STATUS, 1 << 16, 1 << 16, "overflow flag after pops");
    env.write_reg(REG_FIFO_STATUS, 1 << 16);
    check_reg(REG_FIFO_STATUS, env.fifo_depth - 2, 32'h0001_03FF, "FIFO_STATUS after W1C");

    // flush empties the FIFO
    env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
    env.tlm.flush();
    env.wait_cycles(2);
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO_STATUS after flush");

    // flush together with a full FIFO and its overflow
    for (int i = 0; i < env.fifo_depth + 1; i++) begin
      env.tlm.predict_command(8'h01, env.sys_now(), $sformatf("refill %0d", i));
      env.write_reg(REG_PREDICT_REQ, 32'h1);
    end
    env.wait_fifo_status(1 << 16, 1 << 16, 1000, "overflow on the refill");
    env.write_reg(REG_SOFT_RESET, 1 << SRST_FIFO_FLUSH_BIT);
    env.tlm.flush();
    env.wait_cycles(2);
    check_reg(REG_FIFO_STATUS, 32'h100, 32'h0001_03FF, "FIFO_STATUS after flush of a full FIFO");

    // entries come back in order after the flush
    for (int i = 0; i < 3; i++) begin
      env.tlm.predict_command(8'h01, env.sys_now(), $sformatf("after flush %0d", i));
      env.write_reg(REG_PREDICT_REQ, 32'h1);
    end
    collect(3, 200, results);
  endtask
endclass
