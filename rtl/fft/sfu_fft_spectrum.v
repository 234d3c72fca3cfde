// Code spectrum table of the correlation engine

module sfu_fft_spectrum #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    fft_spec_cap_s9,
    fft_spec_cap_group_s9,
    fft_spec_cap_data_s9,
    fft_spec_rd_en_s0,
    fft_spec_rd_group_s0,
    fft_spec_rd_data_s1
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // capture from the butterflies, four values of one group
  input wire fft_spec_cap_s9;
  input wire [GROUP_W-1:0] fft_spec_cap_group_s9;
  input wire [FFT_SPEC_BANKS*CIR_WORD_W-1:0] fft_spec_cap_data_s9;

  // table read, data the cycle after
  input wire fft_spec_rd_en_s0;
  input wire [GROUP_W-1:0] fft_spec_rd_group_s0;
  output wire [FFT_SPEC_BANKS*FFT_SPEC_WORD_W-1:0] fft_spec_rd_data_s1;

  localparam [CIR_W-1:0] SPEC_ROUND = 1 << (FFT_SPEC_SHIFT - 1);

  // round to the table format
  function [FFT_SPEC_W-1:0] spec_round;
    input [CIR_W-1:0] value;
    // the table keeps the middle bits, the analysis bounds the top ones
    // verilator lint_off UNUSEDSIGNAL
    reg [CIR_W-1:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    begin
      sum = value + SPEC_ROUND;
      spec_round = sum[FFT_SPEC_SHIFT+:FFT_SPEC_W];
    end
  endfunction

  reg fft_spec_wr_en_s10;
  reg [GROUP_W-1:0] fft_spec_wr_group_s10;
  reg [FFT_SPEC_BANKS*FFT_SPEC_WORD_W-1:0] fft_spec_wr_data_s10;

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_spec_wr_en_s10 <= 1'b0;
      fft_spec_wr_group_s10 <= {GROUP_W{1'b0}};
    end else begin
      fft_spec_wr_en_s10 <= fft_spec_cap_s9;
      fft_spec_wr_group_s10 <= fft_spec_cap_group_s9;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < FFT_SPEC_BANKS; k = k + 1) begin
      fft_spec_wr_data_s10[k*FFT_SPEC_WORD_W+:FFT_SPEC_W] <= spec_round(
          fft_spec_cap_data_s9[k*CIR_WORD_W+:CIR_W]
      );
      fft_spec_wr_data_s10[k*FFT_SPEC_WORD_W+FFT_SPEC_W+:FFT_SPEC_W] <= spec_round(
          fft_spec_cap_data_s9[k*CIR_WORD_W+CIR_W+:CIR_W]
      );
    end
  end

  // Entry q holds C(bitrev(q)) in bank q mod 4 at address q / 4. The last
  // forward pass of a spectrum run produces four entries per cycle in that
  // order, and the multiply pass reads two of them per cycle.
  genvar bank;
  generate
    for (bank = 0; bank < FFT_SPEC_BANKS; bank = bank + 1) begin : g_bank
      sfu_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(FFT_SPEC_WORD_W)
      ) u_ram (
          .clk(clk),
          .rd_en(fft_spec_rd_en_s0),
          .rd_addr(fft_spec_rd_group_s0),
          .rd_data(fft_spec_rd_data_s1[bank*FFT_SPEC_WORD_W+:FFT_SPEC_WORD_W]),
          .wr_en(fft_spec_wr_en_s10),
          .wr_addr(fft_spec_wr_group_s10),
          .wr_data(fft_spec_wr_data_s10[bank*FFT_SPEC_WORD_W+:FFT_SPEC_WORD_W])
      );
    end
  endgenerate

endmodule
