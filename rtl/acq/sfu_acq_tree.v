// Pipelined adder tree of the folded correlator

module sfu_acq_tree #(
    parameter LEVELS = 7,
    parameter IN_W   = 13,
    parameter TAG_W  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire tree_in_valid,
    input wire [TAG_W-1:0] tree_in_tag,
    input wire [(IN_W<<LEVELS)-1:0] tree_in_terms,
    output wire tree_out_valid,
    output wire [TAG_W-1:0] tree_out_tag,
    output wire signed [IN_W+LEVELS-1:0] tree_out_sum
);

  localparam INPUTS = 1 << LEVELS;
  localparam STAGES = (LEVELS + 1) / 2;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam SUM_W = IN_W + level;
      localparam COUNT = INPUTS >> level;
      wire [(SUM_W-1)*2*COUNT-1:0] operands;
      wire [SUM_W*COUNT-1:0] sums;

      if (level == 1) begin : g_leaves
        assign operands = tree_in_terms;
      end else begin : g_inner
        assign operands = g_level[level-1].sums;
      end

      for (node = 0; node < COUNT; node = node + 1) begin : g_node
        wire signed [SUM_W-2:0] left = operands[(2*node)*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-2:0] right = operands[(2*node+1)*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-1:0] sum = {left[SUM_W-2], left} + {right[SUM_W-2], right};

        // two adder levels per stage
        if ((level % 2 == 0) || (level == LEVELS)) begin : g_reg
          reg signed [SUM_W-1:0] sum_q;
          always @(posedge clk) begin
            sum_q <= sum;
          end
          assign sums[node*SUM_W+:SUM_W] = sum_q;
        end else begin : g_comb
          assign sums[node*SUM_W+:SUM_W] = sum;
        end
      end
    end
  endgenerate

  assign tree_out_sum = g_level[LEVELS].sums;

  // valid and tag alongside
  reg [STAGES-1:0] valid_pipe;
  reg [TAG_W*STAGES-1:0] tag_pipe;
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {STAGES{1'b0}};
      tag_pipe   <= {(TAG_W * STAGES) {1'b0}};
    end else begin
      valid_pipe[0] <= tree_in_valid;
      tag_pipe[0+:TAG_W] <= tree_in_tag;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        valid_pipe[stage] <= valid_pipe[stage-1];
        tag_pipe[stage*TAG_W+:TAG_W] <= tag_pipe[(stage-1)*TAG_W+:TAG_W];
      end
    end
  end

  assign tree_out_valid = valid_pipe[STAGES-1];
  assign tree_out_tag   = tag_pipe[(STAGES-1)*TAG_W+:TAG_W];

endmodule
