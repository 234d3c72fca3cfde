// Divider pool against the division of the simulator
`timescale 1ns / 1ps

module sfu_div_tb;
  parameter int NUM_W = 76;
  parameter int DEN_W = 35;
  parameter int QUOT_W = 23;
  parameter int DIVIDERS = 3;
  parameter int DIVISIONS = 4000;

  localparam int TAG_W = 4;

  typedef struct {
    bit [TAG_W-1:0] tag;
    bit [QUOT_W-1:0] quotient;
    bit overflow;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pool_start = 1'b0;
  logic pool_ready;
  logic [TAG_W-1:0] pool_tag = '0;
  logic [NUM_W-1:0] pool_numerator = '0;
  logic [DEN_W-1:0] pool_denominator = '0;
  logic pool_done;
  logic [TAG_W-1:0] pool_done_tag;
  logic [QUOT_W-1:0] pool_quotient;
  logic pool_overflow;

  expected_t pending[$];
  int started = 0;
  int checked = 0;
  int errors = 0;
  int overflows = 0;
  int waits = 0;

  always #1 clk = ~clk;

  sfu_div_pool #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUOT_W(QUOT_W),
      .TAG_W(TAG_W),
      .DIVIDERS(DIVIDERS)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .pool_start(pool_start),
      .pool_ready(pool_ready),
      .pool_tag(pool_tag),
      .pool_numerator(pool_numerator),
      .pool_denominator(pool_denominator),
      .pool_done(pool_done),
      .pool_done_tag(pool_done_tag),
      .pool_quotient(pool_quotient),
      .pool_overflow(pool_overflow)
  );

  // reference
  function automatic expected_t reference(bit [NUM_W-1:0] numerator, bit [DEN_W-1:0] denominator,
                                          bit [TAG_W-1:0] tag);
    bit [127:0] quotient;
    expected_t result;
    quotient = 128'(numerator) / 128'(denominator);
    result.tag = tag;
    result.overflow = quotient >= (128'd1 << QUOT_W);
    result.quotient = result.overflow ? '0 : quotient[QUOT_W-1:0];
    return result;
  endfunction

  // operands, a third of them at the edges of the range
  function automatic bit [DEN_W-1:0] pick_denominator();
    bit [DEN_W-1:0] value;
    int shift;
    case ($urandom_range(
        5
    ))
      0: value = 1;
      1: value = '1;
      2: value = DEN_W'(1) << $urandom_range(DEN_W - 1);
      default: begin
        value = {$urandom, $urandom};
        shift = $urandom_range(DEN_W - 1);
        value = value >> shift;
      end
    endcase
    return (value == 0) ? DEN_W'(1) : value;
  endfunction

  function automatic bit [NUM_W-1:0] pick_numerator(bit [DEN_W-1:0] denominator);
    bit [127:0] edge_value;
    bit [NUM_W-1:0] value;
    edge_value = 128'(denominator) << QUOT_W;
    case ($urandom_range(
        7
    ))
      0: value = NUM_W'(edge_value - 1);
      1: value = NUM_W'(edge_value);
      2: value = '0;
      3: value = '1;
      default: begin
        value = {$urandom, $urandom, $urandom};
        value = value >> $urandom_range(NUM_W - 1);
      end
    endcase
    return value;
  endfunction

  // results in start order
  always @(posedge clk) begin
    if (rst_n && pool_done) begin
      expected_t want;
      if (pending.size() == 0) begin
        $error("result without a start, tag %0d", pool_done_tag);
        errors++;
      end else begin
        want = pending.pop_front();
        if (pool_done_tag != want.tag || pool_overflow != want.overflow ||
            (!want.overflow && pool_quotient != want.quotient)) begin
          $error("tag %0d quotient %h overflow %b, expected tag %0d quotient %h overflow %b",
                 pool_done_tag, pool_quotient, pool_overflow, want.tag, want.quotient,
                 want.overflow);
          errors++;
        end
        checked++;
      end
    end
  end

  // Stimulus changes and ready is read on the falling edge, away from the
  // rising edge at which the pool takes a start, so that no simulator can
  // order the two differently.
  task automatic divide(bit [NUM_W-1:0] numerator, bit [DEN_W-1:0] denominator);
    @(negedge clk);
    pool_start = 1'b1;
    pool_tag = TAG_W'(started);
    pool_numerator = numerator;
    pool_denominator = denominator;
    while (!pool_ready) begin
      waits++;
      @(negedge clk);
    end
    pending.push_back(reference(numerator, denominator, TAG_W'(started)));
    if (pending[$].overflow) overflows++;
    started++;
  endtask

  task automatic pause(int cycles);
    if (cycles > 0) begin
      @(negedge clk);
      pool_start = 1'b0;
      repeat (cycles - 1) @(negedge clk);
    end
  endtask

  initial begin
    bit [DEN_W-1:0] denominator;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // back to back, then with random gaps
    for (int n = 0; n < DIVISIONS; n++) begin
      denominator = pick_denominator();
      divide(pick_numerator(denominator), denominator);
      if (n >= DIVISIONS / 4) pause($urandom_range(12));
    end
    pause(1);

    repeat (4 * QUOT_W + 20) @(posedge clk);
    if (pending.size() != 0) begin
      $error("%0d divisions never returned", pending.size());
      errors++;
    end
    $display("sfu_div: %0d divisions checked, %0d overflowed, %0d wait cycles", checked, overflows,
             waits);
    if (errors == 0 && checked == DIVISIONS && overflows > 0 && waits > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "divider pool test failed");
    end
  end

endmodule
