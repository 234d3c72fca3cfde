// Pipelined adder tree of the folded correlator

module sfu_acq_tree #(
    parameter LEVELS = 7,
    parameter IN_W   = 13,
    parameter TAG_W  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire acq_tree_in_valid,
    input wire [TAG_W-1:0] acq_tree_in_tag,
    input wire [(IN_W<<LEVELS)-1:0] acq_tree_in_terms,
    output wire acq_tree_out_valid,
    output wire [TAG_W-1:0] acq_tree_out_tag,
    output wire signed [IN_W+LEVELS-1:0] acq_tree_out_sum
);

  localparam INPUTS = 1 << LEVELS;
  localparam STAGES = (LEVELS + 1) / 2;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam SUM_W = IN_W + level;
      localparam COUNT = INPUTS >> level;
      wire [(SUM_W-1)*2*COUNT-1:0] acq_operands;
      wire [SUM_W*COUNT-1:0] acq_sums;

      if (level == 1) begin : g_leaves
        assign acq_operands = acq_tree_in_terms;
      end else begin : g_inner
        assign acq_operands = g_level[level-1].acq_sums;
      end

      for (node = 0; node < COUNT; node = node + 1) begin : g_node
        wire signed [SUM_W-2:0] acq_left = acq_operands[(2*node)*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-2:0] acq_right = acq_operands[(2*node+1)*(SUM_W-1)+:SUM_W-1];
        wire signed [SUM_W-1:0] acq_sum = {acq_left[SUM_W-2], acq_left} + {acq_right[SUM_W-2], acq_right};

        // two adder levels per stage
        if ((level % 2 == 0) || (level == LEVELS)) begin : g_reg
          reg signed [SUM_W-1:0] acq_sum_reg;
          always @(posedge clk) begin
            acq_sum_reg <= acq_sum;
          end
          assign acq_sums[node*SUM_W+:SUM_W] = acq_sum_reg;
        end else begin : g_comb
          assign acq_sums[node*SUM_W+:SUM_W] = acq_sum;
        end
      end
    end
  endgenerate

  assign acq_tree_out_sum = g_level[LEVELS].acq_sums;

  // valid and tag alongside
  reg [STAGES-1:0] acq_valid_pipe;
  reg [TAG_W*STAGES-1:0] acq_tag_pipe;
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid_pipe <= {STAGES{1'b0}};
      acq_tag_pipe   <= {(TAG_W * STAGES) {1'b0}};
    end else begin
      acq_valid_pipe[0] <= acq_tree_in_valid;
      acq_tag_pipe[0+:TAG_W] <= acq_tree_in_tag;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        acq_valid_pipe[stage] <= acq_valid_pipe[stage-1];
        acq_tag_pipe[stage*TAG_W+:TAG_W] <= acq_tag_pipe[(stage-1)*TAG_W+:TAG_W];
      end
    end
  end

  assign acq_tree_out_valid = acq_valid_pipe[STAGES-1];
  assign acq_tree_out_tag   = acq_tag_pipe[(STAGES-1)*TAG_W+:TAG_W];

endmodule
