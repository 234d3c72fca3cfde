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
    acq_dly_cycle,
    acq_dly_in_i0,
    acq_dly_in_q0,
    acq_dly_in_i1,
    acq_dly_in_q1,
    acq_dly_restart,
    acq_dly_guard,
    acq_dly_drop_next,
    acq_dly_repeat_next,
    acq_dly_cycles,
    acq_dly_running,
    acq_dly_underrun,
    acq_dly_out_i0,
    acq_dly_out_q0,
    acq_dly_out_i1,
    acq_dly_out_q1
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [ACQ_DLY_TURN_W-1:0] acq_dly_cycle;
  input wire [SAMPLE_W-1:0] acq_dly_in_i0;
  input wire [SAMPLE_W-1:0] acq_dly_in_q0;
  input wire [SAMPLE_W-1:0] acq_dly_in_i1;
  input wire [SAMPLE_W-1:0] acq_dly_in_q1;
  input wire acq_dly_restart;
  input wire [INDEX_W-1:0] acq_dly_guard;
  input wire acq_dly_drop_next;
  input wire acq_dly_repeat_next;
  output reg [ACQ_DLY_CW-1:0] acq_dly_cycles;
  output reg acq_dly_running;
  output wire acq_dly_underrun;
  output wire [SAMPLE_W-1:0] acq_dly_out_i0;
  output wire [SAMPLE_W-1:0] acq_dly_out_q0;
  output wire [SAMPLE_W-1:0] acq_dly_out_i1;
  output wire [SAMPLE_W-1:0] acq_dly_out_q1;

  localparam SAMPLE_BITS = 2 * SAMPLE_W;
  localparam WORD_W = ACQ_WORD_SAMPLES * SAMPLE_BITS;
  localparam PAIR_BITS = 2 * SAMPLE_BITS;

  // turn flags
  // The cycle count fans out over the whole correlator, so we decode our two
  // turns from it a cycle early into flags of our own. The count starts at
  // zero from reset, which is why the zero flag resets high.
  reg acq_write_turn;
  reg acq_cycle_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_write_turn <= 1'b0;
      acq_cycle_zero <= 1'b1;
    end else begin
      acq_write_turn <= acq_dly_cycle == 2'b10;
      acq_cycle_zero <= acq_dly_cycle == 2'b11;
    end
  end

  // write side
  reg [3*PAIR_BITS-1:0] acq_pack_line;
  reg [ACQ_DLY_AW-1:0] acq_write_addr;
  wire [PAIR_BITS-1:0] acq_in_pair = {acq_dly_in_q1, acq_dly_in_i1, acq_dly_in_q0, acq_dly_in_i0};
  wire [WORD_W-1:0] acq_write_word = {acq_in_pair, acq_pack_line};

  always @(posedge clk) begin
    acq_pack_line <= {acq_in_pair, acq_pack_line[3*PAIR_BITS-1:PAIR_BITS]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_write_addr <= {ACQ_DLY_AW{1'b0}};
    end else if (acq_write_turn) begin
      acq_write_addr <= acq_write_addr + 1'b1;
    end
  end

  // delay in words from the guard
  reg [ACQ_DLY_AW-1:0] acq_delay_words;
  reg acq_prime_wait;
  reg [1:0] acq_prime_count;
  localparam integer DELAY_FIXED = FFT_N + ACQ_DEC_SAMPLES + ACQ_MARGIN_SAMPLES + 3;
  // verilator lint_off UNUSEDSIGNAL
  wire [ACQ_DLY_CW-1:0] acq_delay_needed = DELAY_FIXED[ACQ_DLY_CW-1:0] + {1'b0, acq_dly_guard};
  // verilator lint_on UNUSEDSIGNAL
  wire acq_prime_now = acq_prime_wait && acq_cycle_zero;

  // read side
  reg [ACQ_DLY_AW-1:0] acq_read_addr;
  reg acq_read_pending;
  reg [ACQ_QUEUE_CW-1:0] acq_queue_count;
  reg [SAMPLE_BITS*ACQ_QUEUE_DEPTH-1:0] acq_queue_data;
  reg [SAMPLE_BITS*ACQ_QUEUE_DEPTH-1:0] acq_queue_next;
  reg [ACQ_QUEUE_CW-1:0] acq_queue_kept;
  reg [1:0] acq_pop_count;
  reg [1:0] acq_pop_next;
  reg acq_running_next;
  reg [ACQ_QUEUE_CW-1:0] acq_count_next;
  wire [WORD_W-1:0] acq_read_word;
  wire [ACQ_QUEUE_CW-1:0] acq_queue_promised = acq_queue_count + (acq_read_pending ? ACQ_WORD_SAMPLES : 0);
  wire acq_read_turn = !acq_write_turn && (acq_prime_now || ((acq_dly_running || (acq_prime_count != 2'd0)) && (acq_queue_promised <= ACQ_QUEUE_REFILL)));
  wire [ACQ_DLY_AW-1:0] acq_read_addr_now = acq_prime_now ? acq_write_addr - acq_delay_words : acq_read_addr;
  integer slot;

  // samples taken from the queue in the next cycle
  // The count is registered a cycle ahead from the grid's early slip strobes,
  // because it steers every slot of the queue.
  always @(*) begin
    if (acq_dly_restart) begin
      acq_running_next = 1'b0;
    end else if (!acq_prime_now && (acq_prime_count != 2'd0)) begin
      acq_running_next = acq_prime_count == 2'd1;
    end else begin
      acq_running_next = acq_dly_running;
    end
  end

  always @(*) begin
    if (!acq_running_next) begin
      acq_pop_next = 2'd0;
    end else if (acq_dly_drop_next) begin
      acq_pop_next = 2'd3;
    end else if (acq_dly_repeat_next) begin
      acq_pop_next = 2'd1;
    end else begin
      acq_pop_next = 2'd2;
    end
  end

  // samples kept in the next cycle
  // We register the kept count together with the pop count rather than
  // subtract behind it, because it steers the slot selects and the placement
  // of the fresh word. It always equals acq_queue_count minus acq_pop_count.
  always @(*) begin
    if (acq_dly_restart || acq_prime_now) begin
      acq_count_next = {ACQ_QUEUE_CW{1'b0}};
    end else begin
      acq_count_next = acq_queue_kept + (acq_read_pending ? ACQ_WORD_SAMPLES : 0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_pop_count  <= 2'd0;
      acq_queue_kept <= {ACQ_QUEUE_CW{1'b0}};
    end else begin
      acq_pop_count  <= acq_pop_next;
      acq_queue_kept <= acq_count_next - {{(ACQ_QUEUE_CW - 2) {1'b0}}, acq_pop_next};
    end
  end

  // shift out the popped samples, append a fresh word behind the kept ones
  localparam QUEUE_BITS = SAMPLE_BITS * ACQ_QUEUE_DEPTH;
  wire [QUEUE_BITS-1:0] acq_queue_shifted = acq_queue_data >> (acq_pop_count * SAMPLE_BITS);
  wire [QUEUE_BITS-1:0] acq_word_placed = {{(QUEUE_BITS - WORD_W) {1'b0}}, acq_read_word} << (acq_queue_kept * SAMPLE_BITS);

  always @(*) begin
    for (slot = 0; slot < ACQ_QUEUE_DEPTH; slot = slot + 1) begin
      if (slot < {27'd0, acq_queue_kept}) begin
        acq_queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = acq_queue_shifted[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end else if (acq_read_pending) begin
        acq_queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = acq_word_placed[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end else begin
        acq_queue_next[slot*SAMPLE_BITS+:SAMPLE_BITS] = acq_queue_data[slot*SAMPLE_BITS+:SAMPLE_BITS];
      end
    end
  end

  always @(posedge clk) begin
    acq_queue_data <= acq_queue_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_delay_words <= {ACQ_DLY_AW{1'b0}};
      acq_dly_cycles <= {ACQ_DLY_CW{1'b0}};
      acq_prime_wait <= 1'b0;
      acq_prime_count <= 2'd0;
      acq_read_addr <= {ACQ_DLY_AW{1'b0}};
      acq_read_pending <= 1'b0;
      acq_queue_count <= {ACQ_QUEUE_CW{1'b0}};
      acq_dly_running <= 1'b0;
    end else begin
      acq_read_pending <= acq_read_turn;
      if (acq_read_turn) begin
        acq_read_addr <= acq_read_addr_now + 1'b1;
      end
      if (acq_dly_restart) begin
        acq_delay_words  <= acq_delay_needed[ACQ_DLY_CW-1:3];
        acq_dly_cycles   <= {1'b0, acq_delay_needed[ACQ_DLY_CW-1:3], 2'b10};
        acq_prime_wait   <= 1'b1;
        acq_prime_count  <= 2'd0;
        acq_dly_running  <= 1'b0;
        acq_queue_count  <= {ACQ_QUEUE_CW{1'b0}};
        acq_read_pending <= 1'b0;
      end else if (acq_prime_now) begin
        acq_prime_wait  <= 1'b0;
        acq_prime_count <= 2'd1;
        acq_queue_count <= {ACQ_QUEUE_CW{1'b0}};
      end else begin
        acq_queue_count <= acq_count_next;
        if (acq_prime_count != 2'd0) begin
          acq_prime_count <= acq_prime_count - 2'd1;
          acq_dly_running <= acq_prime_count == 2'd1;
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
      .en(acq_write_turn || acq_read_turn),
      .we(acq_write_turn),
      .addr(acq_write_turn ? acq_write_addr : acq_read_addr_now),
      .wdata(acq_write_word),
      .rdata(acq_read_word)
  );

  assign acq_dly_underrun = acq_dly_running && (acq_queue_count < {{(ACQ_QUEUE_CW - 2) {1'b0}}, 2'd3});
  assign acq_dly_out_i0 = acq_queue_data[0+:SAMPLE_W];
  assign acq_dly_out_q0 = acq_queue_data[SAMPLE_W+:SAMPLE_W];
  assign acq_dly_out_i1 = acq_queue_data[SAMPLE_BITS+:SAMPLE_W];
  assign acq_dly_out_q1 = acq_queue_data[SAMPLE_BITS+SAMPLE_W+:SAMPLE_W];

endmodule
