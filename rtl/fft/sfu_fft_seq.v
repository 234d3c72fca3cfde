// Pass sequencer and address control of the correlation engine.
// We step through the passes of a frame (forward, spectrum multiply, inverse)
// or of a code spectrum run (forward only), one group of 16 points per cycle,
// and turn the pass and group counters into per-bank addresses, crossbar
// settings and twiddle exponents. The write side recomputes the same from the
// counters delayed by the butterfly pipeline, since the writes are in place.

module sfu_fft_seq #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    fft_frame_start,
    fft_spec_start,
    fft_abort,
    fft_seq_busy,
    fft_seq_done,
    fft_rd_en_s0,
    fft_rd_addr_s0,
    fft_rd_rot_s0,
    fft_rd_xor_s0,
    fft_rd_pass_s0,
    fft_from_acc_s0,
    fft_from_code_s0,
    fft_acc_last_s0,
    fft_mult_s0,
    fft_half_s0,
    fft_inverse_s0,
    fft_halve_s0,
    fft_spec_cap_s0,
    fft_group_s0,
    fft_tw_exp_s0,
    fft_wr_en_s9,
    fft_wr_addr_s9,
    fft_wr_rot_s9,
    fft_wr_xor_s9,
    fft_wr_pass_s9,
    fft_wr_frame_s9
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  input wire fft_frame_start;
  input wire fft_spec_start;
  input wire fft_abort;
  output reg fft_seq_busy;
  output reg fft_seq_done;

  // read issue
  output reg [BANKS-1:0] fft_rd_en_s0;
  output reg [BANKS*BANK_AW-1:0] fft_rd_addr_s0;
  output reg [FFT_ROT_W-1:0] fft_rd_rot_s0;
  output reg [BANK_SEL_W-1:0] fft_rd_xor_s0;
  output reg [FFT_PASS_W-1:0] fft_rd_pass_s0;
  output reg fft_from_acc_s0;
  output reg fft_from_code_s0;
  output reg fft_acc_last_s0;
  output reg fft_mult_s0;
  output reg fft_half_s0;
  output reg fft_inverse_s0;
  output reg fft_halve_s0;
  output reg fft_spec_cap_s0;
  output reg [GROUP_W-1:0] fft_group_s0;
  output reg [FFT_BFLY*FFT_TW_EXP_W-1:0] fft_tw_exp_s0;

  // write side, one cycle ahead of the bank write
  output reg [BANKS-1:0] fft_wr_en_s9;
  output reg [BANKS*BANK_AW-1:0] fft_wr_addr_s9;
  output reg [FFT_ROT_W-1:0] fft_wr_rot_s9;
  output reg [BANK_SEL_W-1:0] fft_wr_xor_s9;
  output reg [FFT_PASS_W-1:0] fft_wr_pass_s9;
  output reg fft_wr_frame_s9;

  localparam GROUPS = FFT_N / 16;
  localparam COUNT_W = GROUP_W + 1;
  localparam [FFT_PASS_W-1:0] PASS_MULT = LOG2N;
  localparam [FFT_PASS_W-1:0] PASS_LAST_FRAME = 2 * LOG2N;
  localparam [FFT_PASS_W-1:0] PASS_LAST_SPEC = LOG2N - 1;
  localparam integer GROUP_LAST = GROUPS - 1;
  localparam integer GROUP_LAST_MULT = 2 * GROUPS - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = GROUP_LAST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_LAST_MULT = GROUP_LAST_MULT[COUNT_W-1:0];
  localparam WR_DELAY = FFT_LAT - 1;
  localparam [BANKS-1:0] LOWER_BANKS = 16'h00ff;
  localparam [BANKS-1:0] UPPER_BANKS = 16'hff00;
  localparam [BANK_SEL_W-1:0] TOP_BANK_BIT = 4'b1000;

  // idle cycles between passes
  localparam integer GAP = fft_pass_idle(FFT_N);
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_CYCLES = GAP[GAP_W-1:0];

  // index arithmetic
  function [FFT_PASS_W-1:0] pass_bit;
    input [FFT_PASS_W-1:0] pass;
    begin
      if (pass < PASS_MULT) pass_bit = PASS_MULT - 1 - pass;
      else if (pass == PASS_MULT) pass_bit = 3;
      else pass_bit = pass - PASS_MULT - 1;
    end
  endfunction

  function [FFT_PASS_W-1:0] pass_base;
    input [FFT_PASS_W-1:0] pass;
    reg [FFT_PASS_W-1:0] bit_pos;
    begin
      bit_pos   = pass_bit(pass);
      pass_base = (bit_pos >= 3) ? bit_pos - 3 : 0;
    end
  endfunction

  function [GROUP_W-1:0] pass_group;
    input [FFT_PASS_W-1:0] pass;
    input [COUNT_W-1:0] count;
    begin
      if (pass == PASS_MULT) pass_group = count[COUNT_W-1:1];
      else pass_group = count[GROUP_W-1:0];
    end
  endfunction

  // index of the group's point with all window bits zero
  // A pass's base is at most GROUP_W, so the bits below it come from the
  // group. The base register is wider, so the group is read through a copy
  // as wide as the index, whose top bits are zero.
  function [INDEX_W-1:0] group_index;
    input [GROUP_W-1:0] group;
    input [FFT_PASS_W-1:0] base;
    integer j;
    integer low;
    reg [INDEX_W-1:0] group_wide;
    begin
      group_index = {INDEX_W{1'b0}};
      group_wide = {{FFT_WINDOW_W{1'b0}}, group};
      low = {{(32 - FFT_PASS_W) {1'b0}}, base};
      for (j = 0; j < INDEX_W; j = j + 1) begin
        if (j < low) group_index[j] = group_wide[j];
        else if (j >= low + FFT_WINDOW_W) group_index[j] = group[j-FFT_WINDOW_W];
      end
    end
  endfunction

  function [BANK_SEL_W-1:0] digit_xor;
    input [INDEX_W-1:0] index;
    integer j;
    begin
      digit_xor = {BANK_SEL_W{1'b0}};
      for (j = 0; j < INDEX_W; j = j + 1)
      digit_xor[j%BANK_SEL_W] = digit_xor[j%BANK_SEL_W] ^ index[j];
    end
  endfunction

  function [FFT_WINDOW_W-1:0] rotr4;
    input [FFT_WINDOW_W-1:0] value;
    input [FFT_ROT_W-1:0] amount;
    // verilator lint_off UNUSEDSIGNAL
    reg [2*FFT_WINDOW_W-1:0] doubled;
    // verilator lint_on UNUSEDSIGNAL
    begin
      doubled = {value, value} >> amount;
      rotr4   = doubled[FFT_WINDOW_W-1:0];
    end
  endfunction

  // per-bank word address of a group
  function [BANKS*BANK_AW-1:0] bank_addr;
    input [INDEX_W-1:0] base_index;
    input [FFT_PASS_W-1:0] base;
    input [BANK_SEL_W-1:0] xor_mask;
    integer b;
    // the low digit of a point is its bank, not part of the address
    // verilator lint_off UNUSEDSIGNAL
    reg [INDEX_W-1:0] index;
    // verilator lint_on UNUSEDSIGNAL
    begin
      bank_addr = {BANKS * BANK_AW{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        index = base_index |
            ({{(INDEX_W - FFT_WINDOW_W) {1'b0}}, rotr4(b[3:0] ^ xor_mask, base[1:0])} << base);
        bank_addr[b*BANK_AW+:BANK_AW] = index[INDEX_W-1:BANK_SEL_W];
      end
    end
  endfunction

  // Twiddle exponent of each butterfly's lower point. A forward pass takes
  // the index bits above the pair bit in reverse order, an inverse pass the
  // bits below it, both shifted so the exponent counts in units of W_N.
  function [FFT_BFLY*FFT_TW_EXP_W-1:0] twiddle_exp;
    input [INDEX_W-1:0] base_index;
    input [FFT_PASS_W-1:0] bit_pos;
    input [FFT_PASS_W-1:0] base;
    input forward;
    integer i;
    integer j;
    reg [FFT_ROT_W-1:0] lane_rot;
    reg [INDEX_W-1:0] index;
    reg [INDEX_W-1:0] reversed;
    // verilator lint_off UNUSEDSIGNAL
    reg [INDEX_W-1:0] kept;
    // verilator lint_on UNUSEDSIGNAL
    reg [FFT_WINDOW_W-1:0] lane;
    begin
      twiddle_exp = {FFT_BFLY * FFT_TW_EXP_W{1'b0}};
      lane_rot = 2'd3 - bit_pos[1:0] + base[1:0];
      for (i = 0; i < FFT_BFLY; i = i + 1) begin
        lane  = i[3:0];
        index = base_index | ({{(INDEX_W - FFT_WINDOW_W) {1'b0}}, rotr4(lane, lane_rot)} << base);
        for (j = 0; j < INDEX_W; j = j + 1) reversed[j] = index[INDEX_W-1-j];
        if (forward) kept = reversed << (bit_pos + 1'b1);
        else kept = index << (PASS_MULT - bit_pos);
        twiddle_exp[i*FFT_TW_EXP_W+:FFT_TW_EXP_W] = kept[INDEX_W-1:1];
      end
    end
  endfunction

  // pass and group counters
  reg fft_seq_run;
  reg fft_seq_spec;
  reg [FFT_PASS_W-1:0] fft_seq_pass;
  reg [COUNT_W-1:0] fft_seq_count;
  reg [GAP_W-1:0] fft_seq_gap;

  // The pass decode is registered beside the pass counter, because the
  // twiddle exponents behind it missed the clock when decoded in the issue
  // cycle.
  reg [FFT_PASS_W-1:0] fft_seq_bit;
  reg [FFT_PASS_W-1:0] fft_seq_base;
  reg fft_seq_forward;

  wire fft_seq_issue = fft_seq_run && (fft_seq_gap == {GAP_W{1'b0}});
  wire fft_seq_mult = (fft_seq_pass == PASS_MULT);
  wire fft_seq_pass_end = fft_seq_mult ? (fft_seq_count == COUNT_LAST_MULT) : (fft_seq_count == COUNT_LAST);
  wire fft_seq_last_pass = fft_seq_spec ? (fft_seq_pass == PASS_LAST_SPEC) : (fft_seq_pass == PASS_LAST_FRAME);
  wire fft_seq_issue_last = fft_seq_issue && fft_seq_pass_end && fft_seq_last_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_seq_run <= 1'b0;
      fft_seq_spec <= 1'b0;
      fft_seq_pass <= {FFT_PASS_W{1'b0}};
      fft_seq_count <= {COUNT_W{1'b0}};
      fft_seq_gap <= {GAP_W{1'b0}};
      fft_seq_bit <= pass_bit({FFT_PASS_W{1'b0}});
      fft_seq_base <= pass_base({FFT_PASS_W{1'b0}});
      fft_seq_forward <= 1'b1;
    end else if (fft_abort) begin
      fft_seq_run <= 1'b0;
    end else if (fft_frame_start || fft_spec_start) begin
      fft_seq_run <= 1'b1;
      fft_seq_spec <= fft_spec_start;
      fft_seq_pass <= {FFT_PASS_W{1'b0}};
      fft_seq_count <= {COUNT_W{1'b0}};
      fft_seq_gap <= {GAP_W{1'b0}};
      fft_seq_bit <= pass_bit({FFT_PASS_W{1'b0}});
      fft_seq_base <= pass_base({FFT_PASS_W{1'b0}});
      fft_seq_forward <= 1'b1;
    end else if (fft_seq_run) begin
      if (!fft_seq_issue) begin
        fft_seq_gap <= fft_seq_gap - 1'b1;
      end else if (fft_seq_pass_end) begin
        fft_seq_count <= {COUNT_W{1'b0}};
        fft_seq_gap   <= GAP_CYCLES;
        if (fft_seq_last_pass) begin
          fft_seq_run <= 1'b0;
        end else begin
          fft_seq_pass <= fft_seq_pass + 1'b1;
          fft_seq_bit <= pass_bit(fft_seq_pass + 1'b1);
          fft_seq_base <= pass_base(fft_seq_pass + 1'b1);
          fft_seq_forward <= (fft_seq_pass + 1'b1) < PASS_MULT;
        end
      end else begin
        fft_seq_count <= fft_seq_count + 1'b1;
      end
    end
  end

  // Read issue. The multiply pass flips the top crossbar bit for its lower
  // half so that its eight points always reach the upper butterfly inputs.
  // Only the low bits of the paired index bit set the rotation.
  // verilator lint_off UNUSEDSIGNAL
  wire [FFT_PASS_W-1:0] fft_rd_bit = fft_seq_bit;
  wire [FFT_PASS_W-1:0] fft_wr_bit;
  // verilator lint_on UNUSEDSIGNAL
  wire [FFT_PASS_W-1:0] fft_rd_base = fft_seq_base;
  wire [GROUP_W-1:0] fft_rd_group = pass_group(fft_seq_pass, fft_seq_count);
  wire [INDEX_W-1:0] fft_rd_index = group_index(fft_rd_group, fft_rd_base);
  wire [BANK_SEL_W-1:0] fft_rd_xor = digit_xor(fft_rd_index);
  wire [BANKS-1:0] fft_rd_half_banks = fft_seq_count[0] ^ fft_rd_xor[3] ? UPPER_BANKS : LOWER_BANKS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_rd_en_s0     <= {BANKS{1'b0}};
      fft_rd_addr_s0   <= {BANKS * BANK_AW{1'b0}};
      fft_rd_rot_s0    <= 2'd0;
      fft_rd_xor_s0    <= {BANK_SEL_W{1'b0}};
      fft_rd_pass_s0   <= {FFT_PASS_W{1'b0}};
      fft_from_acc_s0  <= 1'b0;
      fft_from_code_s0 <= 1'b0;
      fft_acc_last_s0  <= 1'b0;
      fft_mult_s0      <= 1'b0;
      fft_half_s0      <= 1'b0;
      fft_inverse_s0   <= 1'b0;
      fft_halve_s0     <= 1'b0;
      fft_spec_cap_s0  <= 1'b0;
      fft_group_s0     <= {GROUP_W{1'b0}};
      fft_tw_exp_s0    <= {FFT_BFLY * FFT_TW_EXP_W{1'b0}};
    end else begin
      fft_rd_en_s0 <= (fft_seq_issue && !fft_abort) ? (fft_seq_mult ? fft_rd_half_banks : {BANKS{1'b1}}) :
          {BANKS{1'b0}};
      fft_rd_addr_s0 <= bank_addr(fft_rd_index, fft_rd_base, fft_rd_xor);
      fft_rd_rot_s0 <= fft_rd_bit[1:0] + 2'd1;
      fft_rd_xor_s0 <= fft_rd_xor ^ ((fft_seq_mult && !fft_seq_count[0]) ? TOP_BANK_BIT : {BANK_SEL_W{1'b0}});
      fft_rd_pass_s0 <= fft_seq_pass;
      fft_from_acc_s0 <= fft_seq_issue && !fft_abort && !fft_seq_spec && (fft_seq_pass == 0);
      fft_from_code_s0 <= fft_seq_issue && !fft_abort && fft_seq_spec && (fft_seq_pass == 0);
      fft_acc_last_s0 <= fft_seq_issue && !fft_abort && !fft_seq_spec && (fft_seq_pass == 0) && fft_seq_pass_end;
      fft_mult_s0 <= fft_seq_mult;
      fft_half_s0 <= fft_seq_count[0];
      fft_inverse_s0 <= fft_seq_pass > PASS_MULT;
      fft_halve_s0 <= fft_seq_pass <= PASS_MULT;
      fft_spec_cap_s0 <= fft_seq_issue && !fft_abort && fft_seq_spec && (fft_seq_pass == PASS_LAST_SPEC);
      fft_group_s0 <= fft_rd_group;
      fft_tw_exp_s0 <= twiddle_exp(fft_rd_index, fft_seq_bit, fft_seq_base, fft_seq_forward);
    end
  end

  // counters delayed to the write side
  reg [WR_DELAY-1:0] fft_delay_valid;
  reg [WR_DELAY-1:0] fft_delay_last;
  reg [WR_DELAY-1:0] fft_delay_spec;
  reg [WR_DELAY*FFT_PASS_W-1:0] fft_delay_pass;
  reg [WR_DELAY*COUNT_W-1:0] fft_delay_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_delay_valid <= {WR_DELAY{1'b0}};
      fft_delay_last  <= {WR_DELAY{1'b0}};
      fft_delay_spec  <= {WR_DELAY{1'b0}};
      fft_delay_pass  <= {WR_DELAY * FFT_PASS_W{1'b0}};
      fft_delay_count <= {WR_DELAY * COUNT_W{1'b0}};
    end else if (fft_abort) begin
      fft_delay_valid <= {WR_DELAY{1'b0}};
      fft_delay_last  <= {WR_DELAY{1'b0}};
    end else begin
      fft_delay_valid <= {fft_delay_valid[WR_DELAY-2:0], fft_seq_issue};
      fft_delay_last  <= {fft_delay_last[WR_DELAY-2:0], fft_seq_issue_last};
      fft_delay_spec  <= {fft_delay_spec[WR_DELAY-2:0], fft_seq_spec};
      fft_delay_pass  <= {fft_delay_pass[(WR_DELAY-1)*FFT_PASS_W-1:0], fft_seq_pass};
      fft_delay_count <= {fft_delay_count[(WR_DELAY-1)*COUNT_W-1:0], fft_seq_count};
    end
  end

  wire fft_wr_valid = fft_delay_valid[WR_DELAY-1];
  wire [FFT_PASS_W-1:0] fft_wr_pass = fft_delay_pass[(WR_DELAY-1)*FFT_PASS_W+:FFT_PASS_W];
  wire [COUNT_W-1:0] fft_wr_count = fft_delay_count[(WR_DELAY-1)*COUNT_W+:COUNT_W];
  assign fft_wr_bit = pass_bit(fft_wr_pass);
  wire [FFT_PASS_W-1:0] fft_wr_base = pass_base(fft_wr_pass);
  wire [GROUP_W-1:0] fft_wr_group = pass_group(fft_wr_pass, fft_wr_count);
  wire [INDEX_W-1:0] fft_wr_index = group_index(fft_wr_group, fft_wr_base);
  wire [BANK_SEL_W-1:0] fft_wr_xor = digit_xor(fft_wr_index);
  wire [BANKS-1:0] fft_wr_half_banks = fft_wr_count[0] ^ fft_wr_xor[3] ? UPPER_BANKS : LOWER_BANKS;
  wire fft_wr_mult = (fft_wr_pass == PASS_MULT);

  // write side
  reg fft_seq_last_s9;
  reg fft_seq_last_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_wr_en_s9     <= {BANKS{1'b0}};
      fft_wr_addr_s9   <= {BANKS * BANK_AW{1'b0}};
      fft_wr_rot_s9    <= 2'd0;
      fft_wr_xor_s9    <= {BANK_SEL_W{1'b0}};
      fft_wr_pass_s9   <= {FFT_PASS_W{1'b0}};
      fft_wr_frame_s9  <= 1'b0;
      fft_seq_last_s9  <= 1'b0;
      fft_seq_last_s10 <= 1'b0;
      fft_seq_done     <= 1'b0;
      fft_seq_busy     <= 1'b0;
    end else begin
      fft_wr_en_s9 <= (fft_wr_valid && !fft_abort) ? (fft_wr_mult ? fft_wr_half_banks : {BANKS{1'b1}}) :
          {BANKS{1'b0}};
      fft_wr_addr_s9 <= bank_addr(fft_wr_index, fft_wr_base, fft_wr_xor);
      fft_wr_rot_s9 <= fft_wr_bit[1:0] + 2'd1;
      fft_wr_xor_s9 <= fft_wr_xor ^ ((fft_wr_mult && !fft_wr_count[0]) ? TOP_BANK_BIT : {BANK_SEL_W{1'b0}});
      fft_wr_pass_s9 <= fft_wr_pass;
      fft_wr_frame_s9 <= !fft_delay_spec[WR_DELAY-1];
      fft_seq_last_s9 <= fft_delay_last[WR_DELAY-1] && !fft_abort;
      fft_seq_last_s10 <= fft_seq_last_s9 && !fft_abort;
      fft_seq_done <= fft_seq_last_s10 && !fft_abort;
      if (fft_frame_start || fft_spec_start) fft_seq_busy <= 1'b1;
      else if (fft_abort || fft_seq_last_s10) fft_seq_busy <= 1'b0;
    end
  end

endmodule
