// System time counter with the host load

module sfu_fe_timebase (
    clk,
    rst_n,
    host_tb_load,
    host_tb_load_value,
    fe_time_cycle,
    sys_time
);

  // The shared constants serve every unit, so most are unused here.
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // load of bits 39:7
  input wire host_tb_load;
  input wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  // cycle count and time
  output wire [TIME_CYCLE_W-1:0] fe_time_cycle;
  output wire [TIME_W-1:0] sys_time;

  localparam TIME_LOW_W = 16;
  localparam TIME_HIGH_W = TIME_CYCLE_W - TIME_LOW_W;

  reg [ TIME_LOW_W-1:0] fe_time_low;
  reg [TIME_HIGH_W-1:0] fe_time_high;

  // We split the 33-bit cycle count in two so that no carry chain is longer
  // than 17 bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_time_low  <= {TIME_LOW_W{1'b0}};
      fe_time_high <= {TIME_HIGH_W{1'b0}};
    end else if (host_tb_load) begin
      fe_time_low  <= host_tb_load_value[TIME_LOW_W-1:0];
      fe_time_high <= host_tb_load_value[TIME_CYCLE_W-1:TIME_LOW_W];
    end else begin
      fe_time_low <= fe_time_low + 1'b1;
      if (&fe_time_low) fe_time_high <= fe_time_high + 1'b1;
    end
  end

  assign fe_time_cycle = {fe_time_high, fe_time_low};
  assign sys_time = {fe_time_cycle, {TIME_CYCLE_LSB{1'b0}}};

endmodule
