// Bound assertions of the engine's pass schedule, point by point

module sfu_fft_sched_checker #(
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
    fft_bank_rd_en_s0,
    fft_bank_rd_addr_s0,
    fft_rd_pass_s0,
    fft_mult_s0,
    fft_from_code_s0,
    fft_group_s0,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    fft_bank_wr_en_s10,
    fft_bank_wr_addr_s10,
    fft_wr_pass_s9
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;

  input logic fft_frame_start;
  input logic fft_spec_start;
  input logic fft_abort;
  input logic fft_seq_busy;
  input logic fft_seq_done;
  input logic [BANKS-1:0] fft_bank_rd_en_s0;
  input logic [BANKS*BANK_AW-1:0] fft_bank_rd_addr_s0;
  input logic [FFT_PASS_W-1:0] fft_rd_pass_s0;
  input logic fft_mult_s0;
  input logic fft_from_code_s0;
  input logic [GROUP_W-1:0] fft_group_s0;
  input logic fft_acc_rd_en;
  input logic [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  input logic [BANKS-1:0] fft_bank_wr_en_s10;
  input logic [BANKS*BANK_AW-1:0] fft_bank_wr_addr_s10;
  input logic [FFT_PASS_W-1:0] fft_wr_pass_s9;

  localparam GROUPS = FFT_N / BANKS;
  localparam PASS_MULT = LOG2N;
  localparam PASS_LAST_FRAME = 2 * LOG2N;
  localparam PASS_LAST_SPEC = LOG2N - 1;

  // start to done, with the idle cycles between passes
  localparam integer GAP = fft_pass_idle(FFT_N);
  localparam integer FRAME_CYCLES = (2 * LOG2N + 2) * GROUPS + 2 * LOG2N * GAP + FFT_LAT + 2;
  localparam integer SPEC_CYCLES = LOG2N * GROUPS + (LOG2N - 1) * GAP + FFT_LAT + 2;

  // the checker samples the reset inside its properties
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL

  function automatic int index_digits(int value);
    int result = 0;
    for (int j = 0; j < LOG2N; j++) result ^= ((value >> j) & 1) << (j % 4);
    return result;
  endfunction

  // point held by a bank at an address
  function automatic int bank_index(int bank, int addr);
    return (addr << 4) | (bank ^ index_digits(addr << 4));
  endfunction

  // last event of the run on every point
  bit seen[FFT_N];
  bit seen_write[FFT_N];
  int seen_pass[FFT_N];
  longint read_cycle[FFT_N];
  longint cycle;
  bit run_active;
  bit run_spec;
  int run_count;
  int wr_pass_s10;

  // points read and written in this cycle, one slot per bank
  int bank_point[BANKS];
  int input_point[BANKS];
  int write_point[BANKS];
  bit bank_read;
  bit input_read;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_point[b] = bank_index(b, int'(fft_bank_rd_addr_s0[b*BANK_AW+:BANK_AW]));
      input_point[b] = fft_from_code_s0 ? (b << (LOG2N - 4)) | int'(fft_group_s0) :
          bank_index(b, int'(fft_acc_rd_addr[b*BANK_AW+:BANK_AW]));
      write_point[b] = bank_index(b, int'(fft_bank_wr_addr_s10[b*BANK_AW+:BANK_AW]));
    end
    bank_read  = fft_seq_busy && (|fft_bank_rd_en_s0);
    input_read = fft_acc_rd_en || fft_from_code_s0;
  end

  // Every point sees read, write, read of the next pass and so on. Pass 0
  // reads the accumulator or the code, later passes read the banks.
  bit read_ok;
  bit write_ok;
  bit complete_ok;
  bit length_ok;
  int last_pass;
  int run_cycles;

  always_comb begin
    last_pass = run_spec ? PASS_LAST_SPEC : PASS_LAST_FRAME;
    run_cycles = run_spec ? SPEC_CYCLES : FRAME_CYCLES;
    read_ok = run_active && !(bank_read && input_read);
    if (fft_rd_pass_s0 == 0) begin
      if (bank_read) read_ok = 1'b0;
      if (input_read) for (int b = 0; b < BANKS; b++) if (seen[input_point[b]]) read_ok = 1'b0;
    end else begin
      if (input_read) read_ok = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        automatic int n = bank_point[b];
        if (fft_bank_rd_en_s0[b] &&
            (!seen[n] || !seen_write[n] || seen_pass[n] != int'(fft_rd_pass_s0) - 1))
          read_ok = 1'b0;
      end
    end
    write_ok = run_active;
    for (int b = 0; b < BANKS; b++) begin
      automatic int n = write_point[b];
      if (fft_bank_wr_en_s10[b] && (!seen[n] || seen_write[n] || seen_pass[n] != wr_pass_s10 ||
                               cycle - read_cycle[n] != FFT_LAT))
        write_ok = 1'b0;
    end
    complete_ok = run_active && run_count == run_cycles;
    if (fft_seq_done)
      for (int n = 0; n < FFT_N; n++)
      if (!seen[n] || !seen_write[n] || seen_pass[n] != last_pass) complete_ok = 1'b0;
    length_ok = !run_active || run_count <= run_cycles;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      run_spec <= 1'b0;
      run_count <= 0;
      wr_pass_s10 <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      wr_pass_s10 <= int'(fft_wr_pass_s9);
      if (fft_frame_start || fft_spec_start) begin
        run_active <= 1'b1;
        run_spec   <= fft_spec_start;
        run_count  <= 1;
        for (int n = 0; n < FFT_N; n++) seen[n] <= 1'b0;
      end else begin
        if (fft_seq_done || fft_abort) run_active <= 1'b0;
        if (run_active) run_count <= run_count + 1;
        for (int b = 0; b < BANKS; b++) begin
          automatic int n = input_read ? input_point[b] : bank_point[b];
          if (input_read || (bank_read && fft_bank_rd_en_s0[b])) begin
            seen[n] <= 1'b1;
            seen_write[n] <= 1'b0;
            seen_pass[n] <= int'(fft_rd_pass_s0);
            read_cycle[n] <= cycle;
          end
        end
        for (int b = 0; b < BANKS; b++) begin
          if (fft_bank_wr_en_s10[b]) begin
            seen[write_point[b]] <= 1'b1;
            seen_write[write_point[b]] <= 1'b1;
            seen_pass[write_point[b]] <= wr_pass_s10;
          end
        end
      end
    end
  end

  // pass order of every point
  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read || input_read |-> read_ok)
  else $error("a point is read twice in a pass or before the previous pass wrote it");
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) (|fft_bank_wr_en_s10) |-> write_ok)
  else $error("a point is written twice in a pass, or not in place after its own read");
  a_run_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_done |-> complete_ok)
  else $error("a run ended early, late or with a point not written by its last pass");
  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n) length_ok)
  else $error("a run outlasted its fixed length");

  // multiply pass halves
  a_mult_read_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_seq_busy && fft_mult_s0 && (|fft_bank_rd_en_s0) |-> $countones(
      fft_bank_rd_en_s0
  ) == 8)
  else $error("multiply pass reads other than eight banks");
  a_mult_write_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|fft_bank_wr_en_s10) && wr_pass_s10 == PASS_MULT |-> $countones(
      fft_bank_wr_en_s10
  ) == 8)
  else $error("multiply pass writes other than eight banks");

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on SYNCASYNCNET

endmodule

bind sfu_fft sfu_fft_sched_checker #(
    .FFT_N(FFT_N),
    .ACC_WIDTH(ACC_WIDTH)
) u_sched_checker (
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
