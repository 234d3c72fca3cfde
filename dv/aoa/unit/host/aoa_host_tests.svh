// Directed and random tests of the angle-of-arrival host, included in tb_aoa_host

// reset released in the cycle of a setup phase: the access that follows
// gets no wait state
task automatic test_first_access();
  logic [31:0] data;
  rst_n = 1'b1;
  apb.read(A_ID, data);
  check_equal("ID after reset", data, 32'h5346_4101);
  if (apb.last_wait_cycles != 0) fail("wait state on the first access after reset");
endtask

// an access phase in the first cycle after reset waits one cycle
task automatic test_access_in_reset_release();
  apply_reset(3);
  bus.psel = 1'b1;
  bus.penable = 1'b0;
  bus.pwrite = 1'b0;
  bus.paddr = A_CONFIG_INFO;
  @(negedge clk);
  rst_n = 1'b1;
  bus.penable = 1'b1;
  #1;
  if (bus.pready !== 1'b0) fail("pready high in the first cycle after reset");
  @(negedge clk);
  #1;
  if (bus.pready !== 1'b1) fail("pready low in the second cycle after reset");
  if (bus.pslverr !== 1'b0) fail("pslverr on the access after reset");
  @(negedge clk);
  apb.idle();
endtask

task automatic test_reset_values();
  logic [31:0] info;
  info = {4'd0, 4'(MULTIPLIERS), 8'(FIFO_DEPTH), 8'(WINDOW), 8'(LOG2N)};
  read_check(A_ID, 32'h5346_4101);
  read_check(A_CONFIG_INFO, info);
  read_check(A_CTRL, 32'h0);
  read_check(A_STATUS, 32'h0);
  read_check(A_IRQ_STATUS, 32'h0);
  read_check(A_IRQ_ENABLE, 32'h0);
  read_check(A_FE_CFG, 32'hA);
  read_check(A_ACQ_CFG0, 32'h2762_8340);
  read_check(A_ACQ_CFG1, 32'h0001_0080);
  read_check(A_ANGLE_CFG, 32'h0000_2040);
  read_check(A_SPAN, 32'h7FFF_8000);
  read_check(A_OFFSET, 32'h0);
  read_check(A_TAG, 32'h0);
  read_check(A_CAL_CFG, 32'h0);
  read_check(A_CAL_STATUS, 32'h0);
  read_check(A_TIME_LOAD_LO, 32'h0);
  read_check(A_TIME_LOAD_HI, 32'h0);
  read_check(A_TIME_SNAP_HI, 32'h0);
  read_check(A_FIFO_STATUS, 32'h100);
  for (int k = 0; k < 10; k++) read_check(A_FIFO_DATA0 + 12'(4 * k), 32'h0, "empty FIFO");
  for (int k = 0; k < 65; k++) read_check(A_TABLE + 12'(4 * k), 32'h0, "table reset");
  for (int w = 0; w < CODE_WORDS; w++) read_check(A_CODE + 12'(4 * w), 32'h0, "code reset");
  // write-only registers read zero, and a read requests nothing
  read_check(A_SOFT_RESET, 32'h0, "write-only");
  read_check(A_CAL_CTRL, 32'h0, "write-only");
  read_check(A_TIME_LOAD, 32'h0, "write-only");
  check_equal("cfg_det_symbols", cfg_det_symbols, 3);
  check_equal("cfg_cfo_symbols", cfg_cfo_symbols, 8);
  check_equal("cfg_min_symbols", cfg_min_symbols, 1);
  check_equal("cfg_span_lo", cfg_span_lo, 16'h8000);
  check_equal("cfg_span_hi", cfg_span_hi, 16'h7FFF);
  check_equal("cfg_drift_ratio", cfg_drift_ratio, 10082);
  check_equal("host_code", host_code, 0);
  check_equal("cfg_table", cfg_table, 0);
endtask

// every register once, the model checks each read
task automatic read_all();
  logic [31:0] data;
  foreach (RW_ADDR[k]) apb.read(RW_ADDR[k], data);
  for (int k = 0; k < 65; k++) apb.read(A_TABLE + 12'(4 * k), data);
  for (int w = 0; w < CODE_WORDS; w++) apb.read(A_CODE + 12'(4 * w), data);
endtask

// random data and strobes into every RW register, the table and the code
task automatic test_read_write();
  logic [31:0] value;
  logic [3:0] strobe;
  logic [11:0] addr;
  int pick;
  for (int round = 0; round < 600; round++) begin
    pick   = $urandom % (RW_COUNT + 3);
    value  = $urandom;
    strobe = (round < 80) ? 4'hF : 4'($urandom);
    if (pick < RW_COUNT) begin
      addr = RW_ADDR[pick];
      // zeros in M, K and the minimum summed symbols now and then
      if (addr == A_ACQ_CFG0 && $urandom % 3 == 0) value[15:8] = 8'h00;
      if (addr == A_ACQ_CFG0 && $urandom % 3 == 0) value[11:8] = 4'h0;
      if (addr == A_ACQ_CFG1 && $urandom % 3 == 0) value[26:16] = 11'd0;
      // the receiver stays off, so code writes go through
      if (addr == A_CTRL) value[0] = 1'b0;
    end else if (pick == RW_COUNT) begin
      addr = A_TABLE + 12'(4 * ($urandom % 65));
    end else begin
      addr = A_CODE + 12'(4 * ($urandom % CODE_WORDS));
    end
    write_expect(addr, value, 0, strobe);
    if (round % 100 == 99) read_all();
  end
  read_all();
endtask

// unmapped addresses, writes to read-only registers
task automatic test_errors();
  logic [11:0] unmapped[$] = '{
      12'h01C,
      12'h03C,
      12'h04C,
      12'h064,
      12'h0BC,
      12'h0C4,
      12'h0CC,
      12'h0F8,
      12'h0FC,
      12'h204,
      12'h3FC,
      12'h7FC,
      12'hFFC
  };
  logic [11:0] read_only[$] = '{
      A_ID,
      A_CONFIG_INFO,
      A_STATUS,
      A_CAL_STATUS,
      A_TIME_SNAP_LO,
      A_TIME_SNAP_HI,
      A_FIFO_STATUS
  };
  logic [31:0] data;
  unmapped.push_back(A_CODE + 12'(4 * CODE_WORDS));
  for (int k = 0; k < 10; k++) read_only.push_back(A_FIFO_DATA0 + 12'(4 * k));
  foreach (unmapped[k]) begin
    apb.read(unmapped[k], data);
    if (!apb.last_error) fail($sformatf("read of unmapped 0x%03h: no pslverr", unmapped[k]));
    write_expect(unmapped[k], $urandom, 1, 4'($urandom));
  end
  foreach (read_only[k]) write_expect(read_only[k], 32'hFFFF_FFFF, 1);
  read_all();
  read_check(A_FIFO_STATUS, 32'h100);
endtask

// request pulses, any strobes, in the cycle after the access
task automatic test_pulses();
  apb.write(A_SOFT_RESET, 32'h1, 4'h0);
  apb.write(A_SOFT_RESET, 32'h2, 4'h0);
  apb.write(A_SOFT_RESET, 32'h3, 4'h8);
  apb.write(A_SOFT_RESET, 32'hFFFF_FFFC);
  apb.write(A_CAL_CTRL, 32'h1, 4'h0);
  apb.write(A_CAL_CTRL, 32'h2, 4'h1);
  apb.write(A_CAL_CTRL, 32'h3);
  apb.write(A_CAL_CTRL, 32'h0);
  apb.write(A_TIME_LOAD_LO, 32'hDEAD_BEEF);
  apb.write(A_TIME_LOAD_HI, 32'h1234_56A5);
  read_check(A_TIME_LOAD_LO, 32'hDEAD_BE80);
  read_check(A_TIME_LOAD_HI, 32'hA5);
  apb.write(A_TIME_LOAD, 32'h0, 4'h0);
  check_equal("host_tb_load_value", host_tb_load_value, {8'hA5, 25'(32'hDEAD_BEEF >> 7)});
  // a lone HI write changes the value on the next load only
  apb.write(A_TIME_LOAD_HI, 32'h5A, 4'h1);
  apb.write(A_TIME_LOAD, 32'hFFFF_FFFF);
  check_equal("host_tb_load_value", host_tb_load_value, {8'h5A, 25'(32'hDEAD_BEEF >> 7)});
endtask

// a snapshot read returns the time of its own access cycle
task automatic test_time_snapshot();
  logic [31:0] data;
  logic [39:0] when;
  for (int k = 0; k < 30; k++) begin
    wait_cycles($urandom % 2000);
    apb.read(A_TIME_SNAP_LO, data);
    when = time_at(apb.last_done_cycle);
    check_equal("TIME_SNAP_LO", data, when[31:0]);
    read_check(A_TIME_SNAP_HI, when[39:32], "TIME_SNAP_HI");
  end
endtask

// code writes refused while the receiver is enabled and while a frame is in flight
task automatic test_code_guard();
  logic [31:0] data;
  int w;
  w = $urandom % CODE_WORDS;
  apb.write(A_CTRL, 32'h1);
  read_check(A_STATUS, 32'h10, "guard from RX_ENABLE");
  write_expect(A_CODE + 12'(4 * w), $urandom, 1);
  write_expect(A_TABLE + 12'(4 * w), $urandom, 0);
  apb.write(A_CTRL, 32'h0);
  aoa_acq_busy  = 1'b1;
  aoa_acq_state = 3'd3;
  read_check(A_STATUS, 32'h1B, "guard from a frame in flight");
  write_expect(A_CODE + 12'(4 * w), $urandom, 1);
  aoa_acq_busy  = 1'b0;
  aoa_acq_state = 3'd1;
  write_expect(A_CODE + 12'(4 * w), $urandom, 0, 4'($urandom));
  read_check(A_STATUS, 32'h1, "guard clear");

  // the guard counts in the access cycle, not the setup cycle
  fork
    apb.write(A_CODE + 12'(4 * w), $urandom);
    begin
      @(negedge clk);
      aoa_acq_busy = 1'b1;
    end
  join
  if (!apb.last_error) fail("code write accepted with the frame starting in its access cycle");
  aoa_acq_busy = 1'b0;
  fork
    apb.write(A_CODE + 12'(4 * w), $urandom);
    begin
      aoa_acq_busy = 1'b1;
      @(negedge clk);
      aoa_acq_busy = 1'b0;
    end
  join
  if (apb.last_error) fail("code write refused for a frame that ended in its setup cycle");
  aoa_acq_state = 3'd0;
  for (int k = 0; k < CODE_WORDS; k++) apb.read(A_CODE + 12'(4 * k), data);
endtask

task automatic test_table();
  logic [31:0] data;
  for (int k = 0; k < 65; k++) write_expect(A_TABLE + 12'(4 * k), $urandom, 0);
  for (int k = 0; k < 65; k++) apb.read(A_TABLE + 12'(4 * k), data);
  for (int k = 0; k < 200; k++) begin
    write_expect(A_TABLE + 12'(4 * ($urandom % 65)), $urandom, 0, 4'($urandom));
  end
  for (int k = 0; k < 65; k++) apb.read(A_TABLE + 12'(4 * k), data);
endtask

// pop the head, reading every word of it, the model checks each word
task automatic pop_entry(output logic [319:0] entry);
  logic [31:0] data;
  for (int k = 0; k < 10; k++) begin
    apb.read(A_FIFO_DATA0 + 12'(4 * k), data);
    entry[k*32+:32] = data;
  end
endtask

task automatic drain_fifo();
  logic [319:0] entry;
  logic [ 31:0] data;
  apb.read(A_FIFO_STATUS, data);
  for (int k = 0; k < data[7:0]; k++) pop_entry(entry);
endtask

task automatic test_tag();
  logic [319:0] entry;
  apb.write(A_SOFT_RESET, 32'h2);
  apb.write(A_TAG, 32'hFFFF_FF10);
  for (int k = 0; k < 3; k++) begin
    push_now(4'd0);
    wait_cycles(k);
  end
  read_check(A_TAG, 32'h13);
  for (int k = 0; k < 3 && k < FIFO_DEPTH; k++) begin
    pop_entry(entry);
    check_equal("tag of a counted push", entry[15:8], 8'h10 + k);
  end

  // a write and a push in one cycle: the entry has the old tag, the
  // counter the written value
  fork
    apb.write(A_TAG, 32'h80);
    begin
      @(negedge clk);
      push_now(4'd2);
    end
  join
  read_check(A_TAG, 32'h80, "written over a push");
  pop_entry(entry);
  check_equal("tag pushed beside a write", entry[15:8], 8'h13);

  // a write without byte 0 leaves the counter to count
  fork
    apb.write(A_TAG, 32'h55, 4'hE);
    begin
      @(negedge clk);
      push_now(4'd0);
    end
  join
  read_check(A_TAG, 32'h81, "strobe-less write beside a push");

  // the tag wraps, and a dropped push still takes a tag
  apb.write(A_TAG, 32'hFE);
  repeat (FIFO_DEPTH + 2) push_now();
  read_check(A_TAG, 8'(32'hFE + FIFO_DEPTH + 2), "after drops");
  apb.write(A_SOFT_RESET, 32'h2);
endtask

task automatic test_offset();
  write_expect(A_OFFSET, 32'hFFFF_1234, 0);
  read_check(A_OFFSET, 32'h1234);
  write_expect(A_OFFSET, 32'h0000_5600, 0, 4'h2);
  read_check(A_OFFSET, 32'h5634);
  cal_done_now(16'hBEEF);
  read_check(A_OFFSET, 32'hBEEF, "calibration");
  fork
    apb.write(A_OFFSET, 32'h5555);
    begin
      @(negedge clk);
      cal_done_now(16'hAAAA);
    end
  join
  read_check(A_OFFSET, 32'hAAAA, "calibration over a write");
  // the write after it holds
  apb.write(A_OFFSET, 32'h0777);
  read_check(A_OFFSET, 32'h0777);
  apb.write(A_IRQ_STATUS, 32'hF);
endtask

task automatic test_fifo_order();
  logic [31:0] data;
  apb.write(A_SOFT_RESET, 32'h2);
  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      push_now();
      wait_cycles($urandom % 3);
    end
    read_check(A_FIFO_STATUS, 32'h200 | FIFO_DEPTH);
    // read the words of each entry in a random order, popping last
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      for (int w = 0; w < 9; w++) apb.read(A_FIFO_DATA0 + 12'(4 * ($urandom % 9)), data);
      apb.read(A_FIFO_DATA9, data);
    end
    read_check(A_FIFO_STATUS, 32'h100);
  end
endtask

task automatic test_fifo_full();
  logic [31:0] data;
  apb.write(A_SOFT_RESET, 32'h2);
  apb.write(A_IRQ_STATUS, 32'hF);
  for (int k = 0; k < FIFO_DEPTH; k++) push_now(4'd0);
  read_check(A_IRQ_STATUS, 32'h1, "no drop yet");
  for (int k = 0; k < 5; k++) push_now();
  read_check(A_FIFO_STATUS, 32'h0005_0200 | FIFO_DEPTH, "five drops");
  apb.read(A_IRQ_STATUS, data);
  if (!data[2]) fail("drop interrupt not set");

  // a pop frees its slot for a push of the same cycle
  fork
    apb.read(A_FIFO_DATA9, data);
    begin
      @(negedge clk);
      push_now();
    end
  join
  read_check(A_FIFO_STATUS, 32'h0005_0200 | FIFO_DEPTH, "pop beside a push into a full FIFO");

  // a push one cycle after the pop finds a free slot
  apb.read(A_FIFO_DATA9, data);
  push_now();
  read_check(A_FIFO_STATUS, 32'h0005_0200 | FIFO_DEPTH);

  // the flush acts before a push of its cycle
  apb.write(A_SOFT_RESET, 32'h2);
  push_now();
  read_check(A_FIFO_STATUS, 32'h1, "push beside a flush");
  apb.write(A_SOFT_RESET, 32'h2);
  read_check(A_FIFO_STATUS, 32'h100, "flushed");
endtask

// the drop count stops at 65,535
task automatic test_drop_saturation();
  apb.write(A_SOFT_RESET, 32'h2);
  for (int k = 0; k < FIFO_DEPTH; k++) push_now();
  aoa_result_push = 1'b1;
  repeat (65540) begin
    aoa_result_entry = random_entry(4'd0);
    @(negedge clk);
  end
  aoa_result_push = 1'b0;
  read_check(A_FIFO_STATUS, 32'hFFFF_0200 | FIFO_DEPTH, "saturated drop count");
  apb.write(A_SOFT_RESET, 32'h2);
  read_check(A_FIFO_STATUS, 32'h100, "drop count cleared by the flush");
endtask

// an empty FIFO reads zero and a read of FIFO_DATA9 pops nothing
task automatic test_fifo_empty();
  logic [319:0] entry;
  apb.write(A_SOFT_RESET, 32'h2);
  for (int k = 0; k < 10; k++) read_check(A_FIFO_DATA0 + 12'(4 * k), 0, "empty");
  read_check(A_FIFO_DATA9, 0, "empty pop");
  read_check(A_FIFO_STATUS, 32'h100);
  push_now(4'd3);
  read_check(A_FIFO_STATUS, 32'h1);
  pop_entry(entry);
  check_equal("status of the only entry", entry[3:0], 4'd3);
  read_check(A_FIFO_STATUS, 32'h100);
endtask

task automatic test_irq();
  logic [31:0] data;
  apb.write(A_SOFT_RESET, 32'h2);
  apb.write(A_IRQ_STATUS, 32'hF);
  apb.write(A_IRQ_ENABLE, 32'hF);
  push_now(4'd0);
  read_check(A_IRQ_STATUS, 32'h1, "OK result");
  #1;
  if (!irq) fail("irq low with an enabled status bit");
  push_now(4'd5);
  read_check(A_IRQ_STATUS, 32'h3, "error result");
  cal_done_now(16'h1111);
  read_check(A_IRQ_STATUS, 32'hB, "calibration done");
  drain_fifo();

  // a clear needs the strobe of byte 0
  apb.write(A_IRQ_STATUS, 32'hF, 4'hE);
  read_check(A_IRQ_STATUS, 32'hB, "clear without its strobe");
  apb.write(A_IRQ_STATUS, 32'h2);
  read_check(A_IRQ_STATUS, 32'h9);

  // a set beside a clear of the same bit stays set
  fork
    apb.write(A_IRQ_STATUS, 32'h1);
    begin
      @(negedge clk);
      push_now(4'd0);
    end
  join
  read_check(A_IRQ_STATUS, 32'h9, "set beside clear");
  fork
    apb.write(A_IRQ_STATUS, 32'h8);
    begin
      @(negedge clk);
      cal_done_now(16'h2222);
    end
  join
  read_check(A_IRQ_STATUS, 32'h9, "calibration beside clear");
  apb.write(A_IRQ_STATUS, 32'hF);
  read_check(A_IRQ_STATUS, 32'h0);
  #1;
  if (irq) fail("irq high with no status bit");

  // masked bits hold status but not the output
  drain_fifo();
  apb.write(A_IRQ_ENABLE, 32'h4);
  push_now(4'd1);
  #1;
  if (irq) fail("irq high with the result bits masked");
  apb.write(A_IRQ_ENABLE, 32'h2);
  #1;
  if (!irq) fail("irq low after enabling a set bit");
  apb.write(A_IRQ_ENABLE, 32'h0);
  apb.write(A_IRQ_STATUS, 32'hF);
  drain_fifo();
endtask

task automatic test_status();
  logic [31:0] data;
  for (int k = 0; k < 40; k++) begin
    aoa_acq_state = $urandom % 5;
    aoa_acq_busy  = $urandom;
    aoa_cal_state = $urandom;
    aoa_cal_count = $urandom;
    apb.read(A_STATUS, data);
    apb.read(A_CAL_STATUS, data);
  end
  aoa_acq_state = 3'd4;
  aoa_acq_busy  = 1'b1;
  aoa_cal_state = 2'd1;
  aoa_cal_count = 9'h155;
  read_check(A_STATUS, 32'h3C);
  read_check(A_CAL_STATUS, 32'h0001_5501);
  inputs_idle();
endtask

// random traffic on the unit inputs, driven by a thread of the test
bit traffic;
int push_percent;

task automatic start_traffic(int percent);
  push_percent = percent;
  traffic = 1;
  fork
    while (traffic) begin
      aoa_result_push = ($urandom % 100) < push_percent;
      aoa_result_entry = random_entry(4'($urandom % 9));
      aoa_cal_done = ($urandom % 200) == 0;
      aoa_cal_offset = $urandom;
      if ($urandom % 50 == 0) aoa_acq_busy = ~aoa_acq_busy;
      if ($urandom % 20 == 0) aoa_acq_state = $urandom % 5;
      if ($urandom % 20 == 0) aoa_cal_state = $urandom;
      if ($urandom % 20 == 0) aoa_cal_count = $urandom;
      @(negedge clk);
    end
  join_none
endtask

task automatic stop_traffic();
  traffic = 0;
  @(negedge clk);
  inputs_idle();
endtask

// any address, any data, any strobes
task automatic random_access();
  logic [11:0] addr;
  logic [31:0] data;
  int choice;
  choice = $urandom % 100;
  if (choice < 15) addr = RW_ADDR[$urandom%RW_COUNT];
  else if (choice < 25) addr = A_TABLE + 12'(4 * ($urandom % 65));
  else if (choice < 35) addr = A_CODE + 12'(4 * ($urandom % CODE_WORDS));
  else if (choice < 55) addr = A_FIFO_DATA0 + 12'(4 * ($urandom % 10));
  else if (choice < 62) addr = A_FIFO_STATUS;
  else if (choice < 70) addr = A_IRQ_STATUS;
  else if (choice < 74) addr = A_SOFT_RESET;
  else if (choice < 77) addr = A_CAL_CTRL;
  else if (choice < 80) addr = A_TIME_LOAD;
  else if (choice < 85) addr = 12'($urandom) & 12'hFFC;
  else addr = 12'h000 + 12'(4 * ($urandom % 25));
  data = $urandom;
  // mostly a receiver that is off, so code writes get through
  if (addr == A_CTRL && $urandom % 4 != 0) data[0] = 1'b0;
  if ($urandom % 2) apb.write(addr, data, 4'($urandom));
  else apb.read(addr, data);
  if ($urandom % 4 == 0) wait_cycles($urandom % 6);
endtask

task automatic test_random();
  for (int phase = 0; phase < 3; phase++) begin
    start_traffic((phase == 0) ? 3 : (phase == 1) ? 15 : 50);
    for (int k = 0; k < 700; k++) random_access();
    stop_traffic();
  end
  apb.write(A_CTRL, 32'h0);
  apb.write(A_SOFT_RESET, 32'h2);
  apb.write(A_IRQ_STATUS, 32'hF);
endtask

// reset in mid-traffic, then the first accesses after it
task automatic test_reset_in_traffic();
  start_traffic(30);
  for (int k = 0; k < 100; k++) random_access();
  traffic = 0;
  apply_reset(3);
  test_first_access();
  test_reset_values();
  test_access_in_reset_release();
  test_reset_values();
endtask

task automatic check_reached(string what, int count);
  if (count == 0) fail($sformatf("the tests never reached %s", what));
endtask

task automatic run_all();
  test_first_access();
  test_reset_values();
  test_read_write();
  test_errors();
  test_pulses();
  test_time_snapshot();
  test_code_guard();
  test_table();
  test_tag();
  test_offset();
  test_fifo_order();
  test_fifo_full();
  test_fifo_empty();
  test_irq();
  test_status();
  test_drop_saturation();
  test_random();
  test_reset_in_traffic();
  check_reached("a TAG write beside a push", seen_tag_write_push);
  check_reached("an OFFSET write beside the end of a calibration", seen_offset_write_cal);
  check_reached("a pop beside a push into a full FIFO", seen_pop_into_full);
  check_reached("a flush beside a push", seen_flush_push);
  check_reached("an interrupt set beside its clear", seen_irq_set_clear);
  check_reached("a dropped push", seen_drop);
  check_reached("a code write refused under RX_ENABLE", seen_guard_enable);
  check_reached("a code write refused for a frame in flight", seen_guard_busy);
  check_reached("an accepted code write", seen_code_accepted);
  check_reached("an access phase in the first cycle after reset", seen_first_cycle_wait);
endtask
