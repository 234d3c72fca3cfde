// The coherent accumulator reads, adds and writes back two indices per cycle
// in 16 banks. Index n sits in the bank given by the XOR of its 4-bit digits,
// so the pair (2m, 2m+1) of a cycle always reads two different banks. A word
// is written back four cycles after its read, long before the same index
// returns N/2 cycles later. The first symbol writes without reading, and the
// engine takes the read ports while it owns the banks.

module sfu_acq_accum #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    acq_acc_en,
    acq_acc_first,
    acq_acc_pos,
    acq_acc_in_i0,
    acq_acc_in_q0,
    acq_acc_in_i1,
    acq_acc_in_q1,
    acq_acc_engine,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    acq_acc_rd_data,
    acq_acc_bank_rd,
    acq_acc_bank_wr,
    acq_acc_pending,
    acq_acc_sat
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire acq_acc_en;
  input wire acq_acc_first;
  input wire [ACQ_CYC_W-1:0] acq_acc_pos;
  input wire [SAMPLE_W-1:0] acq_acc_in_i0;
  input wire [SAMPLE_W-1:0] acq_acc_in_q0;
  input wire [SAMPLE_W-1:0] acq_acc_in_i1;
  input wire [SAMPLE_W-1:0] acq_acc_in_q1;
  input wire acq_acc_engine;
  input wire fft_acc_rd_en;
  input wire [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  output wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;
  output wire [BANKS-1:0] acq_acc_bank_rd;
  output wire [BANKS-1:0] acq_acc_bank_wr;
  output wire acq_acc_pending;
  output reg acq_acc_sat;

  localparam DIGITS = (LOG2N + 3) / 4;
  localparam signed [ACC_WIDTH-1:0] ACC_MAX = {1'b0, {(ACC_WIDTH - 1) {1'b1}}};
  localparam signed [ACC_WIDTH-1:0] ACC_MIN = {1'b1, {(ACC_WIDTH - 1) {1'b0}}};

  // XOR of the 4-bit digits of the index
  function [BANK_SEL_W-1:0] bank_of;
    input [INDEX_W-1:0] index;
    reg [4*DIGITS-1:0] padded;
    integer digit;
    begin
      padded  = {{(4 * DIGITS - INDEX_W) {1'b0}}, index};
      bank_of = {BANK_SEL_W{1'b0}};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        bank_of = bank_of ^ padded[4*digit+:4];
      end
    end
  endfunction

  // saturation of a sum that is one bit wider than the word
  function [ACC_WIDTH-1:0] saturate;
    input [ACC_WIDTH:0] wide;
    begin
      if (wide[ACC_WIDTH] != wide[ACC_WIDTH-1]) begin
        saturate = wide[ACC_WIDTH] ? ACC_MIN : ACC_MAX;
      end else begin
        saturate = wide[ACC_WIDTH-1:0];
      end
    end
  endfunction

  function [ACC_WIDTH:0] widen;
    input [SAMPLE_W-1:0] sample;
    begin
      widen = {{(ACC_WIDTH + 1 - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
    end
  endfunction

  function [ACC_WIDTH:0] add_wide;
    input [ACC_WIDTH-1:0] total;
    input [SAMPLE_W-1:0] sample;
    begin
      add_wide = {total[ACC_WIDTH-1], total} + widen(sample);
    end
  endfunction

  function overflows;
    input [ACC_WIDTH:0] wide;
    begin
      overflows = wide[ACC_WIDTH] != wide[ACC_WIDTH-1];
    end
  endfunction

  // stage 1: read both banks
  reg acq_en_s1;
  reg acq_first_s1;
  reg [ACQ_CYC_W-1:0] acq_pos_s1;
  reg [4*SAMPLE_W-1:0] acq_samples_s1;
  wire [INDEX_W-1:0] acq_even_index_s1 = {acq_pos_s1, 1'b0};
  wire [BANK_SEL_W-1:0] acq_even_bank_s1 = bank_of(acq_even_index_s1);
  wire [BANK_SEL_W-1:0] acq_odd_bank_s1 = acq_even_bank_s1 ^ 4'd1;
  wire [BANK_AW-1:0] acq_addr_s1 = acq_pos_s1[ACQ_CYC_W-1:3];

  // stage 2: select the read words
  reg acq_en_s2;
  reg acq_first_s2;
  reg [BANK_SEL_W-1:0] acq_even_bank_s2;
  reg [BANK_AW-1:0] acq_addr_s2;
  reg [4*SAMPLE_W-1:0] acq_samples_s2;

  // stage 3: add
  reg acq_en_s3;
  reg acq_first_s3;
  reg [BANK_SEL_W-1:0] acq_even_bank_s3;
  reg [BANK_AW-1:0] acq_addr_s3;
  reg [4*SAMPLE_W-1:0] acq_samples_s3;
  reg [ACC_WORD_W-1:0] acq_even_old_s3;
  reg [ACC_WORD_W-1:0] acq_odd_old_s3;

  // stage 4: saturate
  reg acq_en_s4;
  reg acq_first_s4;
  reg [BANK_SEL_W-1:0] acq_even_bank_s4;
  reg [BANK_AW-1:0] acq_addr_s4;
  reg [4*(ACC_WIDTH+1)-1:0] acq_sums_s4;

  // stage 5: write back
  reg acq_en_s5;
  reg [BANK_SEL_W-1:0] acq_even_bank_s5;
  reg [BANK_AW-1:0] acq_addr_s5;
  reg [ACC_WORD_W-1:0] acq_even_word_s5;
  reg [ACC_WORD_W-1:0] acq_odd_word_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_en_s1 <= 1'b0;
      acq_en_s2 <= 1'b0;
      acq_en_s3 <= 1'b0;
      acq_en_s4 <= 1'b0;
      acq_en_s5 <= 1'b0;
    end else begin
      acq_en_s1 <= acq_acc_en && !acq_acc_engine;
      acq_en_s2 <= acq_en_s1;
      acq_en_s3 <= acq_en_s2;
      acq_en_s4 <= acq_en_s3;
      acq_en_s5 <= acq_en_s4;
    end
  end

  always @(posedge clk) begin
    acq_first_s1 <= acq_acc_first;
    acq_pos_s1 <= acq_acc_pos;
    acq_samples_s1 <= {acq_acc_in_q1, acq_acc_in_i1, acq_acc_in_q0, acq_acc_in_i0};
    acq_first_s2 <= acq_first_s1;
    acq_even_bank_s2 <= acq_even_bank_s1;
    acq_addr_s2 <= acq_addr_s1;
    acq_samples_s2 <= acq_samples_s1;
    acq_first_s3 <= acq_first_s2;
    acq_even_bank_s3 <= acq_even_bank_s2;
    acq_addr_s3 <= acq_addr_s2;
    acq_samples_s3 <= acq_samples_s2;
    acq_first_s4 <= acq_first_s3;
    acq_even_bank_s4 <= acq_even_bank_s3;
    acq_addr_s4 <= acq_addr_s3;
    acq_even_bank_s5 <= acq_even_bank_s4;
    acq_addr_s5 <= acq_addr_s4;
  end

  // bank select
  // The selected words are registered before the add, because the macro's
  // clock to output delay, the 16-way select and the add do not fit one cycle.
  // The first symbol clears them here rather than choosing a load behind the
  // add, which kept the flag's fan-out on the adders' outputs.
  wire [BANKS*ACC_WORD_W-1:0] acq_bank_data;
  wire [ACC_WORD_W-1:0] acq_old_mask = {ACC_WORD_W{!acq_first_s2}};

  always @(posedge clk) begin
    acq_even_old_s3 <= acq_bank_data[acq_even_bank_s2*ACC_WORD_W+:ACC_WORD_W] & acq_old_mask;
    acq_odd_old_s3  <= acq_bank_data[{acq_even_bank_s2[BANK_SEL_W-1:1], !acq_even_bank_s2[0]}*ACC_WORD_W+:ACC_WORD_W] & acq_old_mask;
  end

  // add
  always @(posedge clk) begin
    acq_sums_s4 <= {
      add_wide(acq_odd_old_s3[ACC_WIDTH+:ACC_WIDTH], acq_samples_s3[3*SAMPLE_W+:SAMPLE_W]),
      add_wide(acq_odd_old_s3[0+:ACC_WIDTH], acq_samples_s3[2*SAMPLE_W+:SAMPLE_W]),
      add_wide(acq_even_old_s3[ACC_WIDTH+:ACC_WIDTH], acq_samples_s3[SAMPLE_W+:SAMPLE_W]),
      add_wide(acq_even_old_s3[0+:ACC_WIDTH], acq_samples_s3[0+:SAMPLE_W])
    };
  end

  // saturate
  always @(posedge clk) begin
    acq_even_word_s5 <= {
      saturate(acq_sums_s4[1*(ACC_WIDTH+1)+:ACC_WIDTH+1]), saturate(acq_sums_s4[0+:ACC_WIDTH+1])
    };
    acq_odd_word_s5 <= {
      saturate(acq_sums_s4[3*(ACC_WIDTH+1)+:ACC_WIDTH+1]),
      saturate(acq_sums_s4[2*(ACC_WIDTH+1)+:ACC_WIDTH+1])
    };
  end

  // sticky saturation of the frame
  // The first symbol only writes, so it clears the flag and no later symbol
  // of the frame can. The flag holds until the next frame's first symbol.
  wire acq_sat_s4 = overflows(
      acq_sums_s4[0+:ACC_WIDTH+1]
  ) || overflows(
      acq_sums_s4[1*(ACC_WIDTH+1)+:ACC_WIDTH+1]
  ) || overflows(
      acq_sums_s4[2*(ACC_WIDTH+1)+:ACC_WIDTH+1]
  ) || overflows(
      acq_sums_s4[3*(ACC_WIDTH+1)+:ACC_WIDTH+1]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_acc_sat <= 1'b0;
    end else if (acq_en_s4 && acq_first_s4) begin
      acq_acc_sat <= 1'b0;
    end else if (acq_en_s4 && acq_sat_s4) begin
      acq_acc_sat <= 1'b1;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire acq_own_read = acq_en_s1 && !acq_first_s1 && ((acq_even_bank_s1 == bank) || (acq_odd_bank_s1 == bank));
      wire acq_own_write = acq_en_s5 && ((acq_even_bank_s5 == bank) || ((acq_even_bank_s5 ^ 4'd1) == bank));
      wire acq_read_en = acq_acc_engine ? fft_acc_rd_en : acq_own_read;
      wire [BANK_AW-1:0] acq_read_addr = acq_acc_engine ? fft_acc_rd_addr[bank*BANK_AW+:BANK_AW] : acq_addr_s1;

      sfu_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ACC_WORD_W)
      ) u_bank (
          .clk(clk),
          .rd_en(acq_read_en),
          .rd_addr(acq_read_addr),
          .rd_data(acq_bank_data[bank*ACC_WORD_W+:ACC_WORD_W]),
          .wr_en(acq_own_write),
          .wr_addr(acq_addr_s5),
          .wr_data((acq_even_bank_s5 == bank) ? acq_even_word_s5 : acq_odd_word_s5)
      );

      assign acq_acc_bank_rd[bank] = acq_own_read;
      assign acq_acc_bank_wr[bank] = acq_own_write;
    end
  endgenerate

  assign acq_acc_rd_data = acq_bank_data;
  assign acq_acc_pending = acq_en_s1 || acq_en_s2 || acq_en_s3 || acq_en_s4 || acq_en_s5;

endmodule
