// Crossbar between the FFT banks and the butterfly lanes

module sfu_fft_xbar #(
    parameter WIDTH = 48,
    parameter TO_BANKS = 0
) (
    input wire [16*WIDTH-1:0] xbar_in,
    input wire [1:0] xbar_rot,
    input wire [3:0] xbar_xor,
    output wire [16*WIDTH-1:0] xbar_out
);

  localparam PORTS = 16;
  localparam LEVELS = 4;

  wire [PORTS*WIDTH-1:0] swap_in;
  wire [PORTS*WIDTH-1:0] swap_out;
  wire [PORTS*WIDTH-1:0] rot_in;
  wire [PORTS*WIDTH-1:0] rot_out;
  wire [PORTS*WIDTH-1:0] level_data[0:LEVELS];

  genvar level;
  genvar port;

  // Lane l sits in bank rotl(l, rot) ^ xor_mask. The XOR part is four levels
  // of pairwise swaps rather than a 16:1 select per port.
  assign level_data[0] = swap_in;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (port = 0; port < PORTS; port = port + 1) begin : g_port
        assign level_data[level+1][port*WIDTH+:WIDTH] = xbar_xor[level] ?
            level_data[level][(port^(1<<level))*WIDTH+:WIDTH] :
            level_data[level][port*WIDTH+:WIDTH];
      end
    end
  endgenerate
  assign swap_out = level_data[LEVELS];

  // rotation, lane l from position rotl(l, rot) or back
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_rot
      localparam ROT1 = TO_BANKS ? (((port >> 1) | (port << 3)) & 15) :
          (((port << 1) | (port >> 3)) & 15);
      localparam ROT2 = ((port << 2) | (port >> 2)) & 15;
      localparam ROT3 = TO_BANKS ? (((port << 1) | (port >> 3)) & 15) :
          (((port >> 1) | (port << 3)) & 15);
      reg [WIDTH-1:0] picked;
      always @(*) begin
        case (xbar_rot)
          2'd0: picked = rot_in[port*WIDTH+:WIDTH];
          2'd1: picked = rot_in[ROT1*WIDTH+:WIDTH];
          2'd2: picked = rot_in[ROT2*WIDTH+:WIDTH];
          default: picked = rot_in[ROT3*WIDTH+:WIDTH];
        endcase
      end
      assign rot_out[port*WIDTH+:WIDTH] = picked;
    end
  endgenerate

  // read side swaps first, write side rotates first
  generate
    if (TO_BANKS) begin : g_to_banks
      assign rot_in   = xbar_in;
      assign swap_in  = rot_out;
      assign xbar_out = swap_out;
    end else begin : g_to_lanes
      assign swap_in  = xbar_in;
      assign rot_in   = swap_out;
      assign xbar_out = rot_out;
    end
  endgenerate

endmodule
