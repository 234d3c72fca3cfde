// Correlation engine, a memory-based FFT/IFFT that turns the accumulated
// symbol into the channel impulse response. We read the accumulator banks in
// the first forward pass, run the forward passes, multiply by the conjugate
// code spectrum and run the inverse passes, 16 points per cycle through eight
// butterflies and in place in 16 banks. A code commit runs the forward passes
// on the zero-stuffed code and keeps N/4 spectrum values.

module sfu_fft #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    host_code,
    host_code_commit,
    host_rx_reset,
    acq_acc_ready,
    acq_acc_count,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    acq_acc_rd_data,
    fft_acc_release,
    fpd_busy,
    host_readout_busy,
    fft_busy,
    fft_spectrum_busy,
    fft_mem_request,
    fft_cir_done,
    fft_cir_scale,
    fft_cir_sat,
    cir_rd_en,
    cir_rd_group,
    cir_rd_data
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // host
  input wire [CODE_W-1:0] host_code;
  input wire host_code_commit;
  input wire host_rx_reset;

  // accumulator
  input wire acq_acc_ready;
  input wire [SYM_COUNT_W-1:0] acq_acc_count;
  output wire fft_acc_rd_en;
  output wire [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  input wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;
  output reg fft_acc_release;

  // memory owners
  input wire fpd_busy;
  input wire host_readout_busy;

  // status
  output wire fft_busy;
  output wire fft_spectrum_busy;
  output wire fft_mem_request;
  output reg fft_cir_done;
  output reg [CIR_SCALE_W-1:0] fft_cir_scale;
  output reg fft_cir_sat;

  // CIR read port
  input wire cir_rd_en;
  input wire [GROUP_W-1:0] cir_rd_group;
  output wire [BANKS*CIR_WORD_W-1:0] cir_rd_data;

  localparam ROM_SHIFT = FFT_ROM_LOG2N - LOG2N;
  localparam SHIFT_W = 5;
  localparam [CIR_W-1:0] CODE_ONE = 1 << FFT_IN_TOP;
  localparam [SHIFT_W-1:0] IN_TOP = FFT_IN_TOP;
  localparam integer ACC_TOP_VALUE = ACC_WIDTH - 1;
  localparam [SHIFT_W-1:0] ACC_TOP = ACC_TOP_VALUE[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SAMPLE_TOP = SAMPLE_W - 1;
  localparam [SHIFT_W-1:0] SCALE_BASE = LOG2N - 1;
  localparam DELAY_W = FFT_LAT - 1;

  // frame control
  reg [FFT_ST_W-1:0] fft_state;
  reg fft_spec_pending;
  wire fft_seq_busy;
  wire fft_seq_done;

  wire fft_mem_free = !fpd_busy && !host_readout_busy;
  wire fft_idle = (fft_state == FFT_ST_IDLE);
  wire fft_wait = (fft_state == FFT_ST_WAIT);
  wire fft_spec_start = fft_idle && fft_spec_pending;
  wire fft_frame_start = !host_rx_reset && acq_acc_ready && fft_mem_free &&
      ((fft_idle && !fft_spec_pending) || fft_wait);
  wire fft_abort = host_rx_reset && (fft_state == FFT_ST_FRAME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_state <= FFT_ST_IDLE;
    end else begin
      case (fft_state)
        FFT_ST_IDLE: begin
          if (fft_spec_start) fft_state <= FFT_ST_SPECTRUM;
          else if (fft_frame_start) fft_state <= FFT_ST_FRAME;
          else if (acq_acc_ready && !host_rx_reset) fft_state <= FFT_ST_WAIT;
        end
        FFT_ST_WAIT: begin
          if (host_rx_reset || !acq_acc_ready) fft_state <= FFT_ST_IDLE;
          else if (fft_frame_start) fft_state <= FFT_ST_FRAME;
        end
        FFT_ST_FRAME: begin
          if (fft_abort || fft_seq_done) fft_state <= FFT_ST_IDLE;
        end
        FFT_ST_SPECTRUM: begin
          if (fft_seq_done) fft_state <= FFT_ST_IDLE;
        end
        default: fft_state <= FFT_ST_IDLE;
      endcase
    end
  end

  // A commit can only come while no frame is in the engine, but we keep it
  // pending instead of dropping it so the table always follows the code.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_spec_pending <= 1'b0;
    else if (host_code_commit) fft_spec_pending <= 1'b1;
    else if (fft_spec_start) fft_spec_pending <= 1'b0;
  end

  assign fft_busy = (fft_state == FFT_ST_FRAME);
  assign fft_spectrum_busy = fft_spec_pending || (fft_state == FFT_ST_SPECTRUM);
  assign fft_mem_request = fft_wait;

  // input scale from the accumulated count
  reg [SHIFT_W-1:0] fft_acc_growth;
  integer g;
  always @(*) begin
    fft_acc_growth = {SHIFT_W{1'b0}};
    for (g = 0; g < SYM_COUNT_W; g = g + 1) begin
      if (acq_acc_count - 1'b1 >= (11'd1 << g) && acq_acc_count != 0)
        fft_acc_growth = g[SHIFT_W-1:0] + 1'b1;
    end
  end

  wire [SHIFT_W-1:0] fft_acc_top_needed = SAMPLE_TOP + fft_acc_growth;
  wire [SHIFT_W-1:0] fft_acc_top = (fft_acc_top_needed > ACC_TOP) ? ACC_TOP : fft_acc_top_needed;
  reg  [SHIFT_W-1:0] fft_in_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_shift  <= {SHIFT_W{1'b0}};
      fft_cir_scale <= {CIR_SCALE_W{1'b0}};
      fft_cir_done  <= 1'b0;
    end else begin
      if (fft_frame_start) begin
        fft_in_shift  <= IN_TOP - fft_acc_top;
        fft_cir_scale <= SCALE_BASE - (IN_TOP - fft_acc_top);
      end
      fft_cir_done <= fft_seq_done && (fft_state == FFT_ST_FRAME);
    end
  end

  // sequencer
  wire [BANKS-1:0] fft_rd_en_s0;
  wire [BANKS*BANK_AW-1:0] fft_rd_addr_s0;
  wire [FFT_ROT_W-1:0] fft_rd_rot_s0;
  wire [BANK_SEL_W-1:0] fft_rd_xor_s0;
  // the pass numbers serve the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [FFT_PASS_W-1:0] fft_rd_pass_s0;
  wire [FFT_PASS_W-1:0] fft_wr_pass_s9;
  // verilator lint_on UNUSEDSIGNAL
  wire fft_from_acc_s0;
  wire fft_from_code_s0;
  wire fft_acc_last_s0;
  wire fft_mult_s0;
  wire fft_half_s0;
  wire fft_inverse_s0;
  wire fft_halve_s0;
  wire fft_spec_cap_s0;
  wire [GROUP_W-1:0] fft_group_s0;
  wire [FFT_BFLY*FFT_TW_EXP_W-1:0] fft_tw_exp_s0;
  wire [BANKS-1:0] fft_wr_en_s9;
  wire [BANKS*BANK_AW-1:0] fft_wr_addr_s9;
  wire [FFT_ROT_W-1:0] fft_wr_rot_s9;
  wire [BANK_SEL_W-1:0] fft_wr_xor_s9;
  wire fft_wr_frame_s9;

  sfu_fft_seq #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .fft_frame_start(fft_frame_start),
      .fft_spec_start(fft_spec_start),
      .fft_abort(fft_abort),
      .fft_seq_busy(fft_seq_busy),
      .fft_seq_done(fft_seq_done),
      .fft_rd_en_s0(fft_rd_en_s0),
      .fft_rd_addr_s0(fft_rd_addr_s0),
      .fft_rd_rot_s0(fft_rd_rot_s0),
      .fft_rd_xor_s0(fft_rd_xor_s0),
      .fft_rd_pass_s0(fft_rd_pass_s0),
      .fft_from_acc_s0(fft_from_acc_s0),
      .fft_from_code_s0(fft_from_code_s0),
      .fft_acc_last_s0(fft_acc_last_s0),
      .fft_mult_s0(fft_mult_s0),
      .fft_half_s0(fft_half_s0),
      .fft_inverse_s0(fft_inverse_s0),
      .fft_halve_s0(fft_halve_s0),
      .fft_spec_cap_s0(fft_spec_cap_s0),
      .fft_group_s0(fft_group_s0),
      .fft_tw_exp_s0(fft_tw_exp_s0),
      .fft_wr_en_s9(fft_wr_en_s9),
      .fft_wr_addr_s9(fft_wr_addr_s9),
      .fft_wr_rot_s9(fft_wr_rot_s9),
      .fft_wr_xor_s9(fft_wr_xor_s9),
      .fft_wr_pass_s9(fft_wr_pass_s9),
      .fft_wr_frame_s9(fft_wr_frame_s9)
  );

  // accumulator port
  assign fft_acc_rd_en   = fft_from_acc_s0;
  assign fft_acc_rd_addr = fft_rd_addr_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_acc_release <= 1'b0;
    else fft_acc_release <= fft_acc_last_s0 && !fft_abort;
  end

  // FFT banks, the CIR port owns the read side between runs
  wire [BANK_SEL_W-1:0] fft_cir_xor_s0;
  wire [BANKS-1:0] fft_bank_rd_en_s0;
  wire [BANKS*BANK_AW-1:0] fft_bank_rd_addr_s0;
  wire [BANKS*CIR_WORD_W-1:0] fft_bank_rd_data_s1;
  reg [BANKS-1:0] fft_bank_wr_en_s10;
  reg [BANKS*BANK_AW-1:0] fft_bank_wr_addr_s10;
  reg [BANKS*CIR_WORD_W-1:0] fft_bank_wr_data_s10;

  assign fft_bank_rd_en_s0 = fft_seq_busy ?
      (fft_rd_en_s0 & {BANKS{!fft_from_acc_s0 && !fft_from_code_s0}}) : {BANKS{cir_rd_en}};
  assign fft_bank_rd_addr_s0 = fft_seq_busy ? fft_rd_addr_s0 : {BANKS{cir_rd_group}};

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      sfu_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CIR_WORD_W)
      ) u_ram (
          .clk(clk),
          .rd_en(fft_bank_rd_en_s0[bank]),
          .rd_addr(fft_bank_rd_addr_s0[bank*BANK_AW+:BANK_AW]),
          .rd_data(fft_bank_rd_data_s1[bank*CIR_WORD_W+:CIR_WORD_W]),
          .wr_en(fft_bank_wr_en_s10[bank]),
          .wr_addr(fft_bank_wr_addr_s10[bank*BANK_AW+:BANK_AW]),
          .wr_data(fft_bank_wr_data_s10[bank*CIR_WORD_W+:CIR_WORD_W])
      );
    end
  endgenerate

  // CIR group bank offset
  function [BANK_SEL_W-1:0] digit_xor;
    input [GROUP_W-1:0] group;
    integer j;
    begin
      digit_xor = {BANK_SEL_W{1'b0}};
      for (j = 0; j < GROUP_W; j = j + 1)
      digit_xor[j%BANK_SEL_W] = digit_xor[j%BANK_SEL_W] ^ group[j];
    end
  endfunction

  assign fft_cir_xor_s0 = digit_xor(cir_rd_group);

  // controls one cycle after issue
  reg fft_from_acc_s1;
  reg fft_from_code_s1;
  reg fft_mult_s1;
  reg fft_half_s1;
  reg fft_inverse_s1;
  reg fft_halve_s1;
  reg [FFT_ROT_W-1:0] fft_rot_s1;
  reg [BANK_SEL_W-1:0] fft_xor_s1;
  reg [GROUP_W-1:0] fft_group_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_from_acc_s1  <= 1'b0;
      fft_from_code_s1 <= 1'b0;
      fft_mult_s1      <= 1'b0;
      fft_half_s1      <= 1'b0;
      fft_inverse_s1   <= 1'b0;
      fft_halve_s1     <= 1'b0;
      fft_rot_s1       <= 2'd0;
      fft_xor_s1       <= {BANK_SEL_W{1'b0}};
      fft_group_s1     <= {GROUP_W{1'b0}};
    end else begin
      fft_from_acc_s1  <= fft_from_acc_s0;
      fft_from_code_s1 <= fft_from_code_s0;
      fft_mult_s1      <= fft_mult_s0;
      fft_half_s1      <= fft_half_s0;
      fft_inverse_s1   <= fft_inverse_s0;
      fft_halve_s1     <= fft_halve_s0;
      fft_rot_s1       <= fft_seq_busy ? fft_rd_rot_s0 : 2'd0;
      fft_xor_s1       <= fft_seq_busy ? fft_rd_xor_s0 : fft_cir_xor_s0;
      fft_group_s1     <= fft_group_s0;
    end
  end

  // left-justify the accumulator words
  reg [BANKS*CIR_WORD_W-1:0] fft_acc_data_s1;
  integer b;
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      fft_acc_data_s1[b*CIR_WORD_W+:CIR_W] = {{(CIR_W - ACC_WIDTH) {acq_acc_rd_data[b*ACC_WORD_W+ACC_WIDTH-1]}},
          acq_acc_rd_data[b*ACC_WORD_W+:ACC_WIDTH]} << fft_in_shift;
      fft_acc_data_s1[b*CIR_WORD_W+CIR_W+:CIR_W] = {{(CIR_W - ACC_WIDTH) {acq_acc_rd_data[b*ACC_WORD_W+ACC_WORD_W-1]}},
          acq_acc_rd_data[b*ACC_WORD_W+ACC_WIDTH+:ACC_WIDTH]} << fft_in_shift;
    end
  end

  wire [BANKS*CIR_WORD_W-1:0] fft_xbar_rd_in_s1 = fft_from_acc_s1 ? fft_acc_data_s1 : fft_bank_rd_data_s1;
  wire [BANKS*CIR_WORD_W-1:0] fft_xbar_rd_out_s1;

  sfu_fft_xbar #(
      .WIDTH(CIR_WORD_W),
      .TO_BANKS(0)
  ) u_xbar_rd (
      .fft_xbar_in (fft_xbar_rd_in_s1),
      .fft_xbar_rot(fft_rot_s1),
      .fft_xbar_xor(fft_xor_s1),
      .fft_xbar_out(fft_xbar_rd_out_s1)
  );

  // zero-stuffed code as the first pass of a spectrum run, chip k at index 4k
  reg [BANKS*CIR_WORD_W-1:0] fft_code_data_s1;
  reg [INDEX_W-1:0] fft_code_index;
  reg [CHIP_CODE_W-1:0] fft_code_chip;
  integer lane;
  always @(*) begin
    fft_code_data_s1 = {BANKS * CIR_WORD_W{1'b0}};
    for (lane = 0; lane < BANKS; lane = lane + 1) begin
      fft_code_index = ({{(INDEX_W - 4) {1'b0}}, lane[3:0]} << (LOG2N - 4)) |
          {{(INDEX_W - GROUP_W) {1'b0}}, fft_group_s1};
      fft_code_chip = host_code[fft_code_index[INDEX_W-1:2]*CHIP_CODE_W+:CHIP_CODE_W];
      if (fft_code_index[1:0] == 2'b00) begin
        if (fft_code_chip == CHIP_PLUS) fft_code_data_s1[lane*CIR_WORD_W+:CIR_W] = CODE_ONE;
        else if (fft_code_chip == CHIP_MINUS) fft_code_data_s1[lane*CIR_WORD_W+:CIR_W] = -CODE_ONE;
      end
    end
  end

  reg [BANKS*CIR_WORD_W-1:0] fft_lane_data_s2;
  always @(posedge clk) begin
    fft_lane_data_s2 <= fft_from_code_s1 ? fft_code_data_s1 : fft_xbar_rd_out_s1;
  end

  assign cir_rd_data = fft_lane_data_s2;

  // twiddles from the quarter-wave table, or the conjugate spectrum
  // Each twiddle is also held negated for the butterfly's b_im products. The
  // spectrum parts stay below 2^16 in magnitude, so their negation cannot
  // wrap.
  wire [FFT_SPEC_BANKS*FFT_SPEC_WORD_W-1:0] fft_spec_rd_data_s1;
  wire [FFT_BFLY*2*FFT_ROM_VALUE_W-1:0] fft_rom_value_s1;
  reg [FFT_BFLY-1:0] fft_rom_quadrant_s1;
  reg [FFT_BFLY*FFT_TW_W-1:0] fft_tw_re_s2;
  reg [FFT_BFLY*FFT_TW_W-1:0] fft_tw_im_s2;
  reg [FFT_BFLY*FFT_TW_W-1:0] fft_tw_re_neg_s2;
  reg [FFT_BFLY*FFT_TW_W-1:0] fft_tw_im_neg_s2;

  genvar i;
  generate
    for (i = 0; i < FFT_BFLY; i = i + 1) begin : g_twiddle
      wire [FFT_ROM_LOG2N-1:0] fft_rom_exp_s0 = {{(FFT_ROM_LOG2N - FFT_TW_EXP_W) {1'b0}},
          fft_tw_exp_s0[i*FFT_TW_EXP_W+:FFT_TW_EXP_W]} << ROM_SHIFT;

      sfu_fft_twiddle_rom u_rom (
          .clk(clk),
          .fft_rom_addr_s0(fft_rom_exp_s0[FFT_ROM_AW-1:0]),
          .fft_rom_value_s1(fft_rom_value_s1[i*2*FFT_ROM_VALUE_W+:2*FFT_ROM_VALUE_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fft_rom_quadrant_s1[i] <= 1'b0;
        else fft_rom_quadrant_s1[i] <= fft_rom_exp_s0[FFT_ROM_AW];
      end

      wire [FFT_TW_W-1:0] fft_cos_s1 = {
        1'b0, fft_rom_value_s1[i*2*FFT_ROM_VALUE_W+:FFT_ROM_VALUE_W]
      };
      wire [FFT_TW_W-1:0] fft_sin_s1 = {
        1'b0, fft_rom_value_s1[i*2*FFT_ROM_VALUE_W+FFT_ROM_VALUE_W+:FFT_ROM_VALUE_W]
      };
      wire [FFT_TW_W-1:0] fft_rot_re_s1 = fft_rom_quadrant_s1[i] ? -fft_sin_s1 : fft_cos_s1;
      wire [FFT_TW_W-1:0] fft_rot_im_s1 = fft_rom_quadrant_s1[i] ? -fft_cos_s1 : -fft_sin_s1;
      wire [FFT_TW_W-1:0] fft_rot_re_neg_s1 = fft_rom_quadrant_s1[i] ? fft_sin_s1 : -fft_cos_s1;
      wire [FFT_TW_W-1:0] fft_rot_im_neg_s1 = fft_rom_quadrant_s1[i] ? fft_cos_s1 : fft_sin_s1;
      wire [FFT_SPEC_WORD_W-1:0] fft_spec_s1 = fft_spec_rd_data_s1[{fft_half_s1, i[2]}*FFT_SPEC_WORD_W+:FFT_SPEC_WORD_W];

      wire [FFT_TW_W-1:0] fft_tw_re_s1 = fft_mult_s1 ? fft_spec_s1[FFT_SPEC_W-1:0] : fft_rot_re_s1;
      wire [FFT_TW_W-1:0] fft_tw_im_s1 = fft_mult_s1 ? -fft_spec_s1[FFT_SPEC_WORD_W-1:FFT_SPEC_W] :
          fft_inverse_s1 ? -fft_rot_im_s1 : fft_rot_im_s1;
      wire [FFT_TW_W-1:0] fft_tw_re_neg_s1 = fft_mult_s1 ? -fft_spec_s1[FFT_SPEC_W-1:0] : fft_rot_re_neg_s1;
      wire [FFT_TW_W-1:0] fft_tw_im_neg_s1 = fft_mult_s1 ? fft_spec_s1[FFT_SPEC_WORD_W-1:FFT_SPEC_W] :
          fft_inverse_s1 ? fft_rot_im_s1 : fft_rot_im_neg_s1;

      always @(posedge clk) begin
        fft_tw_re_s2[i*FFT_TW_W+:FFT_TW_W] <= fft_tw_re_s1;
        fft_tw_im_s2[i*FFT_TW_W+:FFT_TW_W] <= fft_tw_im_s1;
        fft_tw_re_neg_s2[i*FFT_TW_W+:FFT_TW_W] <= fft_tw_re_neg_s1;
        fft_tw_im_neg_s2[i*FFT_TW_W+:FFT_TW_W] <= fft_tw_im_neg_s1;
      end
    end
  endgenerate

  // butterflies
  reg fft_mult_s2;
  reg fft_halve_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_mult_s2  <= 1'b0;
      fft_halve_s2 <= 1'b0;
    end else begin
      fft_mult_s2  <= fft_mult_s1;
      fft_halve_s2 <= fft_halve_s1;
    end
  end

  wire [BANKS*CIR_WORD_W-1:0] fft_lane_out_s9;
  wire [FFT_BFLY-1:0] fft_bfly_sat_s9;

  generate
    for (i = 0; i < FFT_BFLY; i = i + 1) begin : g_bfly
      sfu_fft_bfly u_bfly (
          .clk(clk),
          .rst_n(rst_n),
          .fft_a_s2(fft_lane_data_s2[i*CIR_WORD_W+:CIR_WORD_W]),
          .fft_b_s2(fft_lane_data_s2[(i+FFT_BFLY)*CIR_WORD_W+:CIR_WORD_W]),
          .fft_tw_re_s2(fft_tw_re_s2[i*FFT_TW_W+:FFT_TW_W]),
          .fft_tw_im_s2(fft_tw_im_s2[i*FFT_TW_W+:FFT_TW_W]),
          .fft_tw_re_neg_s2(fft_tw_re_neg_s2[i*FFT_TW_W+:FFT_TW_W]),
          .fft_tw_im_neg_s2(fft_tw_im_neg_s2[i*FFT_TW_W+:FFT_TW_W]),
          .fft_halve_s2(fft_halve_s2),
          .fft_mult_s2(fft_mult_s2),
          .fft_lo_s9(fft_lane_out_s9[i*CIR_WORD_W+:CIR_WORD_W]),
          .fft_hi_s9(fft_lane_out_s9[(i+FFT_BFLY)*CIR_WORD_W+:CIR_WORD_W]),
          .fft_sat_s9(fft_bfly_sat_s9[i])
      );
    end
  endgenerate

  // write crossbar and bank write
  wire [BANKS*CIR_WORD_W-1:0] fft_xbar_wr_out_s9;

  sfu_fft_xbar #(
      .WIDTH(CIR_WORD_W),
      .TO_BANKS(1)
  ) u_xbar_wr (
      .fft_xbar_in (fft_lane_out_s9),
      .fft_xbar_rot(fft_wr_rot_s9),
      .fft_xbar_xor(fft_wr_xor_s9),
      .fft_xbar_out(fft_xbar_wr_out_s9)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_bank_wr_en_s10   <= {BANKS{1'b0}};
      fft_bank_wr_addr_s10 <= {BANKS * BANK_AW{1'b0}};
    end else begin
      fft_bank_wr_en_s10   <= fft_wr_en_s9 & {BANKS{!fft_abort}};
      fft_bank_wr_addr_s10 <= fft_wr_addr_s9;
    end
  end

  always @(posedge clk) begin
    fft_bank_wr_data_s10 <= fft_xbar_wr_out_s9;
  end

  // sticky saturation of the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fft_cir_sat <= 1'b0;
    else if (fft_frame_start) fft_cir_sat <= 1'b0;
    else if ((|fft_wr_en_s9) && fft_wr_frame_s9 && (|fft_bfly_sat_s9)) fft_cir_sat <= 1'b1;
  end

  // spectrum capture, butterflies 0, 2, 4 and 6 hold points 16c + 4j of the
  // last forward pass
  reg [DELAY_W-1:0] fft_spec_cap_delay;
  reg [DELAY_W*GROUP_W-1:0] fft_spec_group_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_spec_cap_delay   <= {DELAY_W{1'b0}};
      fft_spec_group_delay <= {DELAY_W * GROUP_W{1'b0}};
    end else begin
      fft_spec_cap_delay   <= {fft_spec_cap_delay[DELAY_W-2:0], fft_spec_cap_s0};
      fft_spec_group_delay <= {fft_spec_group_delay[(DELAY_W-1)*GROUP_W-1:0], fft_group_s0};
    end
  end

  wire [FFT_SPEC_BANKS*CIR_WORD_W-1:0] fft_spec_cap_data_s9 = {
    fft_lane_out_s9[6*CIR_WORD_W+:CIR_WORD_W],
    fft_lane_out_s9[4*CIR_WORD_W+:CIR_WORD_W],
    fft_lane_out_s9[2*CIR_WORD_W+:CIR_WORD_W],
    fft_lane_out_s9[0+:CIR_WORD_W]
  };

  sfu_fft_spectrum #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_spectrum (
      .clk(clk),
      .rst_n(rst_n),
      .fft_spec_cap_s9(fft_spec_cap_delay[DELAY_W-1]),
      .fft_spec_cap_group_s9(fft_spec_group_delay[(DELAY_W-1)*GROUP_W+:GROUP_W]),
      .fft_spec_cap_data_s9(fft_spec_cap_data_s9),
      .fft_spec_rd_en_s0(fft_mult_s0 && (|fft_rd_en_s0)),
      .fft_spec_rd_group_s0(fft_group_s0),
      .fft_spec_rd_data_s1(fft_spec_rd_data_s1)
  );

endmodule
