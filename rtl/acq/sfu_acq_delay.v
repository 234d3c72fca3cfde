// Delay buffer between the front end and the accumulator.
// We pack eight samples into one word of a one-port RAM every four cycles and
// read words back into a small sample queue, so the port has room for both.
// The queue hands out two samples a cycle, or one and three at a repeat or a
// drop, which keeps lane 0 on even grid indices across slips.

module sfu_acq_delay #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    dly_cycle,
    dly_in_i0,
    dly_in_q0,
    dly_in_i1,
    dly_in_q1,
    dly_restart,
    dly_guard,
    dly_drop,
    dly_repeat,
    dly_cycles,
    dly_running,
    dly_underrun,
    dly_out_i0,
    dly_out_q0,
    dly_out_i1,
    dly_out_q1
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [1:0] dly_cycle;
  input wire [SAMPLE_W-1:0] dly_in_i0;
  input wire [SAMPLE_W-1:0] dly_in_q0;
  input wire [SAMPLE_W-1:0] dly_in_i1;
  input wire [SAMPLE_W-1:0] dly_in_q1;
  input wire dly_restart;
  input wire [INDEX_W-1:0] dly_guard;
  input wire dly_drop;
  input wire dly_repeat;
  output reg [ACQ_DLY_CW-1:0] dly_cycles;
  output reg dly_running;
  output wire dly_underrun;
  output wire [SAMPLE_W-1:0] dly_out_i0;
  output wire [SAMPLE_W-1:0] dly_out_q0;
  output wire [SAMPLE_W-1:0] dly_out_i1;
  output wire [SAMPLE_W-1:0] dly_out_q1;

  localparam SAMPLE_BITS = 2 * SAMPLE_W;
  localparam WORD_W = ACQ_WORD_SAMPLES * SAMPLE_BITS;
  localparam PAIR_BITS = 2 * SAMPLE_BITS;

  // write side
  reg [3*PAIR_BITS-1:0] pack_line;
  reg [ACQ_DLY_AW-1:0] write_addr;
  wire write_turn = dly_cycle[1:0] == 2'b11;
  wire [PAIR_BITS-1:0] in_pair = {dly_in_q1, dly_in_i1, dly_in_q0, dly_in_i0};
  wire [WORD_W-1:0] write_word = {in_pair, pack_line};

  always @(posedge clk) begin
    pack_line <= {in_pair, pack_line[3*PAIR_BITS-1:PAIR_BITS]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= {ACQ_DLY_AW{1'b0}};
    end else if (write_turn) begin
      write_addr <= write_addr + 1'b1;
    end
  end

  // delay in words from the guard
  reg [ACQ_DLY_AW-1:0] delay_words;
  reg prime_wait;
  reg [1:0] prime_count;
  localparam integer DELAY_FIXED = FFT_N + ACQ_DEC_SAMPLES + ACQ_MARGIN_SAMPLES + 3;
  // verilator lint_off UNUSEDSIGNAL
  wire [ACQ_DLY_CW-1:0] delay_needed = DELAY_FIXED[ACQ_DLY_CW-1:0] + {1'b0, dly_guard};
  // verilator lint_on UNUSEDSIGNAL
  wire prime_now = prime_wait && (dly_cycle[1:0] == 2'b00);

  // read side
  reg [ACQ_DLY_AW-1:0] read_addr;
  reg read_pending;
  reg [ACQ_QUEUE_CW-1:0] queue_count;
  reg [SAMPLE_BITS*ACQ_QUEUE_DEPTH-1:0] queue_data;
  reg [SAMPLE_BITS*ACQ_QUEUE_DEPTH-1:0] queue_next;
  reg [ACQ_QUEUE_CW-1:0] queue_kept;
  reg [1:0] pop_count;
  wire [ACQ_QUEUE_CW-1:0] pop_wide = {{(ACQ_QUEUE_CW - 2) {1'b0}}, pop_count};
  wire [WORD_W-1:0] read_word;
  wire [ACQ_QUEUE_CW-1:0] queue_promised = queue_count + (read_pending ? ACQ_WORD_SAMPLES : 0);
  wire read_turn = !write_turn && (prime_now || ((dly_running || (prime_count != 2'd0)) && (queue_promised <= ACQ_QUEUE_REFILL)));
  wire [ACQ_DLY_AW-1:0] read_addr_now = prime_now ? write_addr - delay_words : read_addr;
  integer slot;

  always @(*) begin
    if (!dly_running) begin
      pop_count = 2'd0;
    end else if (dly_drop) begin
      pop_count = 2'd3;
    end else if (dly_repeat) begin
      pop_count = 2'd1;
    end else begin
      pop_count = 2'd2;
    end
  end

  // shift out the popped samples, append a fresh word behind the kept ones
  localparam QUEUE_BITS = SAMPLE_BITS * ACQ_QUEUE_DEPTH;
  wire [QUEUE_BITS-1:0] queue_shifted = queue_data >> (pop_count * SAMPLE_BITS);
  wire [QUEUE_BITS-1:0] word_placed = {{(QUEUE_BITS - WORD_W) {1'b0}}, read_word} << (queue_kept * SAMPLE_BITS);

  always @(*) begin
    queue_kept = queue_count - pop_wide;
    for (slot = 0; slot < ACQ_QUEUE_DEPTH; slot = slot + 1) begin
      if (slot < {27'd0, queue_kept}) begin
        queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = queue_shifted[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end else if (read_pending) begin
        queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = word_placed[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end else begin
        queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = queue_data[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end
    end
  end

  always @(posedge clk) begin
    queue_data <= queue_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_words <= {ACQ_DLY_AW{1'b0}};
      dly_cycles <= {ACQ_DLY_CW{1'b0}};
      prime_wait <= 1'b0;
      prime_count <= 2'd0;
      read_addr <= {ACQ_DLY_AW{1'b0}};
      read_pending <= 1'b0;
      queue_count <= {ACQ_QUEUE_CW{1'b0}};
      dly_running <= 1'b0;
    end else begin
      read_pending <= read_turn;
      if (read_turn) begin
        read_addr <= read_addr_now + 1'b1;
      end
      if (dly_restart) begin
        delay_words  <= delay_needed[ACQ_DLY_CW-1:3];
        dly_cycles   <= {1'b0, delay_needed[ACQ_DLY_CW-1:3], 2'b10};
        prime_wait   <= 1'b1;
        prime_count  <= 2'd0;
        dly_running  <= 1'b0;
        queue_count  <= {ACQ_QUEUE_CW{1'b0}};
        read_pending <= 1'b0;
      end else if (prime_now) begin
        prime_wait  <= 1'b0;
        prime_count <= 2'd1;
        queue_count <= {ACQ_QUEUE_CW{1'b0}};
      end else begin
        queue_count <= queue_kept + (read_pending ? ACQ_WORD_SAMPLES : 0);
        if (prime_count != 2'd0) begin
          prime_count <= prime_count - 2'd1;
          dly_running <= prime_count == 2'd1;
        end
      end
    end
  end

  // The port reads only in cycles without a write, so a queue refill can wait
  // one cycle, which the refill level covers.
  sfu_ram_sp #(
      .DEPTH(ACQ_DLY_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .en(write_turn || read_turn),
      .we(write_turn),
      .addr(write_turn ? write_addr : read_addr_now),
      .wdata(write_word),
      .rdata(read_word)
  );

  assign dly_underrun = dly_running && (queue_count < {{(ACQ_QUEUE_CW - 2) {1'b0}}, 2'd3});
  assign dly_out_i0   = queue_data[0+:SAMPLE_W];
  assign dly_out_q0   = queue_data[SAMPLE_W+:SAMPLE_W];
  assign dly_out_i1   = queue_data[SAMPLE_BITS+:SAMPLE_W];
  assign dly_out_q1   = queue_data[SAMPLE_BITS+SAMPLE_W+:SAMPLE_W];

endmodule
