// Gate-level reset from an unknown state

module tb_reset;
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic m_axis_tvalid;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [1:0] m_axis_tuser;
  logic irq;
  logic dac_pulse_valid;
  logic dac_pulse_lane;
  logic dac_pulse_neg;
  logic [5:0] dac_fine_delay;
  logic dac_tx_active;
  logic dac_payload_start;
  int errors = 0;

  sfu_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(1'b0),
      .adc_i0(8'h00),
      .adc_q0(8'h00),
      .adc_i1(8'h00),
      .adc_q1(8'h00),
      .dac_pulse_valid(dac_pulse_valid),
      .dac_pulse_lane(dac_pulse_lane),
      .dac_pulse_neg(dac_pulse_neg),
      .dac_fine_delay(dac_fine_delay),
      .dac_tx_active(dac_tx_active),
      .dac_payload_start(dac_payload_start),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr(12'h000),
      .pwdata(32'h0),
      .pstrb(4'h0),
      .pprot(3'h0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq)
  );

  always #1 clk = ~clk;

  wire [14:0] controls = {
    pready,
    pslverr,
    m_axis_tvalid,
    m_axis_tlast,
    irq,
    dac_pulse_valid,
    dac_pulse_lane,
    dac_pulse_neg,
    dac_fine_delay,
    dac_tx_active,
    dac_payload_start
  };

  `include "tb_reset_check.svh"

  initial begin
    reset_and_watch();
    finish_test("reset_x");
  end
endmodule
