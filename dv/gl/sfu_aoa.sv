// Gate-level stand-in for sfu_aoa, with the netlist on the ports and an RTL
// twin beside it

module sfu_aoa #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire adc_a_valid,
    input wire [7:0] adc_a_i0,
    input wire [7:0] adc_a_q0,
    input wire [7:0] adc_a_i1,
    input wire [7:0] adc_a_q1,
    input wire adc_b_valid,
    input wire [7:0] adc_b_i0,
    input wire [7:0] adc_b_q0,
    input wire [7:0] adc_b_i1,
    input wire [7:0] adc_b_q1,
    input wire rx_suspend,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire irq
);

  localparam int OUT_W = 32 + 1 + 1 + 1;

  wire [OUT_W-1:0] gate_outputs;
  wire [OUT_W-1:0] rtl_outputs;

  // The netlist is synthesized at the default sizes only.
  initial begin
    if (FFT_N != 1024 || WINDOW != 32 || FIFO_DEPTH != 8)
      $fatal(1, "the netlist is built for FFT_N=1024 WINDOW=32 FIFO_DEPTH=8");
  end

  // netlist
  sfu_aoa_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .adc_a_valid(adc_a_valid),
      .adc_a_i0(adc_a_i0),
      .adc_a_q0(adc_a_q0),
      .adc_a_i1(adc_a_i1),
      .adc_a_q1(adc_a_q1),
      .adc_b_valid(adc_b_valid),
      .adc_b_i0(adc_b_i0),
      .adc_b_q0(adc_b_q0),
      .adc_b_i1(adc_b_i1),
      .adc_b_q1(adc_b_q1),
      .rx_suspend(rx_suspend),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(gate_outputs[31:0]),
      .pready(gate_outputs[32]),
      .pslverr(gate_outputs[33]),
      .irq(gate_outputs[34])
  );

  // RTL twin
  sfu_aoa_rtl #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rtl (
      .clk(clk),
      .rst_n(rst_n),
      .adc_a_valid(adc_a_valid),
      .adc_a_i0(adc_a_i0),
      .adc_a_q0(adc_a_q0),
      .adc_a_i1(adc_a_i1),
      .adc_a_q1(adc_a_q1),
      .adc_b_valid(adc_b_valid),
      .adc_b_i0(adc_b_i0),
      .adc_b_q0(adc_b_q0),
      .adc_b_i1(adc_b_i1),
      .adc_b_q1(adc_b_q1),
      .rx_suspend(rx_suspend),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(rtl_outputs[31:0]),
      .pready(rtl_outputs[32]),
      .pslverr(rtl_outputs[33]),
      .irq(rtl_outputs[34])
  );

  assign prdata = gate_outputs[31:0];
  assign pready = gate_outputs[32];
  assign pslverr = gate_outputs[33];
  assign irq = gate_outputs[34];

  // every known output bit of the twin in every cycle after reset
  int mismatches = 0;
  logic [OUT_W-1:0] known;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      for (int bit_index = 0; bit_index < OUT_W; bit_index++) begin
        known[bit_index] = !$isunknown(rtl_outputs[bit_index]);
      end
      if (((gate_outputs ^ rtl_outputs) & known) !== '0) begin
        mismatches++;
        if (mismatches <= 10)
          $error(
              "netlist and RTL outputs differ at %0t: netlist %h RTL %h",
              $time,
              gate_outputs,
              rtl_outputs
          );
      end
    end
  end

  final begin
    if (mismatches > 0)
      $display("TEST gate_level FAIL (%0d cycles with differing outputs)", mismatches);
    else $display("gate level: netlist and RTL outputs agree in every cycle after reset");
  end
endmodule
