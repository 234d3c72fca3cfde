// sfu_aoa beside sfu_top, both on antenna A's samples

module tb_aoa_system #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20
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
  apb_if apb_top (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  adc_if adc_a (.clk(clk));
  adc_if adc_b (.clk(clk));
  aoa_ctl_if ctl (
      .clk  (clk),
      .rst_n(clk_rst.rst_n)
  );
  wire top_irq;
  wire [5:0] top_dac;
  wire [2:0] top_dac_flags;
  wire top_tvalid;
  wire [63:0] top_tdata;
  wire top_tlast;
  wire [1:0] top_tuser;

  sfu_aoa #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_aoa (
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

  sfu_top #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(16)
  ) u_top (
      .clk(clk),
      .rst_n(clk_rst.rst_n),
      .adc_valid(adc_a.valid),
      .adc_i0(adc_a.i0),
      .adc_q0(adc_a.q0),
      .adc_i1(adc_a.i1),
      .adc_q1(adc_a.q1),
      .dac_pulse_valid(top_dac_flags[0]),
      .dac_pulse_lane(top_dac_flags[1]),
      .dac_pulse_neg(top_dac_flags[2]),
      .dac_fine_delay(top_dac),
      .dac_tx_active(),
      .dac_payload_start(),
      .psel(apb_top.psel),
      .penable(apb_top.penable),
      .pwrite(apb_top.pwrite),
      .paddr(apb_top.paddr),
      .pwdata(apb_top.pwdata),
      .pstrb(apb_top.pstrb),
      .pprot(apb_top.pprot),
      .prdata(apb_top.prdata),
      .pready(apb_top.pready),
      .pslverr(apb_top.pslverr),
      .m_axis_tvalid(top_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata(top_tdata),
      .m_axis_tlast(top_tlast),
      .m_axis_tuser(top_tuser),
      .irq(top_irq)
  );

  // 500 MHz
  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint max_cycles;
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    wait (clk_rst.cycle >= max_cycles);
    $display("TEST watchdog FAIL (1 errors)");
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  initial begin
    int model_seed;
    sfu_aoa_env env;
    sfu_aoa_test_system test;
    model_seed = int'($urandom() & 32'h7FFF_FFFF);
    sfu_model_init(model_seed, FFT_N);
    sfu_aoa_ref_init(FFT_N, WINDOW);
    env = new(clk_rst, apb, adc_a, adc_b, ctl, FFT_N, WINDOW, FIFO_DEPTH);
    env.top_apb = new(apb_top, clk_rst);
    test = new(env);
    $display("running aoa_system with FFT_N=%0d WINDOW=%0d, model seed %0d", FFT_N, WINDOW,
             model_seed);
    env.top_apb.idle();
    test.run();
  end
endmodule
