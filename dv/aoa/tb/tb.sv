// Top-level testbench of sfu_aoa

module tb_aoa #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
);
  import sfu_aoa_tb_pkg::*;
  import sfu_models_pkg::*;
  import sfu_aoa_ref_pkg::*;

  logic clk;

  clk_rst_if clk_rst (.clk(clk));
  apb_if apb (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  adc_if adc_a (.clk(clk));
  adc_if adc_b (.clk(clk));
  aoa_ctl_if ctl (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );

  sfu_aoa #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(clk_rst.rst_n),
      .adc_a_valid(adc_a.valid),
      .adc_a_i0(adc_a.i0),
      .adc_a_q0(adc_a.q0),
      .adc_a_i1(adc_a.i1),
      .adc_a_q1(adc_a.q1),
      .adc_b_valid(adc_b.valid),
      .adc_b_i0(adc_b.i0),
      .adc_b_q0(adc_b.q0),
      .adc_b_i1(adc_b.i1),
      .adc_b_q1(adc_b.q1),
      .rx_suspend(ctl.rx_suspend),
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
      .irq(ctl.irq)
  );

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
    sfu_aoa_env env;
    sfu_aoa_test_base test;
    if (!$value$plusargs("TEST=%s", name)) name = "aoa_los";
    model_seed = int'($urandom() & 32'h7FFF_FFFF);
    sfu_model_init(model_seed, FFT_N);
    sfu_aoa_ref_init(FFT_N, WINDOW);
    env  = new(clk_rst, apb, adc_a, adc_b, ctl, FFT_N, WINDOW, FIFO_DEPTH);
    test = sfu_aoa_test_create(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("running %s with FFT_N=%0d WINDOW=%0d FIFO_DEPTH=%0d, model seed %0d", name, FFT_N,
             WINDOW, FIFO_DEPTH, model_seed);
    test.run();
  end
endmodule
