// Formal properties of the engine's pass schedule, bound into sfu_fft

module sfu_fft_sched_props #(
    parameter FFT_N = 64
) (
    input logic clk,
    input logic rst_n,

    input logic fft_frame_start,
    input logic fft_spec_start,
    input logic fft_abort,
    input logic fft_seq_busy,
    input logic fft_seq_done,
    input logic [15:0] fft_bank_rd_en_s0,
    input logic [16*($clog2(FFT_N)-4)-1:0] fft_bank_rd_addr_s0,
    input logic [4:0] fft_rd_pass_s0,
    input logic fft_mult_s0,
    input logic fft_from_code_s0,
    input logic [$clog2(FFT_N)-5:0] fft_group_s0,
    input logic fft_acc_rd_en,
    input logic [16*($clog2(FFT_N)-4)-1:0] fft_acc_rd_addr,
    input logic [15:0] fft_bank_wr_en_s10,
    input logic [16*($clog2(FFT_N)-4)-1:0] fft_bank_wr_addr_s10,
    input logic [4:0] fft_wr_pass_s9
);

  `include "sfu_defs.vh"
  `include "sfu_fft.vh"

  localparam LOG2N = $clog2(FFT_N);
  localparam BANK_AW = LOG2N - 4;
  localparam GROUP_W = LOG2N - 4;
  localparam GROUPS = FFT_N / 16;
  localparam PASS_W = 5;
  localparam [PASS_W-1:0] PASS_MULT = LOG2N;
  localparam [PASS_W-1:0] PASS_LAST_FRAME = 2 * LOG2N;
  localparam [PASS_W-1:0] PASS_LAST_SPEC = LOG2N - 1;

  // run length from start to done
  localparam integer GAP = fft_pass_idle(FFT_N);
  localparam integer FRAME_CYCLES = (2 * LOG2N + 2) * GROUPS + 2 * LOG2N * GAP + FFT_LAT + 2;
  localparam integer SPEC_CYCLES = LOG2N * GROUPS + (LOG2N - 1) * GAP + FFT_LAT + 2;
  localparam COUNT_W = 12;

  // One arbitrary point and its bank slot. The point is a register with no
  // reset that keeps its value, so the solver picks it once, at the start.
  logic [LOG2N-1:0] watch_point;

  logic [3:0] watch_digits;
  logic [3:0] watch_bank;
  logic [BANK_AW-1:0] watch_addr;

  always_ff @(posedge clk) watch_point <= watch_point;

  always_comb begin
    watch_digits = 4'd0;
    for (int j = 4; j < LOG2N; j++) watch_digits[j%4] = watch_digits[j%4] ^ watch_point[j];
    watch_bank = watch_point[3:0] ^ watch_digits;
    watch_addr = watch_point[LOG2N-1:4];
  end

  // events of the watched point
  logic [PASS_W-1:0] wr_pass_s10;
  logic [BANK_AW-1:0] rd_addr;
  logic [BANK_AW-1:0] acc_addr;
  logic [BANK_AW-1:0] wr_addr;
  logic bank_read;
  logic input_read;
  logic point_read;
  logic point_write;

  // a loop rather than a variable part-select keeps the model free of x
  always_comb begin
    rd_addr  = '0;
    acc_addr = '0;
    wr_addr  = '0;
    for (int b = 0; b < 16; b++) begin
      if (watch_bank == 4'(b)) begin
        rd_addr  = fft_bank_rd_addr_s0[b*BANK_AW+:BANK_AW];
        acc_addr = fft_acc_rd_addr[b*BANK_AW+:BANK_AW];
        wr_addr  = fft_bank_wr_addr_s10[b*BANK_AW+:BANK_AW];
      end
    end
  end

  assign bank_read = fft_seq_busy && fft_bank_rd_en_s0[watch_bank] && rd_addr == watch_addr;
  assign input_read = (fft_acc_rd_en && acc_addr == watch_addr) ||
      (fft_from_code_s0 && fft_group_s0 == watch_point[GROUP_W-1:0]);
  assign point_read = bank_read || input_read;
  assign point_write = fft_bank_wr_en_s10[watch_bank] && wr_addr == watch_addr;

  // last event of the run on the watched point
  logic run_active;
  logic run_spec;
  logic [COUNT_W-1:0] run_count;
  logic seen;
  logic seen_write;
  logic [PASS_W-1:0] seen_pass;
  logic [3:0] since_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pass_s10 <= '0;
      run_active <= 1'b0;
      run_spec <= 1'b0;
      run_count <= '0;
      seen <= 1'b0;
      seen_write <= 1'b0;
      seen_pass <= '0;
      since_read <= '0;
    end else begin
      if (point_read) since_read <= 4'd1;
      else if (since_read != 4'hf) since_read <= since_read + 4'd1;
      wr_pass_s10 <= fft_wr_pass_s9;
      if (fft_frame_start || fft_spec_start) begin
        run_active <= 1'b1;
        run_spec <= fft_spec_start;
        run_count <= COUNT_W'(1);
        seen <= 1'b0;
      end else begin
        if (fft_seq_done || fft_abort) run_active <= 1'b0;
        if (run_active && run_count != '1) run_count <= run_count + 1'b1;
        if (point_write) begin
          seen <= 1'b1;
          seen_write <= 1'b1;
          seen_pass <= wr_pass_s10;
        end else if (point_read) begin
          seen <= 1'b1;
          seen_write <= 1'b0;
          seen_pass <= fft_rd_pass_s0;
        end
      end
    end
  end

  // expected order read, write, read of the next pass
  logic read_ok;
  logic write_ok;
  logic complete_ok;
  logic length_ok;
  logic [PASS_W-1:0] last_pass;
  logic [COUNT_W-1:0] run_cycles;

  assign last_pass  = run_spec ? PASS_LAST_SPEC : PASS_LAST_FRAME;
  assign run_cycles = run_spec ? COUNT_W'(SPEC_CYCLES) : COUNT_W'(FRAME_CYCLES);

  always_comb begin
    read_ok = run_active && !(bank_read && input_read);
    if (fft_rd_pass_s0 == '0) read_ok = read_ok && input_read && !seen;
    else read_ok = read_ok && bank_read && seen && seen_write && seen_pass == fft_rd_pass_s0 - 1'b1;
    write_ok = run_active && seen && !seen_write && seen_pass == wr_pass_s10 &&
        since_read == 4'(FFT_LAT);
    complete_ok = run_active && seen && seen_write && seen_pass == last_pass &&
        run_count == run_cycles;
    length_ok = !run_active || run_count <= run_cycles;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (point_read) a_read_order : assert (read_ok);
      if (point_write) a_write_order : assert (write_ok);
      if (fft_seq_done) a_run_complete : assert (complete_ok);
      a_run_length : assert (length_ok);
      if (fft_seq_busy && fft_mult_s0 && (|fft_bank_rd_en_s0))
        a_mult_read_half : assert ($countones(fft_bank_rd_en_s0) == 8);
      if ((|fft_bank_wr_en_s10) && wr_pass_s10 == PASS_MULT)
        a_mult_write_half : assert ($countones(fft_bank_wr_en_s10) == 8);
    end
  end

endmodule

bind sfu_fft sfu_fft_sched_props #(
    .FFT_N(FFT_N)
) u_sched_props (
    .clk(clk),
    .rst_n(rst_n),
    .fft_frame_start(fft_frame_start),
    .fft_spec_start(fft_spec_start),
    .fft_abort(fft_abort),
    .fft_seq_busy(fft_seq_busy),
    .fft_seq_done(fft_seq_done),
    .fft_bank_rd_en_s0(fft_bank_rd_en_s0),
    .fft_bank_rd_addr_s0(fft_bank_rd_addr_s0),
    .fft_rd_pass_s0(fft_rd_pass_s0),
    .fft_mult_s0(fft_mult_s0),
    .fft_from_code_s0(fft_from_code_s0),
    .fft_group_s0(fft_group_s0),
    .fft_acc_rd_en(fft_acc_rd_en),
    .fft_acc_rd_addr(fft_acc_rd_addr),
    .fft_bank_wr_en_s10(fft_bank_wr_en_s10),
    .fft_bank_wr_addr_s10(fft_bank_wr_addr_s10),
    .fft_wr_pass_s9(fft_wr_pass_s9)
);
