// Pool of sfu_div dividers taken in rotation.
// Every divider has the same latency and starts go round the pool in order,
// so results come back in start order, at most one per cycle, each with the
// tag given at its start. A start is taken while pool_ready is high, that is
// while the next divider in rotation is idle, and reaches that divider one
// cycle later from the input registers. We form 3d once for every start in
// a shared adder and hand it to the divider at the end of its second cycle.

module sfu_div_pool #(
    parameter NUM_W = 76,
    parameter DEN_W = 35,
    parameter QUOT_W = 23,
    parameter TAG_W = 3,
    parameter DIVIDERS = 3
) (
    input wire clk,
    input wire rst_n,
    input wire pool_start,
    output wire pool_ready,
    input wire [TAG_W-1:0] pool_tag,
    input wire [NUM_W-1:0] pool_numerator,
    input wire [DEN_W-1:0] pool_denominator,
    output reg pool_done,
    output reg [TAG_W-1:0] pool_done_tag,
    output reg [QUOT_W-1:0] pool_quotient,
    output reg pool_overflow
);

  localparam INDEX_W = (DIVIDERS <= 2) ? 1 : (DIVIDERS <= 4) ? 2 : (DIVIDERS <= 8) ? 3 : 4;
  localparam integer LAST_INDEX_VALUE = DIVIDERS - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_INDEX_VALUE[INDEX_W-1:0];
  localparam TRIPLE_W = DEN_W + 2;
  localparam CHUNK_W = (TRIPLE_W > 25) ? 24 : TRIPLE_W / 2;
  localparam HIGH_W = TRIPLE_W - CHUNK_W;

  // rotation
  reg [INDEX_W-1:0] pool_start_ptr;
  reg [INDEX_W-1:0] pool_done_ptr;
  wire [DIVIDERS-1:0] pool_busy;
  wire [DIVIDERS-1:0] pool_finished;
  wire [QUOT_W-1:0] pool_quotients[0:DIVIDERS-1];
  wire [DIVIDERS-1:0] pool_overflows;
  reg [TAG_W-1:0] pool_tags[0:DIVIDERS-1];
  reg pool_next_busy;

  // input registers
  reg pool_start_s1;
  reg [INDEX_W-1:0] pool_target_s1;
  reg [TAG_W-1:0] pool_tag_s1;
  reg [NUM_W-1:0] pool_numerator_s1;
  reg [DEN_W-1:0] pool_divisor_s1;

  // shared 3d adder
  reg [CHUNK_W:0] pool_triple_low_s2;
  reg [HIGH_W-1:0] pool_triple_high_zero_s2;
  reg [HIGH_W-1:0] pool_triple_high_one_s2;
  reg [TRIPLE_W-1:0] pool_triple_s3;
  wire [TRIPLE_W-1:0] pool_single_s1 = {2'b00, pool_divisor_s1};
  wire [TRIPLE_W-1:0] pool_double_s1 = {1'b0, pool_divisor_s1, 1'b0};

  wire pool_accept = pool_start && pool_ready;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_start_ptr <= {INDEX_W{1'b0}};
      pool_done_ptr  <= {INDEX_W{1'b0}};
      pool_start_s1  <= 1'b0;
    end else begin
      if (pool_accept) begin
        pool_start_ptr <= (pool_start_ptr == LAST_INDEX) ? {INDEX_W{1'b0}} : pool_start_ptr + 1'b1;
      end
      if (pool_done) begin
        pool_done_ptr <= (pool_done_ptr == LAST_INDEX) ? {INDEX_W{1'b0}} : pool_done_ptr + 1'b1;
      end
      pool_start_s1 <= pool_accept;
    end
  end

  always @(posedge clk) begin
    pool_target_s1 <= pool_start_ptr;
    pool_tag_s1 <= pool_tag;
    pool_numerator_s1 <= pool_numerator;
    pool_divisor_s1 <= pool_denominator;
  end

  // 3d in two cycles, registered once more for the divider
  always @(posedge clk) begin
    pool_triple_low_s2 <= {1'b0, pool_single_s1[CHUNK_W-1:0]} + {1'b0, pool_double_s1[CHUNK_W-1:0]};
    pool_triple_high_zero_s2 <= pool_single_s1[TRIPLE_W-1:CHUNK_W] + pool_double_s1[TRIPLE_W-1:CHUNK_W];
    pool_triple_high_one_s2 <= pool_single_s1[TRIPLE_W-1:CHUNK_W] +
        pool_double_s1[TRIPLE_W-1:CHUNK_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
    pool_triple_s3 <= {
      pool_triple_low_s2[CHUNK_W] ? pool_triple_high_one_s2 : pool_triple_high_zero_s2,
      pool_triple_low_s2[CHUNK_W-1:0]
    };
  end

  genvar k;
  generate
    for (k = 0; k < DIVIDERS; k = k + 1) begin : g_divider
      wire start = pool_start_s1 && pool_target_s1 == k;

      always @(posedge clk) begin
        if (start) pool_tags[k] <= pool_tag_s1;
      end

      sfu_div #(
          .NUM_W (NUM_W),
          .DEN_W (DEN_W),
          .QUOT_W(QUOT_W)
      ) u_div (
          .clk(clk),
          .rst_n(rst_n),
          .div_start(start),
          .div_numerator(pool_numerator_s1),
          .div_denominator(pool_divisor_s1),
          .div_triple_in(pool_triple_s3),
          .div_busy(pool_busy[k]),
          .div_done(pool_finished[k]),
          .div_quotient(pool_quotients[k]),
          .div_overflow(pool_overflows[k])
      );
    end
  endgenerate

  // The muxes are loops over the dividers, so that no read passes the last
  // one when DIVIDERS is not a power of two.
  always @(*) begin
    pool_next_busy = 1'b0;
    pool_done = 1'b0;
    pool_done_tag = {TAG_W{1'b0}};
    pool_quotient = {QUOT_W{1'b0}};
    pool_overflow = 1'b0;
    for (i = 0; i < DIVIDERS; i = i + 1) begin
      if (pool_start_ptr == i[INDEX_W-1:0]) begin
        pool_next_busy = pool_busy[i];
      end
      if (pool_done_ptr == i[INDEX_W-1:0]) begin
        pool_done = pool_finished[i];
        pool_done_tag = pool_tags[i];
        pool_quotient = pool_quotients[i];
        pool_overflow = pool_overflows[i];
      end
    end
  end

  // A divider whose start is still in the input registers is not busy yet.
  assign pool_ready = !pool_next_busy && !(pool_start_s1 && pool_target_s1 == pool_start_ptr);

endmodule
