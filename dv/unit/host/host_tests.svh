// Directed and random tests of the host unit, included in tb_host

// reset released with an access in the same cycle
task automatic test_first_access();
  logic [31:0] data;
  rst_n = 1'b1;
  apb.read(A_ID, data);
  check_equal("ID after reset", data, 32'h5346_5501);
  if (apb.last_wait_cycles != 0) fail("wait state on the first access after reset");
endtask

task automatic test_reset_values();
  logic [31:0] data;
  read_check(A_ID, 32'h5346_5501);
  read_check(A_CONFIG_INFO, {8'(FIFO_DEPTH), 8'(ACC_WIDTH), 8'(CTRL_COUNT), 8'(LOG2N)});
  for (int k = 0; k < RW_COUNT; k++) begin
    read_check(RW_ADDR[k], RW_RESET[k], "reset value");
  end
  for (int w = 0; w < CODE_WORDS; w++) read_check(A_CODE + 12'(4 * w), 0, "code reset");
  read_check(A_STATUS, 0);
  read_check(A_IRQ_STATUS, 0);
  read_check(A_FIFO_STATUS, 32'h100);
  read_check(A_TIME_SNAP_HI, 0);
  read_check(A_RX_CFO, {{4{fe_nco_word[27]}}, fe_nco_word});
  read_check(A_RX_PEAK, {4'd0, 12'(fpd_peak_index), fpd_peak_mag});
  // write-only registers read zero, and a read requests nothing
  pulse_rx_reset.delete();
  pulse_tx_abort.delete();
  pulse_trk_clear.delete();
  pulse_code_commit.delete();
  pulse_tb_load.delete();
  pulse_tx_req.delete();
  commands.delete();
  repeat (4) begin
    read_check(A_SOFT_RESET, 0, "write-only");
    read_check(A_CODE_COMMIT, 0, "write-only");
    read_check(A_TIME_LOAD, 0, "write-only");
    read_check(A_TX_REQ, 0, "write-only");
    read_check(A_PREDICT_REQ, 0, "write-only");
  end
  wait_cycles(2);
  if (pulse_rx_reset.size() + pulse_tx_abort.size() + pulse_trk_clear.size() +
      pulse_code_commit.size() + pulse_tb_load.size() + pulse_tx_req.size() +
      commands.size() != 0) begin
    fail("a read of a write-only register issued a request");
  end
  check_equal("cfg_dc_shift", cfg_dc_shift, 10);
  check_equal("cfg_gain", cfg_gain, 8'h40);
  check_equal("cfg_guard", cfg_guard, FFT_N / 8);
  check_equal("cfg_search_back", cfg_search_back, FFT_N / 8);
  check_equal("cfg_trk_dt_limit", cfg_trk_dt_limit, 50_000_000);
  check_equal("host_code", host_code, 0);
endtask

// expected register values, kept by the tests
logic [31:0] expect_reg [  RW_COUNT];
logic [31:0] expect_code[CODE_WORDS];

task automatic load_expected_reset();
  for (int k = 0; k < RW_COUNT; k++) expect_reg[k] = RW_RESET[k];
  for (int w = 0; w < CODE_WORDS; w++) expect_code[w] = 0;
endtask

function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
  return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
endfunction

// configuration outputs follow the fields of the written registers
task automatic check_cfg_outputs();
  check_equal("cfg_rx_enable", cfg_rx_enable, expect_reg[0][0]);
  check_equal("cfg_cir_capture", cfg_cir_capture, expect_reg[0][1]);
  check_equal("cfg_dc_shift", cfg_dc_shift, expect_reg[2][3:0]);
  check_equal("cfg_gain", cfg_gain, expect_reg[2][15:8]);
  check_equal("cfg_det_factor", cfg_det_factor, expect_reg[3][7:0]);
  check_equal("cfg_det_symbols", cfg_det_symbols, expect_reg[3][11:8]);
  check_equal("cfg_cfo_symbols", cfg_cfo_symbols, expect_reg[3][15:12]);
  check_equal("cfg_drift_ratio", cfg_drift_ratio, expect_reg[3][31:16]);
  check_equal("cfg_acc_symbols", cfg_acc_symbols, expect_reg[4][10:0]);
  check_equal("cfg_min_acc", cfg_min_acc, expect_reg[4][26:16]);
  check_equal("cfg_marker_frac", cfg_marker_frac, expect_reg[5][7:0]);
  check_equal("cfg_guard", cfg_guard, expect_reg[5][16+:LOG2N]);
  check_equal("cfg_noise_factor", cfg_noise_factor, expect_reg[6][7:0]);
  check_equal("cfg_peak_frac", cfg_peak_frac, expect_reg[6][15:8]);
  check_equal("cfg_search_back", cfg_search_back, expect_reg[6][16+:LOG2N]);
  check_equal("cfg_ant_delay_rx", cfg_ant_delay_rx, expect_reg[7][15:0]);
  check_equal("cfg_ant_delay_tx", cfg_ant_delay_tx, expect_reg[7][31:16]);
  check_equal("cfg_turnaround", cfg_turnaround, expect_reg[8][15:0]);
  check_equal("host_rx_tag_value", host_rx_tag_value, expect_reg[9][7:0]);
  check_equal("host_tb_load_value", host_tb_load_value, {expect_reg[11][7:0], expect_reg[10][31:7]
              });
  check_equal("host_tx_time", host_tx_time, {expect_reg[13][7:0], expect_reg[12]});
  check_equal("cfg_trk_alpha", cfg_trk_alpha, expect_reg[14][15:0]);
  check_equal("cfg_trk_beta", cfg_trk_beta, expect_reg[15][15:0]);
  check_equal("cfg_trk_dt_limit", cfg_trk_dt_limit, expect_reg[16]);
  for (int w = 0; w < CODE_WORDS; w++) begin
    check_equal($sformatf("host_code word %0d", w), host_code[w*32+:32], expect_code[w]);
  end
endtask

task automatic check_all_registers();
  for (int k = 0; k < RW_COUNT - 1; k++) read_check(RW_ADDR[k], expect_reg[k]);
  for (int w = 0; w < CODE_WORDS; w++) read_check(A_CODE + 12'(4 * w), expect_code[w]);
  check_cfg_outputs();
endtask

// random writes with random strobes to every RW register and the code
task automatic test_read_write();
  logic [31:0] value;
  logic [3:0] strobe;
  int k;
  int w;
  load_expected_reset();
  for (int round = 0; round < 400; round++) begin
    k = $urandom % RW_COUNT;
    value = $urandom;
    strobe = (round < 60) ? 4'hF : 4'($urandom);
    if (RW_ADDR[k] == A_CTRL) value[0] = 1'b0;
    if (RW_ADDR[k] == A_IRQ_ENABLE) value[5] = 1'b0;
    if (RW_ADDR[k] == A_CODE) begin
      w = $urandom % CODE_WORDS;
      write_expect(A_CODE + 12'(4 * w), value, 0, strobe);
      expect_code[w] = (expect_code[w] & ~strobe_mask(strobe)) | (value & strobe_mask(strobe));
    end else begin
      write_expect(RW_ADDR[k], value, 0, strobe);
      expect_reg[k] = (expect_reg[k] & ~strobe_mask(strobe)) |
          (value & strobe_mask(strobe) & RW_MASK[k]);
    end
    if (round % 50 == 49) check_all_registers();
  end
  check_all_registers();
endtask

// unmapped addresses and writes to read-only registers change nothing
task automatic test_errors();
  logic [11:0] unmapped[$] = '{
      12'h01C,
      12'h044,
      12'h04C,
      12'h064,
      12'h07C,
      12'h098,
      12'h0B4,
      12'h0D4,
      12'h0E8,
      12'h100,
      12'h3FC,
      12'h7FC,
      12'hFFC
  };
  logic [11:0] read_only[$] = '{
      A_ID,
      A_CONFIG_INFO,
      A_STATUS,
      A_TIME_SNAP_LO,
      A_TIME_SNAP_HI,
      A_FIFO_DATA0,
      A_FIFO_DATA0 + 12'h4,
      A_FIFO_DATA0 + 12'h8,
      A_FIFO_DATA3,
      A_RX_PEAK,
      A_RX_CFO
  };
  logic [31:0] data;
  int pulses;
  unmapped.push_back(A_CODE + 12'(4 * CODE_WORDS));
  pulses = pulse_rx_reset.size() + pulse_code_commit.size() + pulse_tx_req.size();
  foreach (unmapped[k]) begin
    apb.read(unmapped[k], data);
    if (!apb.last_error) fail($sformatf("read of unmapped 0x%03h: no pslverr", unmapped[k]));
    write_expect(unmapped[k], $urandom, 1);
  end
  foreach (read_only[k]) begin
    write_expect(read_only[k], 32'hFFFF_FFFF, 1);
  end
  check_all_registers();
  read_check(A_FIFO_STATUS, 32'h100);
  if (pulses != pulse_rx_reset.size() + pulse_code_commit.size() + pulse_tx_req.size()) begin
    fail("a refused write issued a request");
  end
endtask

// each request pulse is high for exactly the cycle after the completing access
task automatic expect_pulse(ref int unsigned pulses[$], input string what);
  wait_cycles(2);
  if (pulses.size() != 1) begin
    fail($sformatf("%s: %0d pulses", what, pulses.size()));
  end else if (pulses[0] != apb.last_done_cycle + 1) begin
    fail($sformatf(
         "%s: pulse in cycle %0d, access done in %0d", what, pulses[0], apb.last_done_cycle));
  end
  pulses.delete();
endtask

task automatic test_pulses();
  pulse_rx_reset.delete();
  pulse_tx_abort.delete();
  pulse_trk_clear.delete();
  pulse_code_commit.delete();
  pulse_tb_load.delete();
  pulse_rx_tag_load.delete();
  pulse_tx_req.delete();

  // soft resets act on any write, whatever the strobes
  apb.write(A_SOFT_RESET, 32'h0000_0001, 4'h0);
  expect_pulse(pulse_rx_reset, "receive-path reset");
  apb.write(A_SOFT_RESET, 32'h0000_0002, 4'h0);
  expect_pulse(pulse_tx_abort, "TX abort");
  for (int c = 0; c < CTRL_COUNT; c++) begin
    apb.write(A_SOFT_RESET, 32'h100 << c);
    expect_pulse(pulse_trk_clear, "tracker clear");
    check_equal("tracker clear mask", last_trk_clear, 1 << c);
  end
  apb.write(A_SOFT_RESET, 32'h0000_FF03);
  wait_cycles(2);
  check_equal("all soft resets", {
              pulse_rx_reset.size(), pulse_tx_abort.size(), pulse_trk_clear.size()}, {
              32'd1, 32'd1, 32'd1});
  check_equal("all tracker clears", last_trk_clear, {CTRL_COUNT{1'b1}});
  pulse_rx_reset.delete();
  pulse_tx_abort.delete();
  pulse_trk_clear.delete();

  // timebase load from the two load registers
  apb.write(A_TIME_LOAD_LO, 32'hDEAD_BEEF);
  apb.write(A_TIME_LOAD_HI, 32'h0000_00A5);
  read_check(A_TIME_LOAD_LO, 32'hDEAD_BE80);
  apb.write(A_TIME_LOAD, 32'h0, 4'h0);
  expect_pulse(pulse_tb_load, "timebase load");
  check_equal("timebase load value", last_tb_load_value, {8'hA5, 25'(32'hDEAD_BEEF >> 7)});

  // code commit with the guard clear
  apb.write(A_CODE_COMMIT, 32'h0, 4'h1);
  expect_pulse(pulse_code_commit, "code commit");

  // RX tag load
  apb.write(A_RX_TAG, 32'h0000_005A);
  expect_pulse(pulse_rx_tag_load, "RX tag load");
  check_equal("RX tag value", last_rx_tag_value, 8'h5A);
  read_check(A_RX_TAG, 32'h5A);

  // TX request with the launch time of the time registers
  apb.write(A_TX_TIME_LO, 32'h1234_5680);
  apb.write(A_TX_TIME_HI, 32'h0000_0077);
  apb.write(A_TX_REQ, 32'h00C3_0400, 4'h2);
  expect_pulse(pulse_tx_req, "TX request");
  check_equal("TX time", last_tx_time, 40'h77_1234_5680);
  check_equal("TX symbols", last_tx_symbols, 11'h400);
  check_equal("TX tag", last_tx_tag, 8'hC3);
  expect_reg[9]  = 32'h5A;
  expect_reg[10] = 32'hDEAD_BE80;
  expect_reg[11] = 32'hA5;
  expect_reg[12] = 32'h1234_5680;
  expect_reg[13] = 32'h77;
endtask

// a snapshot read returns the time of its own access cycle
task automatic test_time_snapshot();
  logic [31:0] data;
  logic [39:0] when;
  for (int k = 0; k < 40; k++) begin
    wait_cycles($urandom % 3000);
    apb.read(A_TIME_SNAP_LO, data);
    when = time_at(apb.last_done_cycle);
    check_equal("TIME_SNAP_LO", data, when[31:0]);
    read_check(A_TIME_SNAP_HI, when[39:32], "TIME_SNAP_HI");
  end
endtask

// every source of the code guard refuses code writes and commits
task automatic guard_case(int source);
  logic [31:0] data;
  int w;
  case (source)
    0: begin
      apb.write(A_CTRL, 32'h1);
      expect_reg[0] = 32'h1;
    end
    1: acq_busy = 1'b1;
    2: fft_busy = 1'b1;
    3: fpd_busy = 1'b1;
    4: fft_spectrum_busy = 1'b1;
    5: tsu_tx_pending = 1'b1;
    6: tsu_tx_active = 1'b1;
    default: ;
  endcase
  wait_cycles(1);
  apb.read(A_STATUS, data);
  if (!data[11]) fail($sformatf("guard source %0d: STATUS code guard clear", source));
  w = $urandom % CODE_WORDS;
  write_expect(A_CODE + 12'(4 * w), ~expect_code[w], 1);
  write_expect(A_CODE_COMMIT, 0, 1);
  wait_cycles(2);
  if (pulse_code_commit.size() != 0) fail("commit under the guard");
  check_cfg_outputs();
  read_check(A_CODE + 12'(4 * w), expect_code[w], "code under the guard");
  case (source)
    0: begin
      apb.write(A_CTRL, 32'h0);
      expect_reg[0] = 32'h0;
    end
    default: status_idle();
  endcase
  wait_cycles(1);
  read_check(A_STATUS, 0);
  write_expect(A_CODE + 12'(4 * w), ~expect_code[w], 0);
  expect_code[w] = ~expect_code[w];
  write_expect(A_CODE_COMMIT, 0, 0);
  expect_pulse(pulse_code_commit, "code commit after the guard");
endtask

task automatic test_code_guard();
  for (int source = 0; source < 7; source++) guard_case(source);

  // the other status bits
  acq_state = 3'd5;
  trk_busy  = 1'b1;
  wait_cycles(1);
  read_check(A_STATUS, 32'h405, "acquisition state and tracker busy");
  status_idle();
  acq_busy = 1'b1;
  fft_busy = 1'b1;
  fft_spectrum_busy = 1'b1;
  fpd_busy = 1'b1;
  tsu_tx_pending = 1'b1;
  tsu_tx_active = 1'b1;
  wait_cycles(1);
  read_check(A_STATUS, 32'hB78, "busy bits");
  status_idle();
  wait_cycles(1);
endtask

// command payload, presentation time, stalls and issue latency
int ready_mode;
always @(negedge clk) begin
  case (ready_mode)
    1: rng_cmd_ready <= ($urandom % 4) == 0;
    2: rng_cmd_ready <= 1'b0;
    default: rng_cmd_ready <= 1'b1;
  endcase
end

task automatic check_command(command_t command, logic kind, logic [2:0] ctrl,
                             logic [CTRL_COUNT-1:0] mask, logic [31:0] tags, logic [39:0] rx1,
                             logic [39:0] tx2, logic [39:0] rx3, logic [39:0] tp);
  check_equal("command type", command.kind, kind);
  check_equal("command tp", command.tp, tp);
  if (kind == 1'b0) begin
    check_equal("command controller", command.ctrl, ctrl);
    check_equal("command tags", {command.final_tag, command.reply, command.poll}, tags[31:8]);
    check_equal("command rx1", command.rx1, rx1);
    check_equal("command tx2", command.tx2, tx2);
    check_equal("command rx3", command.rx3, rx3);
  end else begin
    check_equal("command mask", command.mask, mask);
  end
  if (command.cycle != apb.last_done_cycle) begin
    fail($sformatf(
         "command taken in cycle %0d, access done in %0d", command.cycle, apb.last_done_cycle));
  end
  if (command.rise > apb.last_setup_cycle + 2) begin
    fail($sformatf(
         "command valid in cycle %0d, write set up in %0d", command.rise, apb.last_setup_cycle));
  end
endtask

task automatic test_commands();
  logic [31:0] cmd;
  logic [31:0] rx1;
  logic [31:0] tx2;
  logic [31:0] rx3;
  logic [31:0] hi;
  logic [31:0] value;
  logic [3:0] strobe;
  logic [39:0] tp;
  logic [CTRL_COUNT-1:0] mask;
  int hold;
  commands.delete();
  tp = {expect_reg[18][7:0], 32'h0};
  for (int round = 0; round < 60; round++) begin
    // a new presentation time now and then
    if (round % 5 == 0) begin
      value = $urandom;
      apb.write(A_PRES_TIME_LO, value);
      expect_reg[17] = value;
      value = $urandom;
      apb.write(A_PRES_TIME_HI, value);
      expect_reg[18] = value & 32'hFF;
      tp = {value[7:0], expect_reg[17]};
    end
    ready_mode = round % 3;
    if (round % 2 == 0) begin
      cmd = $urandom;
      rx1 = $urandom;
      tx2 = $urandom;
      rx3 = $urandom;
      hi = $urandom;
      strobe = $urandom;
      apb.write(A_RNG_CMD, cmd);
      apb.write(A_RNG_RX1, rx1);
      apb.write(A_RNG_TX2, tx2);
      apb.write(A_RNG_RX3, rx3);
      expect_reg[19] = cmd & 32'hFFFF_FF07;
      expect_reg[20] = rx1;
      expect_reg[21] = tx2;
      expect_reg[22] = rx3;
      expect_reg[23] = (expect_reg[23] & ~strobe_mask(strobe)) |
          (hi & strobe_mask(strobe) & 32'hFF_FFFF);
      hold = $urandom % 12;
      fork
        apb.write(A_RNG_HI, hi, strobe);
        begin
          wait_cycles(hold);
          if (ready_mode == 2) ready_mode = 0;
        end
      join
      wait_cycles(1);
      if (commands.size() != 1) begin
        fail($sformatf("%0d commands for one RNG_HI write", commands.size()));
      end else begin
        check_command(commands[0], 1'b0, cmd[2:0], 0, cmd, {expect_reg[23][7:0], rx1}, {
                      expect_reg[23][15:8], tx2}, {expect_reg[23][23:16], rx3}, tp);
      end
    end else begin
      mask = CTRL_COUNT'($urandom);
      hold = $urandom % 12;
      fork
        apb.write(A_PREDICT_REQ, 32'(mask), 4'h0);
        begin
          wait_cycles(hold);
          if (ready_mode == 2) ready_mode = 0;
        end
      join
      wait_cycles(1);
      if (commands.size() != 1) begin
        fail($sformatf("%0d commands for one PREDICT_REQ write", commands.size()));
      end else begin
        check_command(commands[0], 1'b1, 0, mask, 0, 0, 0, 0, tp);
      end
    end
    commands.delete();
    // a lone LO write leaves the presentation time alone
    if (round % 5 == 2) begin
      value = $urandom;
      apb.write(A_PRES_TIME_LO, value);
      expect_reg[17] = value;
    end
  end
  ready_mode = 0;
  check_all_registers();
endtask

// read the whole FIFO through the window, the model checks every word
task automatic drain_fifo();
  logic [31:0] data;
  int guard;
  guard = 0;
  apb.read(A_FIFO_STATUS, data);
  while (data[7:0] != 0 && guard < 2 * FIFO_DEPTH) begin
    for (int word = 0; word < 4; word++) apb.read(A_FIFO_DATA0 + 12'(4 * word), data);
    apb.read(A_FIFO_STATUS, data);
    guard++;
  end
endtask

task automatic push_cycle(bit rx, bit tx, bit trk);
  logic [127:0] entries[3];
  push(rx, tx, trk, entries);
  @(negedge bus.clk);
  push_idle();
endtask

task automatic test_fifo_directed();
  logic [ 31:0] data;
  logic [127:0] entries[3];

  // three producers in one cycle enter in order
  push_cycle(1, 1, 1);
  read_check(A_FIFO_STATUS, 32'h3);
  drain_fifo();

  // an empty FIFO reads zero and pops nothing
  read_check(A_FIFO_DATA3, 0);
  read_check(A_FIFO_STATUS, 32'h100);

  // fill, then overflow with one slot free
  for (int k = 0; k < FIFO_DEPTH - 1; k++) push_cycle(0, k % 2, (k + 1) % 2);
  read_check(A_FIFO_STATUS, FIFO_DEPTH - 1);
  push_cycle(1, 1, 1);
  read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
  if (model_drops != 2) fail($sformatf("%0d drops, expected 2", model_drops));

  // a pop frees its slot for a push of the same cycle
  fork
    apb.read(A_FIFO_DATA3, data);
    begin
      @(negedge bus.clk);
      push(0, 1, 0, entries);
      @(negedge bus.clk);
      push_idle();
    end
  join
  read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
  if (model_drops != 2) fail("a push dropped beside a pop");

  // overflow clears only with its strobe
  write_expect(A_FIFO_STATUS, 32'h1_0000, 0, 4'h3);
  read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
  write_expect(A_FIFO_STATUS, 32'h1_0000, 0, 4'h4);
  read_check(A_FIFO_STATUS, 32'h0200 | FIFO_DEPTH);

  // a flush acts before the pushes of its cycle
  push_cycle(1, 0, 0);
  read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
  apb.write(A_SOFT_RESET, 32'h4);
  push(1, 1, 0, entries);
  @(negedge bus.clk);
  push_idle();
  read_check(A_FIFO_STATUS, 32'h2, "pushes kept beside a flush");
  drain_fifo();
  model_drops = 0;
endtask

// one free slot at every pointer position
task automatic test_fifo_one_slot();
  logic [ 31:0] data;
  logic [127:0] entries[3];
  push_errors = 0;
  for (int offset = 0; offset < FIFO_DEPTH; offset++) begin
    push_cycle(0, 0, 1);
    drain_fifo();

    // three results in one cycle keep RX
    for (int k = 0; k < FIFO_DEPTH - 1; k++) push_cycle(0, 1, 0);
    apb.write(A_IRQ_STATUS, 32'h7F);
    model_drops = 0;
    push_cycle(1, 1, 1);
    read_check(A_IRQ_STATUS, 32'h11, "RX kept in the last slot");
    read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
    if (model_drops != 2)
      fail($sformatf("%0d drops at offset %0d, expected 2", model_drops, offset));
    drain_fifo();
    apb.write(A_FIFO_STATUS, 32'h1_0000);
  end

  // An RX result one cycle behind the other two finds the FIFO full.
  for (int k = 0; k < FIFO_DEPTH - 1; k++) push_cycle(0, 0, 1);
  apb.write(A_IRQ_STATUS, 32'h7F);
  model_drops = 0;
  push(0, 1, 1, entries);
  @(negedge bus.clk);
  push(1, 0, 0, entries);
  @(negedge bus.clk);
  push_idle();
  read_check(A_IRQ_STATUS, 32'h12, "RX dropped a cycle late");
  if (model_drops != 2) fail($sformatf("%0d drops with RX late, expected 2", model_drops));
  drain_fifo();
  apb.write(A_FIFO_STATUS, 32'h1_0000);

  // a pop beside three results keeps RX and TX
  for (int k = 0; k < FIFO_DEPTH - 1; k++) push_cycle(0, 0, 1);
  apb.write(A_IRQ_STATUS, 32'h7F);
  model_drops = 0;
  fork
    apb.read(A_FIFO_DATA3, data);
    begin
      @(negedge bus.clk);
      push(1, 1, 1, entries);
      @(negedge bus.clk);
      push_idle();
    end
  join
  read_check(A_IRQ_STATUS, 32'h13, "RX and TX kept beside a pop");
  read_check(A_FIFO_STATUS, 32'h1_0200 | FIFO_DEPTH);
  if (model_drops != 1) fail($sformatf("%0d drops beside a pop, expected 1", model_drops));
  drain_fifo();
  apb.write(A_FIFO_STATUS, 32'h1_0000);
  apb.write(A_IRQ_STATUS, 32'h7F);
  model_drops = 0;
  push_errors = 1;
endtask

// random traffic from three producers, driven by a thread of the test
bit random_pushes;
int push_percent;

task automatic start_random_pushes(int percent);
  push_percent  = percent;
  random_pushes = 1;
  fork
    begin
      logic [127:0] entries[3];
      while (random_pushes) begin
        push(($urandom % 100) < push_percent, ($urandom % 100) < push_percent,
             ($urandom % 100) < push_percent, entries);
        @(negedge bus.clk);
      end
      push_idle();
    end
  join_none
endtask

task automatic stop_random_pushes();
  random_pushes = 0;
  @(negedge bus.clk);
  #1;
endtask

task automatic test_fifo_random();
  logic [31:0] data;
  int choice;
  start_random_pushes(2);
  for (int phase = 0; phase < 3; phase++) begin
    push_percent = (phase == 0) ? 2 : (phase == 1) ? 10 : 40;
    for (int k = 0; k < 400; k++) begin
      choice = $urandom % 100;
      if (choice < 50) apb.read(A_FIFO_DATA0 + 12'(4 * ($urandom % 4)), data);
      else if (choice < 70) apb.read(A_FIFO_STATUS, data);
      else if (choice < 80) apb.read(A_IRQ_STATUS, data);
      else if (choice < 88) apb.write(A_IRQ_STATUS, $urandom);
      else if (choice < 93) apb.write(A_FIFO_STATUS, $urandom);
      else if (choice < 96) apb.write(A_SOFT_RESET, 32'h4);
      else wait_cycles($urandom % 8);
    end
  end
  stop_random_pushes();
  drain_fifo();
  apb.write(A_FIFO_STATUS, 32'h1_0000);
  apb.write(A_IRQ_STATUS, 32'h7F);
endtask

// interrupt status, enables and the level output
task automatic test_irq();
  logic [ 31:0] data;
  logic [127:0] entries[3];
  push_errors = 0;
  apb.write(A_IRQ_ENABLE, 32'h5F);
  expect_reg[1] = 32'h5F;
  push_cycle(1, 0, 0);
  wait_cycles(1);
  if (!irq) fail("irq low with an enabled status bit");
  read_check(A_IRQ_STATUS, 32'h1);

  // a set and a clear of the same bit in one cycle leave it set
  fork
    apb.write(A_IRQ_STATUS, 32'h1);
    begin
      @(negedge bus.clk);
      push(1, 0, 0, entries);
      @(negedge bus.clk);
      push_idle();
    end
  join
  read_check(A_IRQ_STATUS, 32'h1, "set beside clear");
  apb.write(A_IRQ_STATUS, 32'h1);
  read_check(A_IRQ_STATUS, 32'h0);
  wait_cycles(1);
  if (irq) fail("irq high with no status bit");

  // masked bits hold status but not the output
  apb.write(A_IRQ_ENABLE, 32'h0);
  expect_reg[1] = 32'h0;
  push_cycle(0, 1, 1);
  wait_cycles(1);
  if (irq) fail("irq high with every bit masked");
  apb.write(A_IRQ_ENABLE, 32'h2);
  expect_reg[1] = 32'h2;
  wait_cycles(1);
  if (!irq) fail("irq low after enabling a set bit");

  // the code spectrum interrupt is the falling edge of its busy flag
  fft_spectrum_busy = 1'b1;
  wait_cycles(5);
  read_check(A_IRQ_STATUS, 32'h6);
  fft_spectrum_busy = 1'b0;
  wait_cycles(2);
  read_check(A_IRQ_STATUS, 32'h46);
  apb.write(A_IRQ_STATUS, 32'h7F);
  apb.write(A_IRQ_ENABLE, 32'h0);
  expect_reg[1] = 32'h0;
  drain_fifo();
  push_errors = 1;
endtask

// CIR readout
task automatic start_packet(int unsigned seed, logic [7:0] tag, logic [3:0] status,
                            logic [4:0] scale, logic sat, bit cir = 1);
  logic [127:0] entry;
  entry = {$urandom, $urandom, $urandom, $urandom};
  entry[3:0] = 4'd1;
  entry[7:4] = status;
  entry[15:8] = tag;
  // accumulator saturation flag, odd seeds set it
  entry[19] = seed[0];
  frame_seed = seed;
  fft_cir_scale = scale;
  fft_cir_sat = sat;
  tsu_rx_result_valid = 1'b1;
  tsu_rx_result_cir = cir;
  tsu_rx_result_entry = entry;
  @(negedge bus.clk);
  push_idle();
  fft_cir_scale = $urandom;
  fft_cir_sat   = $urandom;
endtask

task automatic wait_packet_end(int limit = 20000);
  int waited;
  waited = 0;
  while (waited < limit && (beats.size() == 0 || !beats[$].last)) begin
    @(negedge bus.clk);
    waited++;
  end
  if (waited >= limit) fail("packet did not end");
endtask

task automatic test_readout();
  logic [31:0] data;
  bit truncated;
  int cut_at;
  int unsigned started;
  int unsigned released;
  apb.write(A_CTRL, 32'h2);
  expect_reg[0] = 32'h2;
  apb.write(A_IRQ_STATUS, 32'h7F);
  beats.delete();

  // full packets at several backpressure levels
  for (int k = 0; k < 3; k++) begin
    ready_percent = (k == 0) ? 100 : (k == 1) ? 70 : 20;
    read_count = 0;
    start_packet(100 + k, 8'(k + 3), (k == 2) ? 4'd5 : 4'd0, 5'(k + 9), k[0]);
    wait_cycles(2);
    apb.read(A_STATUS, data);
    if (!data[7] || !data[11]) fail("readout not in STATUS or code guard");
    started = cycle;
    while (host_readout_busy) @(negedge bus.clk);
    released = cycle;
    wait_packet_end();
    if (k == 0) begin
      $display("readout at full rate: last beat %0d cycles after the start, %0d after release",
               cycle - started, cycle - released);
    end
    check_packet(100 + k, 8'(k + 3), (k == 2) ? 4'd5 : 4'd0, 5'(k + 9), k[0], truncated);
    if (truncated) fail("packet truncated without a request");
    if (read_count != FFT_N / 16) fail($sformatf("%0d group reads", read_count));
    if (host_readout_busy) fail("memory still held after the packet");
    wait_cycles(2);
    read_check(A_STATUS, 0, "idle after the packet");
  end
  read_check(A_IRQ_STATUS, 32'h9, "no truncation interrupt");

  // the engine asks for its memory in mid-packet
  for (int k = 0; k < 24; k++) begin
    ready_percent = 20 + $urandom % 81;
    start_packet(200 + k, 8'(20 + k), 4'd0, 5'd4, 1'b0);
    cut_at = (k < 2) ? k : $urandom % (FFT_N / 2 - 24);
    while (beats.size() < cut_at) @(negedge bus.clk);
    wait_cycles($urandom % 11);
    // every third cut comes from an engine that took the memory unasked
    if (k % 3 == 2) fft_busy = 1'b1;
    else fft_mem_request = 1'b1;
    @(negedge bus.clk);
    #1;
    if (host_readout_busy) fail("memory held after a request");
    read_after_release = 0;
    wait_cycles(20);
    fft_mem_request = 1'b0;
    fft_busy = 1'b0;
    wait_packet_end();
    check_packet(200 + k, 8'(20 + k), 4'd0, 5'd4, 1'b0, truncated);
    if (truncated != packet_cut) begin
      fail($sformatf("truncated %0d, memory held at the request %0d", truncated, packet_cut));
    end
    if (k == 0 && !truncated) fail("request at the start did not truncate the packet");
    if (read_after_release != 0) fail("memory read after the request");
    apb.read(A_IRQ_STATUS, data);
    if (data[5] != truncated) fail("truncation interrupt disagrees with the packet");
    apb.write(A_IRQ_STATUS, 32'h7F);
  end

  // a receive-path reset truncates too
  ready_percent = 50;
  start_packet(300, 8'h44, 4'd0, 5'd1, 1'b1);
  while (beats.size() < 30) @(negedge bus.clk);
  apb.write(A_SOFT_RESET, 32'h1);
  wait_packet_end();
  check_packet(300, 8'h44, 4'd0, 5'd1, 1'b1, truncated);
  if (!truncated) fail("receive-path reset did not truncate the packet");

  // a packet that starts under a pending request is header and truncation
  fft_mem_request = 1'b1;
  start_packet(301, 8'h45, 4'd5, 5'd2, 1'b0);
  wait_packet_end();
  fft_mem_request = 1'b0;
  check_packet(301, 8'h45, 4'd5, 5'd2, 1'b0, truncated);
  if (!truncated) fail("packet started under a request was not truncated");

  // the same when the engine is already busy
  fft_busy = 1'b1;
  start_packet(304, 8'h48, 4'd0, 5'd2, 1'b1);
  wait_packet_end();
  fft_busy = 1'b0;
  check_packet(304, 8'h48, 4'd0, 5'd2, 1'b1, truncated);
  if (!truncated) fail("packet started beside a busy engine was not truncated");

  // no packet without a CIR or without capture
  start_packet(302, 8'h46, 4'd1, 5'd2, 1'b0, 0);
  apb.write(A_CTRL, 32'h0);
  start_packet(303, 8'h47, 4'd0, 5'd2, 1'b0, 1);
  wait_cycles(50);
  if (beats.size() != 0) fail("packet without CIR or capture");
  apb.write(A_CTRL, 32'h2);

  // a second RX result while the first packet still drains is queued
  ready_percent = 100;
  start_packet(400, 8'h50, 4'd0, 5'd3, 1'b0);
  while (host_readout_busy) @(negedge bus.clk);
  ready_percent = 0;
  wait_cycles(30);
  start_packet(401, 8'h51, 4'd0, 5'd6, 1'b1);
  wait_cycles(5);
  if (!host_readout_busy) fail("queued packet does not hold the memory");
  wait_cycles(100);
  ready_percent = 80;
  wait_packet_end();
  check_packet(400, 8'h50, 4'd0, 5'd3, 1'b0, truncated);
  wait_packet_end();
  check_packet(401, 8'h51, 4'd0, 5'd6, 1'b1, truncated);
  if (truncated) fail("queued packet truncated");

  apb.write(A_CTRL, 32'h0);
  expect_reg[0] = 32'h0;
  apb.write(A_IRQ_STATUS, 32'h7F);
  drain_fifo();
  ready_percent = 100;
endtask

// reset in mid-traffic, then an access in the first cycle after it
task automatic test_reset_in_traffic();
  apb.write(A_CTRL, 32'h2);
  ready_percent = 40;
  start_packet(500, 8'h60, 4'd0, 5'd3, 1'b0);
  for (int k = 0; k < 5; k++) push_cycle(1, 1, 1);
  start_random_pushes(20);
  wait_cycles(60);
  stop_random_pushes();
  apply_reset(3);
  beats.delete();
  test_first_access();
  load_expected_reset();
  test_reset_values();
  wait_cycles(20);
  if (beats.size() != 0) fail("stream beats after reset");
  ready_percent = 100;
endtask

task automatic run_all();
  test_first_access();
  test_reset_values();
  test_read_write();
  test_errors();
  test_pulses();
  test_time_snapshot();
  test_code_guard();
  test_commands();
  test_fifo_directed();
  test_fifo_one_slot();
  test_fifo_random();
  test_irq();
  test_readout();
  test_reset_in_traffic();
endtask
