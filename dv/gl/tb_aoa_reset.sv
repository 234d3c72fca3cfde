// Gate-level reset of sfu_aoa from an unknown state

module tb_aoa_reset;
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  int errors = 0;

  sfu_aoa u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_a_valid(1'b0),
      .adc_a_i0(8'h00),
      .adc_a_q0(8'h00),
      .adc_a_i1(8'h00),
      .adc_a_q1(8'h00),
      .adc_b_valid(1'b0),
      .adc_b_i0(8'h00),
      .adc_b_q0(8'h00),
      .adc_b_i1(8'h00),
      .adc_b_q1(8'h00),
      .rx_suspend(1'b0),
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
      .irq(irq)
  );

  always #1 clk = ~clk;

  wire [2:0] controls = {pready, pslverr, irq};

  `include "tb_reset_check.svh"

  initial begin
    reset_and_watch();

    // pready is high from the third rising edge after the release
    if (pready !== 1'b1) begin
      errors++;
      $error("pready is %b after reset", pready);
    end

    finish_test("aoa_reset_x");
  end
endmodule
