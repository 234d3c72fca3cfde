// Gate-level stand-in for sfu_top, with the netlist on the ports and an RTL
// twin for the inner nets that the testbench probes

module sfu_top #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8,
    parameter ACC_WIDTH = 20,
    parameter FIFO_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
    input wire adc_valid,
    input wire [7:0] adc_i0,
    input wire [7:0] adc_q0,
    input wire [7:0] adc_i1,
    input wire [7:0] adc_q1,
    output wire dac_pulse_valid,
    output wire dac_pulse_lane,
    output wire dac_pulse_neg,
    output wire [5:0] dac_fine_delay,
    output wire dac_tx_active,
    output wire dac_payload_start,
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
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire m_axis_tlast,
    output wire [1:0] m_axis_tuser,
    output wire irq
);

  localparam int OUT_W = 1 + 1 + 1 + 6 + 1 + 1 + 32 + 1 + 1 + 1 + 64 + 1 + 2 + 1;

  wire [OUT_W-1:0] gate_outputs;
  wire [OUT_W-1:0] rtl_outputs;

  // netlist
  sfu_top_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_i0(adc_i0),
      .adc_q0(adc_q0),
      .adc_i1(adc_i1),
      .adc_q1(adc_q1),
      .dac_pulse_valid(gate_outputs[0]),
      .dac_pulse_lane(gate_outputs[1]),
      .dac_pulse_neg(gate_outputs[2]),
      .dac_fine_delay(gate_outputs[8:3]),
      .dac_tx_active(gate_outputs[9]),
      .dac_payload_start(gate_outputs[10]),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(gate_outputs[42:11]),
      .pready(gate_outputs[43]),
      .pslverr(gate_outputs[44]),
      .m_axis_tvalid(gate_outputs[45]),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(gate_outputs[109:46]),
      .m_axis_tlast(gate_outputs[110]),
      .m_axis_tuser(gate_outputs[112:111]),
      .irq(gate_outputs[113])
  );

  // RTL twin
  sfu_top_rtl #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_rtl (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_i0(adc_i0),
      .adc_q0(adc_q0),
      .adc_i1(adc_i1),
      .adc_q1(adc_q1),
      .dac_pulse_valid(rtl_outputs[0]),
      .dac_pulse_lane(rtl_outputs[1]),
      .dac_pulse_neg(rtl_outputs[2]),
      .dac_fine_delay(rtl_outputs[8:3]),
      .dac_tx_active(rtl_outputs[9]),
      .dac_payload_start(rtl_outputs[10]),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(rtl_outputs[42:11]),
      .pready(rtl_outputs[43]),
      .pslverr(rtl_outputs[44]),
      .m_axis_tvalid(rtl_outputs[45]),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(rtl_outputs[109:46]),
      .m_axis_tlast(rtl_outputs[110]),
      .m_axis_tuser(rtl_outputs[112:111]),
      .irq(rtl_outputs[113])
  );

  assign dac_pulse_valid = gate_outputs[0];
  assign dac_pulse_lane = gate_outputs[1];
  assign dac_pulse_neg = gate_outputs[2];
  assign dac_fine_delay = gate_outputs[8:3];
  assign dac_tx_active = gate_outputs[9];
  assign dac_payload_start = gate_outputs[10];
  assign prdata = gate_outputs[42:11];
  assign pready = gate_outputs[43];
  assign pslverr = gate_outputs[44];
  assign m_axis_tvalid = gate_outputs[45];
  assign m_axis_tdata = gate_outputs[109:46];
  assign m_axis_tlast = gate_outputs[110];
  assign m_axis_tuser = gate_outputs[112:111];
  assign irq = gate_outputs[113];

  // inner nets of the testbench's probes
  wire [39:0] sys_time = u_rtl.sys_time;
  wire trk_result_valid = u_rtl.trk_result_valid;
  wire tsu_rx_result_valid = u_rtl.tsu_rx_result_valid;
  wire [127:0] trk_result_entry = u_rtl.trk_result_entry;
  wire host_cmd_valid = u_rtl.host_cmd_valid;
  wire rng_cmd_ready = u_rtl.rng_cmd_ready;
  wire host_tx_req = u_rtl.host_tx_req;

  // The twin leaves some outputs unknown (prdata of a RAM that was never
  // written, tdata between beats), so only its known bits are compared.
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
  end
endmodule
