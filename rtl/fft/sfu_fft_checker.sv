// Bound assertions of the correlation engine

module sfu_fft_checker #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,

    fft_frame_start,
    fft_spec_start,
    fft_seq_busy,
    fft_seq_done,
    fft_bank_rd_en_s0,
    fft_bank_rd_addr_s0,
    fft_rd_pass_s0,
    fft_mult_s0,
    fft_bank_wr_en_s10,
    fft_bank_wr_addr_s10,
    fft_wr_pass_s9,
    fft_wr_frame_s9,

    host_code_commit,
    host_rx_reset,
    acq_acc_ready,
    fft_acc_rd_en,
    fft_acc_rd_addr,
    fft_acc_release,
    fft_busy,
    fft_mem_request,
    fft_cir_done,
    cir_rd_en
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
  input logic fft_seq_busy;
  input logic fft_seq_done;
  input logic [BANKS-1:0] fft_bank_rd_en_s0;
  input logic [BANKS*BANK_AW-1:0] fft_bank_rd_addr_s0;
  input logic [FFT_PASS_W-1:0] fft_rd_pass_s0;
  input logic fft_mult_s0;
  input logic [BANKS-1:0] fft_bank_wr_en_s10;
  input logic [BANKS*BANK_AW-1:0] fft_bank_wr_addr_s10;
  input logic [FFT_PASS_W-1:0] fft_wr_pass_s9;
  input logic fft_wr_frame_s9;

  input logic host_code_commit;
  input logic host_rx_reset;
  input logic acq_acc_ready;
  input logic fft_acc_rd_en;
  input logic [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  input logic fft_acc_release;
  input logic fft_busy;
  input logic fft_mem_request;
  input logic fft_cir_done;
  input logic cir_rd_en;

  localparam PASS_MULT = LOG2N;
  localparam NO_PASS = -1;

  // the checker samples the reset inside its properties
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL

  function automatic int digit_xor(int value);
    int result = 0;
    for (int j = 0; j < LOG2N; j++) result ^= ((value >> j) & 1) << (j % 4);
    return result;
  endfunction

  // point held by a bank at an address
  function automatic int bank_index(int bank, int addr);
    return (addr << 4) | (bank ^ digit_xor(addr));
  endfunction

  // lowest index bit of the pass's 4-bit window
  function automatic int window_base(int pass);
    int bit_pos;
    if (pass < PASS_MULT) bit_pos = PASS_MULT - 1 - pass;
    else if (pass == PASS_MULT) bit_pos = 3;
    else bit_pos = pass - PASS_MULT - 1;
    return (bit_pos >= 3) ? bit_pos - 3 : 0;
  endfunction

  // the enabled banks hold distinct points of one window group
  function automatic bit group_ok(logic [BANKS-1:0] enable, logic [BANKS*BANK_AW-1:0] addr, int base);
    int mask = 15 << base;
    int first = -1;
    int index[BANKS];
    for (int b = 0; b < BANKS; b++) begin
      index[b] = bank_index(b, int'(addr[b*BANK_AW+:BANK_AW]));
      if (enable[b]) begin
        if (first < 0) first = index[b];
        else if ((index[b] & ~mask) != (first & ~mask)) return 1'b0;
      end
    end
    for (int b = 0; b < BANKS; b++)
    for (int c = b + 1; c < BANKS; c++)
    if (enable[b] && enable[c] && index[b] == index[c]) return 1'b0;
    return 1'b1;
  endfunction

  logic rd_group_ok;
  logic wr_group_ok;
  logic acc_group_ok;
  logic [FFT_PASS_W-1:0] wr_pass_s10;
  logic wr_frame_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pass_s10  <= '0;
      wr_frame_s10 <= 1'b0;
    end else begin
      wr_pass_s10  <= fft_wr_pass_s9;
      wr_frame_s10 <= fft_wr_frame_s9;
    end
  end

  always_comb begin
    // CIR reads between runs fetch 16 consecutive points
    rd_group_ok = group_ok(fft_bank_rd_en_s0, fft_bank_rd_addr_s0,
                           fft_seq_busy ? window_base(int'(fft_rd_pass_s0)) : 0);
    wr_group_ok =
        group_ok(fft_bank_wr_en_s10, fft_bank_wr_addr_s10, window_base(int'(wr_pass_s10)));
    acc_group_ok = group_ok({BANKS{1'b1}}, fft_acc_rd_addr, window_base(0));
  end

  // per-index scoreboard of the last pass that wrote each point
  int written_pass[FFT_N];
  logic read_order_ok;
  logic write_order_ok;
  logic run_complete_ok;
  int run_last_pass;

  always_comb begin
    read_order_ok  = 1'b1;
    write_order_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      automatic int rd_n = bank_index(b, int'(fft_bank_rd_addr_s0[b*BANK_AW+:BANK_AW]));
      automatic int wr_n = bank_index(b, int'(fft_bank_wr_addr_s10[b*BANK_AW+:BANK_AW]));
      if (fft_seq_busy && fft_bank_rd_en_s0[b] && written_pass[rd_n] != int'(fft_rd_pass_s0) - 1)
        read_order_ok = 1'b0;
      if (fft_bank_wr_en_s10[b] && written_pass[wr_n] != int'(wr_pass_s10) - 1)
        write_order_ok = 1'b0;
    end
    run_complete_ok = 1'b1;
    for (int n = 0; n < FFT_N; n++) if (written_pass[n] != run_last_pass) run_complete_ok = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fft_frame_start || fft_spec_start) begin
      for (int n = 0; n < FFT_N; n++) written_pass[n] <= NO_PASS;
      run_last_pass <= fft_frame_start ? 2 * LOG2N : LOG2N - 1;
    end else begin
      for (int b = 0; b < BANKS; b++)
      if (fft_bank_wr_en_s10[b])
        written_pass[bank_index(
            b, int'(fft_bank_wr_addr_s10[b*BANK_AW+:BANK_AW])
        )] <= int'(wr_pass_s10);
    end
  end

  // bank groups
  a_read_group :
  assert property (@(posedge clk) disable iff (!rst_n) (|fft_bank_rd_en_s0) |-> rd_group_ok)
  else $error("read banks do not form one window group");
  a_write_group :
  assert property (@(posedge clk) disable iff (!rst_n) (|fft_bank_wr_en_s10) |-> wr_group_ok)
  else $error("write banks do not form one window group");
  a_acc_group :
  assert property (@(posedge clk) disable iff (!rst_n) fft_acc_rd_en |-> acc_group_ok)
  else $error("accumulator reads do not form one window group");
  a_mult_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_seq_busy && fft_mult_s0 && (|fft_bank_rd_en_s0) |-> $countones(
      fft_bank_rd_en_s0
  ) == 8)
  else $error("multiply pass reads other than eight banks");

  // pass order
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_order_ok)
  else $error("a pass reads a point the previous pass has not written");
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_order_ok)
  else $error("a point is written out of pass order");
  a_run_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_done |-> run_complete_ok)
  else $error("a run ended before its last pass wrote every point");

  // frame handshakes
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) host_code_commit |-> !fft_busy && !fft_mem_request)
  else $error("code commit while a frame is in the engine");
  a_cir_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cir_rd_en |-> !fft_seq_busy)
  else $error("CIR read while the engine runs");
  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fft_cir_done |-> !fft_busy && !acq_acc_ready)
  else $error("CIR done with the engine busy or the accumulator still offered");
  a_acc_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) fft_acc_rd_en || fft_acc_release |-> fft_busy)
  else $error("accumulator access outside a frame");
  a_request_waits :
  assert property (@(posedge clk) disable iff (!rst_n) fft_mem_request |-> !fft_busy)
  else $error("memory request during a frame");
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) host_rx_reset && fft_busy |=> !fft_busy)
  else $error("receive reset left the engine busy");
  a_frame_writes :
  assert property (@(posedge clk) disable iff (!rst_n) (|fft_bank_wr_en_s10) && wr_frame_s10 |-> fft_busy)
  else $error("frame write outside a frame");

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on SYNCASYNCNET

endmodule

bind sfu_fft sfu_fft_checker #(
    .FFT_N(FFT_N),
    .ACC_WIDTH(ACC_WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fft_frame_start(fft_frame_start),
    .fft_spec_start(fft_spec_start),
    .fft_seq_busy(fft_seq_busy),
    .fft_seq_done(fft_seq_done),
    .fft_bank_rd_en_s0(fft_bank_rd_en_s0),
    .fft_bank_rd_addr_s0(fft_bank_rd_addr_s0),
    .fft_rd_pass_s0(fft_rd_pass_s0),
    .fft_mult_s0(fft_mult_s0),
    .fft_bank_wr_en_s10(fft_bank_wr_en_s10),
    .fft_bank_wr_addr_s10(fft_bank_wr_addr_s10),
    .fft_wr_pass_s9(fft_wr_pass_s9),
    .fft_wr_frame_s9(fft_wr_frame_s9),
    .host_code_commit(host_code_commit),
    .host_rx_reset(host_rx_reset),
    .acq_acc_ready(acq_acc_ready),
    .fft_acc_rd_en(fft_acc_rd_en),
    .fft_acc_rd_addr(fft_acc_rd_addr),
    .fft_acc_release(fft_acc_release),
    .fft_busy(fft_busy),
    .fft_mem_request(fft_mem_request),
    .fft_cir_done(fft_cir_done),
    .cir_rd_en(cir_rd_en)
);
