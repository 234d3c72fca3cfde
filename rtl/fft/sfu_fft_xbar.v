// Crossbar between the FFT banks and the butterfly lanes

module sfu_fft_xbar #(
    parameter WIDTH = 48,
    parameter TO_BANKS = 0
) (
    fft_xbar_in,
    fft_xbar_rot,
    fft_xbar_xor,
    fft_xbar_out
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_fft.vh"
  // verilator lint_on UNUSEDPARAM

  input wire [BANKS*WIDTH-1:0] fft_xbar_in;
  input wire [FFT_ROT_W-1:0] fft_xbar_rot;
  input wire [BANK_SEL_W-1:0] fft_xbar_xor;
  output wire [BANKS*WIDTH-1:0] fft_xbar_out;

  localparam PORTS = BANKS;
  localparam LEVELS = BANK_SEL_W;

  wire [PORTS*WIDTH-1:0] fft_swap_in;
  wire [PORTS*WIDTH-1:0] fft_swap_out;
  wire [PORTS*WIDTH-1:0] fft_rot_in;
  wire [PORTS*WIDTH-1:0] fft_rot_out;
  wire [PORTS*WIDTH-1:0] fft_level_data[0:LEVELS];

  genvar level;
  genvar port;

  // Lane l sits in bank rotl(l, rot) ^ xor_mask. The XOR part is four levels
  // of pairwise swaps rather than a 16:1 select per port.
  assign fft_level_data[0] = fft_swap_in;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (port = 0; port < PORTS; port = port + 1) begin : g_port
        assign fft_level_data[level+1][port*WIDTH+:WIDTH] = fft_xbar_xor[level] ?
            fft_level_data[level][(port^(1<<level))*WIDTH+:WIDTH] :
            fft_level_data[level][port*WIDTH+:WIDTH];
      end
    end
  endgenerate
  assign fft_swap_out = fft_level_data[LEVELS];

  // rotation, lane l from position rotl(l, rot) or back
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_rot
      localparam ROT1 = TO_BANKS ? (((port >> 1) | (port << 3)) & 15) :
          (((port << 1) | (port >> 3)) & 15);
      localparam ROT2 = ((port << 2) | (port >> 2)) & 15;
      localparam ROT3 = TO_BANKS ? (((port << 1) | (port >> 3)) & 15) :
          (((port >> 1) | (port << 3)) & 15);
      reg [WIDTH-1:0] fft_picked;
      always @(*) begin
        case (fft_xbar_rot)
          2'd0: fft_picked = fft_rot_in[port*WIDTH+:WIDTH];
          2'd1: fft_picked = fft_rot_in[ROT1*WIDTH+:WIDTH];
          2'd2: fft_picked = fft_rot_in[ROT2*WIDTH+:WIDTH];
          default: fft_picked = fft_rot_in[ROT3*WIDTH+:WIDTH];
        endcase
      end
      assign fft_rot_out[port*WIDTH+:WIDTH] = fft_picked;
    end
  endgenerate

  // read side swaps first, write side rotates first
  generate
    if (TO_BANKS) begin : g_to_banks
      assign fft_rot_in   = fft_xbar_in;
      assign fft_swap_in  = fft_rot_out;
      assign fft_xbar_out = fft_swap_out;
    end else begin : g_to_lanes
      assign fft_swap_in  = fft_xbar_in;
      assign fft_rot_in   = fft_swap_out;
      assign fft_xbar_out = fft_rot_out;
    end
  endgenerate

endmodule
