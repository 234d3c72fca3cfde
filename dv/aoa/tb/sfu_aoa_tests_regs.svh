// Registers: reset values, masks, refusals, strobes and the interrupt level

class sfu_aoa_test_regs extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_regs", env);
  endfunction

  // multipliers for N and W, from the specification's table
  function int multipliers();
    case (env.fft_n)
      256: return (env.window <= 16) ? 2 : 4;
      512: return (env.window <= 16) ? 1 : (env.window <= 32) ? 2 : 3;
      default: return (env.window <= 32) ? 1 : 2;
    endcase
  endfunction

  virtual task body();
    bit [31:0] data;
    bit err;
    int log2n;
    log2n = $clog2(env.fft_n);

    // reset values
    check_reg(AOA_ID, AOA_ID_VALUE, '1, "ID");
    if (env.window == 16 || env.window == 32 || env.window == 64)
      check_reg(AOA_CONFIG_INFO, {4'h0, 4'(multipliers()), 8'(env.fifo_depth), 8'(env.window),
                                  8'(log2n)}, '1, "CONFIG_INFO");
    else
      check_reg(AOA_CONFIG_INFO, {8'(env.fifo_depth), 8'(env.window), 8'(log2n)}, 32'h00FF_FFFF,
                "CONFIG_INFO");
    check_reg(AOA_CTRL, 0, '1, "CTRL reset");
    check_reg(AOA_STATUS, 0, '1, "STATUS reset");
    check_reg(AOA_IRQ_STATUS, 0, '1, "IRQ_STATUS reset");
    check_reg(AOA_IRQ_ENABLE, 0, '1, "IRQ_ENABLE reset");
    check_reg(AOA_FE_CFG, 10, '1, "FE_CFG reset");
    check_reg(AOA_ACQ_CFG0, {16'd10082, 4'd8, 4'd3, 8'h40}, '1, "ACQ_CFG0 reset");
    check_reg(AOA_ACQ_CFG1, {5'd0, 11'd1, 8'd0, 8'h80}, '1, "ACQ_CFG1 reset");
    check_reg(AOA_ANGLE_CFG, 32'h0000_2040, '1, "ANGLE_CFG reset");
    check_reg(AOA_SPAN, 32'h7FFF_8000, '1, "SPAN reset");
    check_reg(AOA_OFFSET, 0, '1, "OFFSET reset");
    check_reg(AOA_TAG, 0, '1, "TAG reset");
    check_reg(AOA_CAL_CFG, 0, '1, "CAL_CFG reset");
    check_reg(AOA_CAL_STATUS, 0, '1, "CAL_STATUS reset");
    env.coverage.sample_cal(AOA_CAL_IDLE, -1);
    check_reg(AOA_TIME_LOAD_LO, 0, '1, "TIME_LOAD_LO reset");
    check_reg(AOA_TIME_LOAD_HI, 0, '1, "TIME_LOAD_HI reset");
    check_reg(AOA_FIFO_STATUS, 32'h100, '1, "FIFO_STATUS reset");
    for (int i = 0; i < 65; i += 16) check_reg(AOA_TABLE_BASE + 12'(4 * i), 0, '1, "table reset");
    check_reg(AOA_TABLE_BASE + 12'(4 * 64), 0, '1, "table entry 64 reset");
    check_reg(AOA_CODE_BASE, 0, '1, "code reset");
    for (int w = 0; w < AOA_WORDS; w++)
      check_reg(AOA_FIFO_DATA0 + 12'(4 * w), 0, '1, "FIFO_DATA when empty");

    // write-only registers read 0
    check_reg(AOA_SOFT_RESET, 0, '1, "SOFT_RESET read");
    check_reg(AOA_CAL_CTRL, 0, '1, "CAL_CTRL read");
    check_reg(AOA_TIME_LOAD, 0, '1, "TIME_LOAD read");

    // read and write, with the fields' masks
    rw_check(AOA_CTRL, 32'h1);
    rw_check(AOA_IRQ_ENABLE, 32'hF);
    rw_check(AOA_FE_CFG, 32'hF);
    rw_check(AOA_ACQ_CFG0, 32'hFFFF_FFFF);
    rw_check(AOA_ACQ_CFG1, 32'h07FF_00FF);
    rw_check(AOA_ANGLE_CFG, 32'hFFFF);
    rw_check(AOA_SPAN, 32'hFFFF_FFFF);
    rw_check(AOA_OFFSET, 32'hFFFF);
    rw_check(AOA_CAL_CFG, 32'h00FF_FFFF);
    rw_check(AOA_TIME_LOAD_LO, 32'hFFFF_FF80);
    rw_check(AOA_TIME_LOAD_HI, 32'hFF);
    for (int i = 0; i < 65; i++) rw_check(AOA_TABLE_BASE + 12'(4 * i), 32'hFFFF);
    for (int w = 0; w < env.fft_n / 64; w++) rw_check(AOA_CODE_BASE + 12'(4 * w), 32'hFFFF_FFFF);

    // TAG reads the counter
    env.write_reg(AOA_TAG, 32'hA5);
    check_reg(AOA_TAG, 32'hA5, '1, "TAG");

    // read-only registers refuse writes
    ro_check(AOA_ID);
    ro_check(AOA_CONFIG_INFO);
    ro_check(AOA_STATUS);
    ro_check(AOA_CAL_STATUS);
    ro_check(AOA_TIME_SNAP_HI);
    ro_check(AOA_FIFO_STATUS);
    for (int w = 0; w < AOA_WORDS; w++) ro_check(AOA_FIFO_DATA0 + 12'(4 * w));

    // unmapped addresses
    unmapped_check(12'h01C);
    unmapped_check(12'h03C);
    unmapped_check(12'h04C);
    unmapped_check(12'h064);
    unmapped_check(12'h0BC);
    unmapped_check(12'h0C4);
    unmapped_check(12'h0F8);
    unmapped_check(AOA_TABLE_BASE + 12'(4 * 65));
    unmapped_check(12'h3FC);
    unmapped_check(AOA_CODE_BASE + 12'(4 * (env.fft_n / 64)));
    unmapped_check(12'hFFC);

    // byte strobes on a register, the table and the code
    env.write_reg(AOA_SPAN, 32'hFFFF_FFFF);
    env.write_reg(AOA_SPAN, 32'h1234_5678, 4'b0101);
    check_reg(AOA_SPAN, 32'hFF34_FF78, '1, "PSTRB 0101 on SPAN");
    env.write_reg(AOA_TABLE_BASE + 12'(4 * 7), 32'h0);
    env.write_reg(AOA_TABLE_BASE + 12'(4 * 7), 32'hBEEF, 4'b0010);
    check_reg(AOA_TABLE_BASE + 12'(4 * 7), 32'hBE00, '1, "PSTRB on the table");
    env.write_reg(AOA_CODE_BASE, 32'h0);
    env.write_reg(AOA_CODE_BASE, 32'hDEAD_BEEF, 4'b1000);
    check_reg(AOA_CODE_BASE, 32'hDE00_0000, '1, "PSTRB on the code");

    // a command register acts with no strobes: a time load
    env.write_reg(AOA_TIME_LOAD_LO, 32'h8000_0000);
    env.write_reg(AOA_TIME_LOAD_HI, 32'h7F);
    env.write_reg(AOA_TIME_LOAD, 32'h0, 4'b0000);
    env.read_reg(AOA_TIME_SNAP_LO, data);
    env.read_reg(AOA_TIME_SNAP_HI, data);
    if (data[7:0] != 8'h7F) error($sformatf("TIME_LOAD with no strobes: TIME_SNAP_HI 0x%02h", data));
    env.learn_offset();
    snapshot_check();

    irq_check();
  endtask

  task rw_check(bit [11:0] addr, bit [31:0] mask);
    bit [31:0] pattern;
    bit [31:0] original;
    bit [31:0] check_mask;
    bit [31:0] expected;
    bit err;
    env.apb.read(addr, original, err);
    for (int i = 0; i < 3; i++) begin
      pattern = (i == 0) ? mask : (i == 1) ? 32'h0 : $urandom();
      check_mask = mask;

      // M, K and the minimum count written as zero read back as 3, 8 and 1
      expected = pattern;
      if (addr == AOA_ACQ_CFG0 && pattern[11:8] == 0) expected[11:8] = 3;
      if (addr == AOA_ACQ_CFG0 && pattern[15:12] == 0) expected[15:12] = 8;
      if (addr == AOA_ACQ_CFG1 && pattern[26:16] == 0) expected[26:16] = 1;
      env.write_reg(addr, pattern);
      check_reg(addr, expected, check_mask, $sformatf("RW 0x%03h", addr));
      check_reg(addr, 0, ~mask, $sformatf("unused bits of 0x%03h", addr));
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
    env.apb.read(addr, reread, err);
    if (reread != original)
      error($sformatf("refused write changed 0x%03h from 0x%08h to 0x%08h", addr, original, reread));
  endtask

  task unmapped_check(bit [11:0] addr);
    bit [31:0] data;
    bit err;
    env.apb.write(addr, 32'hFFFF_FFFF, err);
    if (!err) error($sformatf("write to unmapped 0x%03h gave no PSLVERR", addr));
    env.apb.read(addr, data, err);
    if (!err) error($sformatf("read of unmapped 0x%03h gave no PSLVERR", addr));
  endtask

  // two snapshots differ by the cycles between them
  task snapshot_check();
    bit [31:0] low;
    bit [31:0] high;
    longint cycle;
    env.read_reg(AOA_TIME_SNAP_LO, low);
    cycle = env.apb.last_access_cycle;
    env.read_reg(AOA_TIME_SNAP_HI, high);
    if ({high[7:0], low} != wrap40(cycle * 128 + env.adc.time_offset))
      error($sformatf("snapshot 0x%010h, expected 0x%010h", {high[7:0], low},
                      wrap40(cycle * 128 + env.adc.time_offset)));
  endtask

  // the irq level is IRQ_STATUS under IRQ_ENABLE; the FIFO flush on an empty FIFO sets nothing
  task irq_check();
    env.irq_service = 0;
    env.write_reg(AOA_IRQ_ENABLE, 32'hF);
    env.wait_cycles(2);
    if (env.vctl.irq !== 1'b0) error("irq high with IRQ_STATUS clear");
    check_reg(AOA_IRQ_STATUS, 0, '1, "IRQ_STATUS before any event");
    env.write_reg(AOA_IRQ_STATUS, 32'hF);
    check_reg(AOA_IRQ_STATUS, 0, '1, "IRQ_STATUS after a W1C of clear bits");
    env.write_reg(AOA_IRQ_ENABLE, 0);
    env.irq_service = 1;
  endtask
endclass
