// One-read one-write RAM wrapper.
// Read data appear the cycle after rd_en and hold until the next read. A read
// and a write of the same address in one cycle return the old word in the
// behavioral model and an undefined word from the register-file macro, so no
// user relies on either. With SFU_ASAP7_MACROS defined we map arrays of at
// most 128 words onto 64-bit register-file slices and keep arrays under
// 4,096 bits in flops.

module sfu_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 48,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,

    // read port
    input wire rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data,

    // write port
    input wire wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data
);

`ifdef SFU_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH <= 128) && ((DEPTH <= 64 && WIDTH <= 64) || (DEPTH * WIDTH >= 4096));
  localparam FLOP_ARRAY = (DEPTH * WIDTH < 4096) && !USE_MACRO;
`else
  localparam USE_MACRO = 0;
  localparam FLOP_ARRAY = 1;
`endif

  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_WIDTH = SLICES * MACRO_WIDTH;

  generate
    if (FLOP_ARRAY) begin : g_model
      reg [WIDTH-1:0] ram_words[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data;

      always @(posedge clk) begin
        if (wr_en) ram_words[wr_addr] <= wr_data;
        if (rd_en) ram_rd_data <= ram_words[rd_addr];
      end

      assign rd_data = ram_rd_data;
    end else if (USE_MACRO) begin : g_macro
      wire [PADDED_WIDTH-1:0] ram_wr_data;
      // The padding bits of the last slice are never read.
      // verilator lint_off UNUSEDSIGNAL
      wire [PADDED_WIDTH-1:0] ram_macro_data;
      // verilator lint_on UNUSEDSIGNAL
      wire [MACRO_ADDR_W-1:0] ram_rd_addr;
      wire [MACRO_ADDR_W-1:0] ram_wr_addr;
      reg ram_rd_valid;
      reg [WIDTH-1:0] ram_rd_hold;

      assign ram_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
      assign ram_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign ram_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};

      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        if (MACRO_DEPTH == 64) begin : g_depth_64
          fakeregfile_64x64 u_regfile (
              .rclk(clk),
              .ren_in(rd_en),
              .raddr_in(ram_rd_addr),
              .rdata_out(ram_macro_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(wr_en),
              .waddr_in(ram_wr_addr),
              .wdata_in(ram_wr_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_depth_128
          fakeregfile_128x64 u_regfile (
              .rclk(clk),
              .ren_in(rd_en),
              .raddr_in(ram_rd_addr),
              .rdata_out(ram_macro_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(wr_en),
              .waddr_in(ram_wr_addr),
              .wdata_in(ram_wr_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end

      // hold the last read
      // The macro's output is undefined after a cycle without a read, so we
      // keep our own copy. The valid flop needs no reset because it only
      // delays rd_en by one cycle.
      always @(posedge clk) begin
        ram_rd_valid <= rd_en;
        if (ram_rd_valid) ram_rd_hold <= ram_macro_data[WIDTH-1:0];
      end

      assign rd_data = ram_rd_valid ? ram_macro_data[WIDTH-1:0] : ram_rd_hold;
    end else begin : g_unsupported
      // An array too large for both the macro and flops stops elaboration.
      sfu_ram_1r1w_size_not_supported u_size_not_supported ();
    end
  endgenerate

endmodule
