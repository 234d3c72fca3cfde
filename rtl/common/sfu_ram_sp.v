// One-port RAM wrapper.
// A read (en high, we low) returns the word the next cycle, and rdata holds
// through writes and idle cycles until the next read. With SFU_ASAP7_MACROS
// defined we tile arrays of 4,096 bits or more over 256x256 one-port macros,
// by rows of 256 words and columns of 256 bits, and keep smaller ones in flops.

module sfu_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_W-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef SFU_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH >= 4096);
`else
  localparam USE_MACRO = 0;
`endif

  localparam MACRO_WIDTH = 256;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PADDED_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W + 1;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_W;

  generate
    if (!USE_MACRO) begin : g_model
      reg [WIDTH-1:0] ram_words [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata;

      always @(posedge clk) begin
        if (en && we) ram_words[addr] <= wdata;
        if (en && !we) ram_rdata <= ram_words[addr];
      end

      assign rdata = ram_rdata;
    end else begin : g_macro
      wire [PADDED_ADDR_W-1:0] ram_addr;
      wire [ROW_W-1:0] ram_row;
      wire [PADDED_WIDTH-1:0] ram_wdata;
      wire [ROW_SLOTS*PADDED_WIDTH-1:0] ram_macro_data;
      reg ram_rd_valid;
      reg [ROW_W-1:0] ram_rd_row;
      reg [WIDTH-1:0] ram_rd_hold;
      wire [WIDTH-1:0] ram_rd_selected;

      assign ram_addr  = {{(PADDED_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign ram_row   = (ROWS > 1) ? ram_addr[MACRO_ADDR_W+:ROW_W] : {ROW_W{1'b0}};
      assign ram_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram7_256x256 u_ram (
              .clk(clk),
              .ce_in(en && (ram_row == row)),
              .we_in(we),
              .addr_in(ram_addr[MACRO_ADDR_W-1:0]),
              .wd_in(ram_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(ram_macro_data[row*PADDED_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // rows past the last macro read as zero
      if (ROW_SLOTS > ROWS) begin : g_row_padding
        assign ram_macro_data[ROW_SLOTS*PADDED_WIDTH-1:ROWS*PADDED_WIDTH] = {
          ((ROW_SLOTS - ROWS) * PADDED_WIDTH) {1'b0}
        };
      end

      // row select and hold
      // The macro's output is undefined after a write or an idle cycle, so
      // we keep our own copy. These flops only delay en, we and the row by
      // one cycle and need no reset.
      always @(posedge clk) begin
        ram_rd_valid <= en && !we;
        if (en && !we) ram_rd_row <= ram_row;
        if (ram_rd_valid) ram_rd_hold <= ram_rd_selected;
      end

      assign ram_rd_selected = ram_macro_data[ram_rd_row*PADDED_WIDTH+:WIDTH];
      assign rdata = ram_rd_valid ? ram_rd_selected : ram_rd_hold;
    end
  endgenerate

endmodule
