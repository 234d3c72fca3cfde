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
    acc_en,
    acc_first,
    acc_pos,
    acc_in_i0,
    acc_in_q0,
    acc_in_i1,
    acc_in_q1,
    acc_engine,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    acq_acc_rd_data,
    acc_bank_rd,
    acc_bank_wr,
    acc_pending,
    acc_sat
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire acc_en;
  input wire acc_first;
  input wire [ACQ_CYC_W-1:0] acc_pos;
  input wire [SAMPLE_W-1:0] acc_in_i0;
  input wire [SAMPLE_W-1:0] acc_in_q0;
  input wire [SAMPLE_W-1:0] acc_in_i1;
  input wire [SAMPLE_W-1:0] acc_in_q1;
  input wire acc_engine;
  input wire fft_acc_rd_en;
  input wire [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  output wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;
  output wire [BANKS-1:0] acc_bank_rd;
  output wire [BANKS-1:0] acc_bank_wr;
  output wire acc_pending;
  output reg acc_sat;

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
  reg en_s1;
  reg first_s1;
  reg [ACQ_CYC_W-1:0] pos_s1;
  reg [4*SAMPLE_W-1:0] samples_s1;
  wire [INDEX_W-1:0] even_index_s1 = {pos_s1, 1'b0};
  wire [BANK_SEL_W-1:0] even_bank_s1 = bank_of(even_index_s1);
  wire [BANK_SEL_W-1:0] odd_bank_s1 = even_bank_s1 ^ 4'd1;
  wire [BANK_AW-1:0] addr_s1 = pos_s1[ACQ_CYC_W-1:3];

  // stage 2: select the read words
  reg en_s2;
  reg first_s2;
  reg [BANK_SEL_W-1:0] even_bank_s2;
  reg [BANK_AW-1:0] addr_s2;
  reg [4*SAMPLE_W-1:0] samples_s2;

  // stage 3: add
  reg en_s3;
  reg first_s3;
  reg [BANK_SEL_W-1:0] even_bank_s3;
  reg [BANK_AW-1:0] addr_s3;
  reg [4*SAMPLE_W-1:0] samples_s3;
  reg [ACC_WORD_W-1:0] even_old_s3;
  reg [ACC_WORD_W-1:0] odd_old_s3;

  // stage 4: saturate
  reg en_s4;
  reg first_s4;
  reg [BANK_SEL_W-1:0] even_bank_s4;
  reg [BANK_AW-1:0] addr_s4;
  reg [4*(ACC_WIDTH+1)-1:0] sums_s4;

  // stage 5: write back
  reg en_s5;
  reg [BANK_SEL_W-1:0] even_bank_s5;
  reg [BANK_AW-1:0] addr_s5;
  reg [ACC_WORD_W-1:0] even_word_s5;
  reg [ACC_WORD_W-1:0] odd_word_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1 <= 1'b0;
      en_s2 <= 1'b0;
      en_s3 <= 1'b0;
      en_s4 <= 1'b0;
      en_s5 <= 1'b0;
    end else begin
      en_s1 <= acc_en && !acc_engine;
      en_s2 <= en_s1;
      en_s3 <= en_s2;
      en_s4 <= en_s3;
      en_s5 <= en_s4;
    end
  end

  always @(posedge clk) begin
    first_s1 <= acc_first;
    pos_s1 <= acc_pos;
    samples_s1 <= {acc_in_q1, acc_in_i1, acc_in_q0, acc_in_i0};
    first_s2 <= first_s1;
    even_bank_s2 <= even_bank_s1;
    addr_s2 <= addr_s1;
    samples_s2 <= samples_s1;
    first_s3 <= first_s2;
    even_bank_s3 <= even_bank_s2;
    addr_s3 <= addr_s2;
    samples_s3 <= samples_s2;
    first_s4 <= first_s3;
    even_bank_s4 <= even_bank_s3;
    addr_s4 <= addr_s3;
    even_bank_s5 <= even_bank_s4;
    addr_s5 <= addr_s4;
  end

  // bank select
  // The selected words are registered before the add, because the macro's
  // clock to output delay, the 16-way select and the add do not fit one cycle.
  wire [BANKS*ACC_WORD_W-1:0] bank_data;

  always @(posedge clk) begin
    even_old_s3 <= bank_data[even_bank_s2*ACC_WORD_W+:ACC_WORD_W];
    odd_old_s3  <= bank_data[{even_bank_s2[BANK_SEL_W-1:1], !even_bank_s2[0]}*ACC_WORD_W+:ACC_WORD_W];
  end

  // add, or load for the first symbol
  always @(posedge clk) begin
    if (first_s3) begin
      sums_s4 <= {
        widen(samples_s3[3*SAMPLE_W+:SAMPLE_W]),
        widen(samples_s3[2*SAMPLE_W+:SAMPLE_W]),
        widen(samples_s3[SAMPLE_W+:SAMPLE_W]),
        widen(samples_s3[0+:SAMPLE_W])
      };
    end else begin
      sums_s4 <= {
        add_wide(odd_old_s3[ACC_WIDTH+:ACC_WIDTH], samples_s3[3*SAMPLE_W+:SAMPLE_W]),
        add_wide(odd_old_s3[0+:ACC_WIDTH], samples_s3[2*SAMPLE_W+:SAMPLE_W]),
        add_wide(even_old_s3[ACC_WIDTH+:ACC_WIDTH], samples_s3[SAMPLE_W+:SAMPLE_W]),
        add_wide(even_old_s3[0+:ACC_WIDTH], samples_s3[0+:SAMPLE_W])
      };
    end
  end

  // saturate
  always @(posedge clk) begin
    even_word_s5 <= {
      saturate(sums_s4[1*(ACC_WIDTH+1)+:ACC_WIDTH+1]), saturate(sums_s4[0+:ACC_WIDTH+1])
    };
    odd_word_s5 <= {
      saturate(sums_s4[3*(ACC_WIDTH+1)+:ACC_WIDTH+1]), saturate(sums_s4[2*(ACC_WIDTH+1)+:ACC_WIDTH+1])
    };
  end

  // sticky saturation of the frame
  // The first symbol only writes, so it clears the flag and no later symbol
  // of the frame can. The flag holds until the next frame's first symbol.
  wire sat_s4 = overflows(sums_s4[0+:ACC_WIDTH+1]) || overflows(sums_s4[1*(ACC_WIDTH+1)+:ACC_WIDTH+1]) ||
      overflows(sums_s4[2*(ACC_WIDTH+1)+:ACC_WIDTH+1]) || overflows(sums_s4[3*(ACC_WIDTH+1)+:ACC_WIDTH+1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sat <= 1'b0;
    end else if (en_s4 && first_s4) begin
      acc_sat <= 1'b0;
    end else if (en_s4 && sat_s4) begin
      acc_sat <= 1'b1;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire own_read = en_s1 && !first_s1 && ((even_bank_s1 == bank) || (odd_bank_s1 == bank));
      wire own_write = en_s5 && ((even_bank_s5 == bank) || ((even_bank_s5 ^ 4'd1) == bank));
      wire read_en = acc_engine ? fft_acc_rd_en : own_read;
      wire [BANK_AW-1:0] read_addr = acc_engine ? fft_acc_rd_addr[bank*BANK_AW+:BANK_AW] : addr_s1;

      sfu_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(ACC_WORD_W)
      ) u_bank (
          .clk(clk),
          .rd_en(read_en),
          .rd_addr(read_addr),
          .rd_data(bank_data[bank*ACC_WORD_W+:ACC_WORD_W]),
          .wr_en(own_write),
          .wr_addr(addr_s5),
          .wr_data((even_bank_s5 == bank) ? even_word_s5 : odd_word_s5)
      );

      assign acc_bank_rd[bank] = own_read;
      assign acc_bank_wr[bank] = own_write;
    end
  endgenerate

  assign acq_acc_rd_data = bank_data;
  assign acc_pending = en_s1 || en_s2 || en_s3 || en_s4 || en_s5;

endmodule
