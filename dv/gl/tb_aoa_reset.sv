// Gate-level reset of sfu_aoa from an unknown state

module tb_aoa_reset;
  localparam int HOLD_CYCLES = 16;
  localparam int WATCH_CYCLES = 2000;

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

  task automatic check(string phase, int cycle);
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 10)
        $error("%s cycle %0d: unknown control output in %b", phase, cycle, controls);
    end
  endtask

  initial begin
    // a few clocks in the unknown state, then an asynchronous reset between edges
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b0;
    repeat (HOLD_CYCLES) @(posedge clk);
    #0.1 check("reset", HOLD_CYCLES);
    #0.2 rst_n = 1'b1;

    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 check("after reset", cycle);
    end

    // pready is high from the third rising edge after the release
    if (pready !== 1'b1) begin
      errors++;
      $error("pready is %b after reset", pready);
    end

    if (errors == 0) $display("TEST aoa_reset_x PASS");
    else $fatal(1, "TEST aoa_reset_x FAIL (%0d errors)", errors);
    $finish;
  end
endmodule
