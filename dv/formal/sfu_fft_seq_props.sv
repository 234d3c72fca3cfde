// Formal harness of the pass sequencer's bank groups

module sfu_fft_seq_props #(
    parameter FFT_N = 64
) (
    input logic clk,
    input logic any_frame_start,
    input logic any_spec_start,
    input logic any_abort
);

  localparam LOG2N = $clog2(FFT_N);
  localparam BANK_AW = LOG2N - 4;
  localparam TW_EXP_W = LOG2N - 1;
  localparam BANKS = 16;

  // reset held for the first cycle
  logic [1:0] init_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) if (init_count != 2'd3) init_count <= init_count + 2'd1;
  assign rst_n = (init_count != 2'd0);

  logic seq_busy;
  logic seq_done;
  logic [BANKS-1:0] rd_en;
  logic [BANKS*BANK_AW-1:0] rd_addr;
  logic [1:0] rd_rot;
  logic [3:0] rd_xor;
  logic [4:0] rd_pass;
  logic from_acc;
  logic from_code;
  logic acc_last;
  logic mult;
  logic half;
  logic inverse;
  logic halve;
  logic spec_cap;
  logic [BANK_AW-1:0] group;
  logic [8*TW_EXP_W-1:0] tw_exp;
  logic [BANKS-1:0] wr_en;
  logic [BANKS*BANK_AW-1:0] wr_addr;
  logic [1:0] wr_rot;
  logic [3:0] wr_xor;
  logic [4:0] wr_pass;
  logic wr_frame;

  sfu_fft_seq #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(20)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fft_frame_start(any_frame_start && !seq_busy),
      .fft_spec_start(any_spec_start && !any_frame_start && !seq_busy),
      .fft_abort(any_abort),
      .fft_seq_busy(seq_busy),
      .fft_seq_done(seq_done),
      .fft_rd_en_s0(rd_en),
      .fft_rd_addr_s0(rd_addr),
      .fft_rd_rot_s0(rd_rot),
      .fft_rd_xor_s0(rd_xor),
      .fft_rd_pass_s0(rd_pass),
      .fft_from_acc_s0(from_acc),
      .fft_from_code_s0(from_code),
      .fft_acc_last_s0(acc_last),
      .fft_mult_s0(mult),
      .fft_half_s0(half),
      .fft_inverse_s0(inverse),
      .fft_halve_s0(halve),
      .fft_spec_cap_s0(spec_cap),
      .fft_group_s0(group),
      .fft_tw_exp_s0(tw_exp),
      .fft_wr_en_s9(wr_en),
      .fft_wr_addr_s9(wr_addr),
      .fft_wr_rot_s9(wr_rot),
      .fft_wr_xor_s9(wr_xor),
      .fft_wr_pass_s9(wr_pass),
      .fft_wr_frame_s9(wr_frame)
  );

  // point held by a bank at an address
  function automatic logic [LOG2N-1:0] bank_point(input int bank, input logic [BANK_AW-1:0] addr);
    logic [3:0] digit;
    digit = bank[3:0];
    for (int j = 0; j < BANK_AW; j++) digit[j%4] = digit[j%4] ^ addr[j];
    return {addr, digit};
  endfunction

  function automatic int window_base(input logic [4:0] pass);
    int bit_pos;
    if (pass < LOG2N) bit_pos = LOG2N - 1 - pass;
    else if (pass == LOG2N) bit_pos = 3;
    else bit_pos = pass - LOG2N - 1;
    return (bit_pos >= 3) ? bit_pos - 3 : 0;
  endfunction

  // enabled banks hold distinct points that differ only in the window bits
  function automatic bit group_ok(input logic [BANKS-1:0] enable,
                                  input logic [BANKS*BANK_AW-1:0] addr, input int base);
    logic [LOG2N-1:0] point[BANKS];
    logic [LOG2N-1:0] outside;
    bit result;
    outside = ~(LOG2N'(15) << base);
    result  = 1'b1;
    for (int b = 0; b < BANKS; b++) point[b] = bank_point(b, addr[b*BANK_AW+:BANK_AW]);
    for (int b = 0; b < BANKS; b++)
    for (int c = b + 1; c < BANKS; c++)
    if (enable[b] && enable[c] && (((point[b] ^ point[c]) & outside) != 0 || point[b] == point[c]))
      result = 1'b0;
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (group_ok(rd_en, rd_addr, window_base(rd_pass)));
      assert (group_ok(wr_en, wr_addr, window_base(wr_pass)));
    end
  end

endmodule
