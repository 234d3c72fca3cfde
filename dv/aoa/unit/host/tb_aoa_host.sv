// Unit testbench of the angle-of-arrival host interface

`include "aoa_host_apb_driver.svh"

module tb_aoa_host;
  parameter FFT_N = 1024;
  parameter WINDOW = 32;
  parameter FIFO_DEPTH = 8;

  localparam int LOG2N = $clog2(FFT_N);
  localparam int CODE_WORDS = FFT_N / 64;

  // multiplier count of the build, from the product budget of half a symbol
  // or 400 cycles, whichever is shorter
  localparam int PRODUCTS = 7 * WINDOW + 16;
  localparam int SPAN = (FFT_N / 2 < 400) ? FFT_N / 2 : 400;
  localparam int BUDGET = SPAN - (3 * WINDOW / 8 + 32) - 8;
  localparam int MULTIPLIERS = (PRODUCTS + BUDGET - 1) / BUDGET;

  `include "aoa_host_model.svh"

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  aoa_host_apb_if bus (.clk(clk));

  // unit inputs
  logic [39:0] sys_time;
  logic [39:0] time_base;
  logic [2:0] aoa_acq_state;
  logic aoa_acq_busy;
  logic aoa_result_push;
  logic [319:0] aoa_result_entry;
  logic [1:0] aoa_cal_state;
  logic [8:0] aoa_cal_count;
  logic aoa_cal_done;
  logic [15:0] aoa_cal_offset;

  // unit outputs
  logic irq;
  logic cfg_rx_enable;
  logic [3:0] cfg_dc_shift;
  logic [7:0] cfg_det_factor;
  logic [3:0] cfg_det_symbols;
  logic [3:0] cfg_cfo_symbols;
  logic [15:0] cfg_drift_ratio;
  logic [7:0] cfg_marker_frac;
  logic [10:0] cfg_min_symbols;
  logic [7:0] cfg_noise_factor;
  logic [7:0] cfg_peak_frac;
  logic [15:0] cfg_span_lo;
  logic [15:0] cfg_span_hi;
  logic [15:0] cfg_offset;
  logic [65*16-1:0] cfg_table;
  logic [15:0] cfg_cal_expect;
  logic [7:0] cfg_cal_frames;
  logic [7:0] host_tag;
  logic [FFT_N/2-1:0] host_code;
  logic host_rx_reset;
  logic host_fifo_flush;
  logic host_cal_start;
  logic host_cal_abort;
  logic host_tb_load;
  logic [32:0] host_tb_load_value;

  sfu_aoa_host #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .paddr(bus.paddr),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .irq(irq),
      .sys_time(sys_time),
      .aoa_acq_state(aoa_acq_state),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_result_push(aoa_result_push),
      .aoa_result_entry(aoa_result_entry),
      .aoa_cal_state(aoa_cal_state),
      .aoa_cal_count(aoa_cal_count),
      .aoa_cal_done(aoa_cal_done),
      .aoa_cal_offset(aoa_cal_offset),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_min_symbols(cfg_min_symbols),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_span_lo(cfg_span_lo),
      .cfg_span_hi(cfg_span_hi),
      .cfg_offset(cfg_offset),
      .cfg_table(cfg_table),
      .cfg_cal_expect(cfg_cal_expect),
      .cfg_cal_frames(cfg_cal_frames),
      .host_tag(host_tag),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .host_fifo_flush(host_fifo_flush),
      .host_cal_start(host_cal_start),
      .host_cal_abort(host_cal_abort),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value)
  );

  aoa_host_apb_driver apb;
  aoa_host_model model;

  // system time advances by 128 per cycle
  function automatic logic [39:0] time_at(int unsigned at_cycle);
    return time_base + {at_cycle, 7'd0};
  endfunction
  assign sys_time = time_at(cycle);

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    bus.cycle <= cycle + 1;
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  task automatic check_equal(string what, logic [1039:0] got, logic [1039:0] want);
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endtask

  // same-cycle cases the tests must reach
  int  seen_tag_write_push;
  int  seen_offset_write_cal;
  int  seen_pop_into_full;
  int  seen_flush_push;
  int  seen_irq_set_clear;
  int  seen_drop;
  int  seen_guard_enable;
  int  seen_guard_busy;
  int  seen_code_accepted;
  int  seen_first_cycle_wait;
  int  checked_accesses;

  // Monitor: compares every output with the model in every cycle, then
  // moves the model by the cycle's inputs.
  wire apb_done = bus.psel && bus.penable && bus.pready;

  always @(posedge clk) begin
    apb_access_t access;
    unit_inputs_t in;
    logic [11:0] word;
    logic [31:0] want;
    logic [65*16-1:0] table_want;
    logic [FFT_N/2-1:0] code_want;
    logic [31:0] load_hi;
    logic [31:0] load_lo;
    if (!rst_n) begin
      model.reset();
    end else begin
      in.sys_time = sys_time;
      in.acq_state = aoa_acq_state;
      in.acq_busy = aoa_acq_busy;
      in.push = aoa_result_push;
      in.entry = aoa_result_entry;
      in.cal_state = aoa_cal_state;
      in.cal_count = aoa_cal_count;
      in.cal_done = aoa_cal_done;
      in.cal_offset = aoa_cal_offset;
      access.done = apb_done;
      access.write = bus.pwrite;
      access.addr = bus.paddr;
      access.data = bus.pwdata;
      access.strobe = bus.pstrb;
      word = {bus.paddr[11:2], 2'b00};

      // APB response
      if (bus.psel && bus.penable && bus.pready !== model.live) begin
        fail($sformatf("pready %b in an access phase, expected %b", bus.pready, model.live));
      end
      if (bus.psel && bus.penable && !model.live) seen_first_cycle_wait++;
      if (apb_done) begin
        checked_accesses++;
        if (bus.pslverr !== model.refused(bus.paddr, bus.pwrite, aoa_acq_busy)) begin
          fail($sformatf(
               "pslverr %b for %s of 0x%03h", bus.pslverr, bus.pwrite ? "write" : "read", bus.paddr
               ));
        end
        if (!bus.pwrite)
          check_equal($sformatf("read 0x%03h", bus.paddr), bus.prdata, model.read(bus.paddr, in));
        if (bus.pwrite && model.is_code(word)) begin
          if (model.refused(bus.paddr, 1'b1, aoa_acq_busy)) begin
            if (cfg_rx_enable) seen_guard_enable++;
            if (aoa_acq_busy) seen_guard_busy++;
          end else begin
            seen_code_accepted++;
          end
        end
      end else if (bus.pslverr) begin
        fail("pslverr outside a completing access");
      end

      // configuration
      check_equal("cfg_rx_enable", cfg_rx_enable, model.reg_value(A_CTRL));
      check_equal("cfg_dc_shift", cfg_dc_shift, model.reg_value(A_FE_CFG));
      check_equal("cfg_det_factor", cfg_det_factor, model.reg_value(A_ACQ_CFG0) & 8'hFF);
      check_equal("cfg_det_symbols", cfg_det_symbols, model.reg_value(A_ACQ_CFG0) >> 8 & 4'hF);
      check_equal("cfg_cfo_symbols", cfg_cfo_symbols, model.reg_value(A_ACQ_CFG0) >> 12 & 4'hF);
      check_equal("cfg_drift_ratio", cfg_drift_ratio, model.reg_value(A_ACQ_CFG0) >> 16);
      check_equal("cfg_marker_frac", cfg_marker_frac, model.reg_value(A_ACQ_CFG1) & 8'hFF);
      check_equal("cfg_min_symbols", cfg_min_symbols, model.reg_value(A_ACQ_CFG1) >> 16);
      check_equal("cfg_noise_factor", cfg_noise_factor, model.reg_value(A_ANGLE_CFG) & 8'hFF);
      check_equal("cfg_peak_frac", cfg_peak_frac, model.reg_value(A_ANGLE_CFG) >> 8);
      check_equal("cfg_span_lo", cfg_span_lo, model.reg_value(A_SPAN) & 16'hFFFF);
      check_equal("cfg_span_hi", cfg_span_hi, model.reg_value(A_SPAN) >> 16);
      check_equal("cfg_offset", cfg_offset, model.reg_value(A_OFFSET));
      check_equal("host_tag", host_tag, model.reg_value(A_TAG));
      check_equal("cfg_cal_expect", cfg_cal_expect, model.reg_value(A_CAL_CFG) & 16'hFFFF);
      check_equal("cfg_cal_frames", cfg_cal_frames, model.reg_value(A_CAL_CFG) >> 16);
      load_hi = model.reg_value(A_TIME_LOAD_HI);
      load_lo = model.reg_value(A_TIME_LOAD_LO);
      check_equal("host_tb_load_value", host_tb_load_value, {load_hi[7:0], load_lo[31:7]});
      foreach (model.table_entry[k]) table_want[k*16+:16] = model.table_entry[k];
      check_equal("cfg_table", cfg_table, table_want);
      foreach (model.code[k]) code_want[k*32+:32] = model.code[k];
      check_equal("host_code", host_code, code_want);
      check_equal("irq", irq, |(model.irq_status & model.reg_value(A_IRQ_ENABLE)));

      // requests of the write completed in the last cycle
      check_equal("host_rx_reset", host_rx_reset, model.rx_reset_due);
      check_equal("host_fifo_flush", host_fifo_flush, model.flush_due);
      check_equal("host_cal_start", host_cal_start, model.cal_start_due);
      check_equal("host_cal_abort", host_cal_abort, model.cal_abort_due);
      check_equal("host_tb_load", host_tb_load, model.tb_load_due);

      // same-cycle cases reached
      if (apb_done && bus.pwrite && word == A_TAG && aoa_result_push) seen_tag_write_push++;
      if (apb_done && bus.pwrite && word == A_OFFSET && aoa_cal_done) seen_offset_write_cal++;
      if (apb_done && bus.pwrite && word == A_IRQ_STATUS && aoa_result_push &&
          (bus.pwdata[0] && bus.pstrb[0])) begin
        seen_irq_set_clear++;
      end

      model.clock(access, in);
      if (model.last_kept_by_pop) seen_pop_into_full++;
      if (model.last_flush_with_push) seen_flush_push++;
      if (model.last_drop) seen_drop++;
    end
  end

  // stimulus helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge bus.clk);
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] want, string what = "");
    logic [31:0] data;
    apb.read(addr, data);
    check_equal($sformatf("read 0x%03h %s", addr, what), data, want);
  endtask

  task automatic write_expect(logic [11:0] addr, logic [31:0] data, bit error,
                              logic [3:0] strobe = 4'hF);
    apb.write(addr, data, strobe);
    if (apb.last_error !== error) begin
      fail($sformatf("write of 0x%03h: pslverr %b, expected %b", addr, apb.last_error, error));
    end
  endtask

  // a result entry with random fields and a given status
  function automatic logic [319:0] random_entry(logic [3:0] status);
    logic [319:0] entry;
    for (int k = 0; k < 10; k++) entry[k*32+:32] = $urandom;
    entry[3:0] = status;
    return entry;
  endfunction

  // one push in the cycle that starts at this falling edge
  task automatic push_now(logic [3:0] status = 4'($urandom % 9));
    aoa_result_push  = 1'b1;
    aoa_result_entry = random_entry(status);
    @(negedge bus.clk);
    aoa_result_push  = 1'b0;
    aoa_result_entry = random_entry(4'($urandom));
  endtask

  task automatic cal_done_now(logic [15:0] offset);
    aoa_cal_done   = 1'b1;
    aoa_cal_offset = offset;
    @(negedge bus.clk);
    aoa_cal_done   = 1'b0;
    aoa_cal_offset = $urandom;
  endtask

  task automatic inputs_idle();
    aoa_acq_state = 3'd0;
    aoa_acq_busy = 1'b0;
    aoa_result_push = 1'b0;
    aoa_result_entry = 0;
    aoa_cal_state = 2'd0;
    aoa_cal_count = 9'd0;
    aoa_cal_done = 1'b0;
    aoa_cal_offset = 16'd0;
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    apb.idle();
    inputs_idle();
    repeat (length) begin
      @(negedge bus.clk);
      #1;
      if (bus.pready !== 1'b0) fail("pready high in reset");
    end
  endtask

  `include "aoa_host_tests.svh"

  initial begin
    apb = new(bus);
    model = new(FFT_N, WINDOW, FIFO_DEPTH, MULTIPLIERS);
    errors = 0;
    cycle = 0;
    bus.cycle = 0;
    time_base = {$urandom, $urandom} & 40'hFF_FFFF_FF80;
    inputs_idle();
    apb.idle();
    // a falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    @(negedge bus.clk);
    apply_reset(4);
    run_all();
    wait_cycles(5);
    $display("tb_aoa_host: %0d cycles, %0d APB accesses checked", cycle, checked_accesses);
    if (errors == 0) begin
      $display("PASS tb_aoa_host");
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL tb_aoa_host: %0d errors", errors);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_aoa_host: time-out");
    $fatal(1);
  end
endmodule
