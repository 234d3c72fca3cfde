// Unit testbench of the angle unit's CORDIC against the specified steps
`timescale 1ns / 1ps

module tb_aoa_cordic;

  parameter int VECTORS = 200000;

  `include "aoa_angle_model.svh"

  localparam int LATENCY = 15;
  localparam int TAG_W = 2;

  typedef struct {
    int x;
    int y;
    int tag;
    int phase;
    int cycle;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic in_valid = 1'b0;
  logic [TAG_W-1:0] in_tag = '0;
  logic [15:0] in_x = '0;
  logic [15:0] in_y = '0;
  wire out_valid;
  wire [TAG_W-1:0] out_tag;
  wire [15:0] out_phase;

  sfu_aoa_cordic #(
      .CORDIC_TAG_W(TAG_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cordic_in_valid(in_valid),
      .cordic_in_tag(in_tag),
      .cordic_in_x(in_x),
      .cordic_in_y(in_y),
      .cordic_out_valid(out_valid),
      .cordic_out_tag(out_tag),
      .cordic_out_phase(out_phase)
  );

  request_t pending[$];
  int cycle = 0;
  int sent = 0;
  int checked = 0;
  int errors = 0;
  real worst_error = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  // results in order, at the fixed latency
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      request_t want;
      if (pending.size() == 0) begin
        errors++;
        $error("result without a request");
      end else begin
        want = pending.pop_front();
        if (out_phase !== 16'(want.phase) || out_tag !== TAG_W'(want.tag) ||
            cycle - want.cycle != LATENCY) begin
          errors++;
          if (errors < 20)
            $error(
                "(%0d, %0d): phase %0d tag %0d after %0d cycles, expected %0d tag %0d after %0d",
                want.x,
                want.y,
                out_phase,
                out_tag,
                cycle - want.cycle,
                want.phase,
                want.tag,
                LATENCY
            );
        end
        checked++;
      end
    end
  end

  // Inputs change on the falling edge, away from the sampling edge.
  task automatic send(int x, int y);
    request_t item;
    real truth;
    real error;
    x = aoa_angle_model::to_signed16(x);
    y = aoa_angle_model::to_signed16(y);
    @(negedge clk);
    in_valid = 1'b1;
    in_x = 16'(x);
    in_y = 16'(y);
    in_tag = TAG_W'($urandom);
    item.x = x;
    item.y = y;
    item.tag = in_tag;
    item.phase = aoa_angle_model::cordic(x, y);
    item.cycle = cycle;
    pending.push_back(item);
    sent++;
    // distance from the true phase, for the log
    if (x != 0 || y != 0) begin
      truth = $atan2(y, x) / (2.0 * 3.14159265358979) * 65536.0;
      error = item.phase - truth;
      while (error > 32768.0) error -= 65536.0;
      while (error < -32768.0) error += 65536.0;
      if (error < 0) error = -error;
      if ((x * x + y * y > 1_000_000) && error > worst_error) worst_error = error;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_x = 16'($urandom);
      in_y = 16'($urandom);
    end
  endtask

  // a random component with a random bit length
  function automatic int pick();
    int length = $urandom_range(16);
    int value = $urandom_range(0, (1 << length) - 1);
    if ($urandom_range(1)) value = -value;
    if (value < -32768) value = -32768;
    if (value > 32767) value = 32767;
    return value;
  endfunction

  int edges[$] = '{0, 1, -1, 2, -2, 100, -100, 16383, 16384, -16384, 32766, 32767, -32767, -32768};

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // axes, diagonals and octant edges at every size of the edge list
    foreach (edges[i]) begin
      foreach (edges[j]) send(edges[i], edges[j]);
    end
    for (int m = -32768; m <= 32767; m += 257) begin
      send(m, m);
      send(m, -m);
      send(m, m + 1);
      send(m, m - 1);
      send(-m, m + 1);
      send(m + 1, -m);
      send(m, 0);
      send(0, m);
    end
    idle(20);

    // random vectors, back to back and with gaps
    for (int n = 0; n < VECTORS; n++) begin
      if (n % 2) send(pick(), pick());
      else send($urandom_range(0, 65535) - 32768, $urandom_range(0, 65535) - 32768);
      if (n > VECTORS / 2 && $urandom_range(3) == 0) idle($urandom_range(1, 20));
    end
    idle(LATENCY + 5);

    if (pending.size() != 0) begin
      errors++;
      $error("%0d results never came", pending.size());
    end
    $display("tb_aoa_cordic: %0d vectors checked, worst distance from atan2 %0.2f (2^-16 turn)",
             checked, worst_error);
    if (errors == 0 && checked == sent) $display("PASS tb_aoa_cordic");
    else $display("FAIL tb_aoa_cordic: %0d errors", errors);
    $finish;
  end

endmodule
