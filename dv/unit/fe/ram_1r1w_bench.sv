// Random traffic and a reference for one sfu_ram_1r1w
`timescale 1ns / 1ps

module ram_1r1w_bench #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 48
) (
    input  wire clk,
    input  wire traffic,
    output int  passed,
    output int  failed,
    output int  reads
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg rd_en = 1'b0;
  reg [ADDR_W-1:0] rd_addr = '0;
  wire [WIDTH-1:0] rd_data;
  reg wr_en = 1'b0;
  reg [ADDR_W-1:0] wr_addr = '0;
  reg [WIDTH-1:0] wr_data = '0;

  bit [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_pending;
  bit read_known;
  bit started;
  bit [WIDTH-1:0] read_expected;
  bit [WIDTH-1:0] last_data;

  sfu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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
      if (failed < 10) $error("1r1w %0dx%0d: %s", DEPTH, WIDTH, what);
    end
  endfunction

  // read data the cycle after a read, held otherwise
  always @(posedge clk) begin
    if (started && read_known) begin
      if (read_pending) begin
        check(rd_data == read_expected, $sformatf("read %h, expected %h", rd_data, read_expected));
        reads++;
        last_data = rd_data;
      end else begin
        check(rd_data == last_data, "read data not held");
      end
    end
    read_pending = rd_en;
    if (rd_en) begin
      read_known = written[rd_addr];
      read_expected = model[rd_addr];
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
    started = 1'b1;
  end

  // one address is never read and written in the same cycle
  always @(negedge clk) begin
    bit [ADDR_W-1:0] read_address;
    bit [ADDR_W-1:0] write_address;
    read_address  = ADDR_W'($urandom_range(DEPTH - 1));
    write_address = ADDR_W'($urandom_range(DEPTH - 2));
    if (write_address >= read_address) write_address = write_address + 1'b1;
    rd_en   <= traffic && ($urandom_range(2) == 0);
    wr_en   <= traffic && ($urandom_range(1) == 0);
    rd_addr <= read_address;
    wr_addr <= write_address;
    wr_data <= random_word();
  end

endmodule
