// Top-level testbench of sfu_top

module tb #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20,
    parameter FIFO_DEPTH = 16
);
  import sfu_tb_pkg::*;
  import sfu_models_pkg::*;

  logic clk;

  clk_rst_if clk_rst (.clk(clk));
  apb_if apb (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  adc_if adc (.clk(clk));
  dac_if dac (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  axis_if axis (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  probe_if probe (.clk(clk));

  sfu_top #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(clk_rst.rst_n),
      .adc_valid(adc.valid),
      .adc_i0(adc.i0),
      .adc_q0(adc.q0),
      .adc_i1(adc.i1),
      .adc_q1(adc.q1),
      .dac_pulse_valid(dac.pulse_valid),
      .dac_pulse_lane(dac.pulse_lane),
      .dac_pulse_neg(dac.pulse_neg),
      .dac_fine_delay(dac.fine_delay),
      .dac_tx_active(dac.tx_active),
      .dac_payload_start(dac.payload_start),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .paddr(apb.paddr),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .m_axis_tvalid(axis.tvalid),
      .m_axis_tready(axis.tready),
      .m_axis_tdata(axis.tdata),
      .m_axis_tlast(axis.tlast),
      .m_axis_tuser(axis.tuser),
      .irq(probe.irq)
  );

  // top-level nets for latency and the timebase cross-check
  assign probe.sys_time = u_dut.sys_time;
  assign probe.trk_result_valid = u_dut.trk_result_valid;
  assign probe.tsu_rx_result_valid = u_dut.tsu_rx_result_valid;
  assign probe.trk_result_entry = u_dut.trk_result_entry;
  assign probe.host_cmd_transfer = u_dut.host_cmd_valid & u_dut.rng_cmd_ready;
  assign probe.host_tx_req = u_dut.host_tx_req;

  // 500 MHz
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // watchdog
  longint max_cycles;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    wait (clk_rst.cycle >= max_cycles);
    $display("TEST watchdog FAIL (1 errors)");
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  initial begin
    string name;
    int model_seed;
    sfu_env env;
    sfu_test_base test;
    if (!$value$plusargs("TEST=%s", name)) name = "reg_access";
    model_seed = int'($urandom() & 32'h7FFF_FFFF);
    sfu_model_init(model_seed, FFT_N);
    env  = new(clk_rst, apb, adc, dac, axis, probe, FFT_N, CTRL_COUNT, ACC_WIDTH, FIFO_DEPTH);
    test = sfu_test_create(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("running %s with FFT_N=%0d CTRL_COUNT=%0d ACC_WIDTH=%0d, model seed %0d", name, FFT_N,
             CTRL_COUNT, ACC_WIDTH, model_seed);
    test.run();
  end
endmodule
