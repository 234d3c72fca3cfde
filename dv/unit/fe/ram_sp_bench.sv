// Random traffic and a reference for one sfu_ram_sp
`timescale 1ns / 1ps

module ram_sp_bench #(
    parameter int DEPTH = 320,
    parameter int WIDTH = 40
) (
    input  wire clk,
    input  wire traffic,
    output int  passed,
    output int  failed,
    output int  reads
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg en = 1'b0;
  reg we = 1'b0;
  reg [ADDR_W-1:0] addr = '0;
  reg [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;

  bit [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  bit read_known;
  bit started;
  bit [WIDTH-1:0] read_expected;
  bit [WIDTH-1:0] last_data;

  sfu_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic bit [WIDTH-1:0] random_word();
    bit [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index += 32) word = {word, $urandom};
    return word;
  endfunction

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $error("sp %0dx%0d: %s", DEPTH, WIDTH, what);
    end
  endfunction

  // read data the cycle after a read, held through writes and idle cycles
  always @(posedge clk) begin
    if (started && read_known) begin
      if (read_pending) begin
        check(rdata == read_expected, $sformatf("read %h, expected %h", rdata, read_expected));
        reads++;
        last_data = rdata;
      end else begin
        check(rdata == last_data, "read data not held");
      end
    end
    read_pending = en && !we;
    if (en && !we) begin
      read_known = written[addr];
      read_expected = model[addr];
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
    started = 1'b1;
  end

  always @(negedge clk) begin
    en    <= traffic && ($urandom_range(3) != 0);
    we    <= ($urandom_range(1) == 0);
    addr  <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

endmodule
