// Chip sums and the folded ternary correlator.
// We sum every four samples into one chip and keep the last N/4 chips in a
// shift line. The line moves once per chip, so we correlate the older half
// of the taps in the even cycle and the newer half in the odd cycle through
// one adder tree per component, then add the halves and form max + min/2.

module sfu_acq_corr #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    acq_corr_in_cycle,
    acq_corr_in_i0,
    acq_corr_in_q0,
    acq_corr_in_i1,
    acq_corr_in_q1,
    host_code,
    acq_corr_valid,
    acq_corr_phase,
    acq_corr_first,
    acq_corr_i,
    acq_corr_q,
    acq_corr_mag
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [ACQ_CYC_W-1:0] acq_corr_in_cycle;
  input wire [SAMPLE_W-1:0] acq_corr_in_i0;
  input wire [SAMPLE_W-1:0] acq_corr_in_q0;
  input wire [SAMPLE_W-1:0] acq_corr_in_i1;
  input wire [SAMPLE_W-1:0] acq_corr_in_q1;
  input wire [CODE_W-1:0] host_code;
  output reg acq_corr_valid;
  output reg [ACQ_PHASE_W-1:0] acq_corr_phase;
  output reg acq_corr_first;
  output reg signed [ACQ_CORR_W-1:0] acq_corr_i;
  output reg signed [ACQ_CORR_W-1:0] acq_corr_q;
  output reg [ACQ_MAG_W-1:0] acq_corr_mag;

  localparam FOLD_TAG_W = ACQ_PHASE_W + 1;

  // lane pair sums
  wire signed [ACQ_CHIP_W-1:0] acq_pair_i = {{2{acq_corr_in_i0[SAMPLE_W-1]}}, acq_corr_in_i0} + {{2{acq_corr_in_i1[SAMPLE_W-1]}}, acq_corr_in_i1};
  wire signed [ACQ_CHIP_W-1:0] acq_pair_q = {{2{acq_corr_in_q0[SAMPLE_W-1]}}, acq_corr_in_q0} + {{2{acq_corr_in_q1[SAMPLE_W-1]}}, acq_corr_in_q1};
  reg signed [ACQ_CHIP_W-1:0] acq_pair_i_s1;
  reg signed [ACQ_CHIP_W-1:0] acq_pair_q_s1;

  always @(posedge clk) begin
    acq_pair_i_s1 <= acq_pair_i;
    acq_pair_q_s1 <= acq_pair_q;
  end

  // chip line, newest chip at entry 0
  reg [2*ACQ_CHIP_W*CHIPS-1:0] acq_chip_line;
  reg [ACQ_PHASE_W-1:0] acq_line_phase;
  reg acq_line_fresh;
  wire acq_chip_done = acq_corr_in_cycle[0];
  wire signed [ACQ_CHIP_W-1:0] acq_chip_i = acq_pair_i_s1 + acq_pair_i;
  wire signed [ACQ_CHIP_W-1:0] acq_chip_q = acq_pair_q_s1 + acq_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_chip_line  <= {(2 * ACQ_CHIP_W * CHIPS) {1'b0}};
      acq_line_phase <= {ACQ_PHASE_W{1'b0}};
      acq_line_fresh <= 1'b0;
    end else begin
      acq_line_fresh <= acq_chip_done;
      if (acq_chip_done) begin
        acq_chip_line  <= {acq_chip_line[2*ACQ_CHIP_W*(CHIPS-1)-1:0], acq_chip_q, acq_chip_i};
        acq_line_phase <= acq_corr_in_cycle[LOG2N-2:1];
      end
    end
  end

  // ternary taps, older half first
  // A minus tap enters the tree as the complement of its chip, which is one
  // less than its negation. We add the count of minus taps back where the
  // halves join, so the half select only drives a mux and an XOR on its way
  // to the term registers instead of a negation.
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] acq_terms_i_s1;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] acq_terms_q_s1;
  reg acq_terms_valid_s1;
  reg [FOLD_TAG_W-1:0] acq_terms_tag_s1;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] acq_terms_i;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] acq_terms_q;
  reg signed [ACQ_TERM_W-1:0] acq_tap_i;
  reg signed [ACQ_TERM_W-1:0] acq_tap_q;
  reg [CHIP_CODE_W-1:0] acq_tap_code;
  reg [ACQ_TERM_W-1:0] acq_tap_invert;
  integer tap;
  integer entry;

  always @(*) begin
    acq_terms_i = {(ACQ_TERM_W * ACQ_FOLD_TAPS) {1'b0}};
    acq_terms_q = {(ACQ_TERM_W * ACQ_FOLD_TAPS) {1'b0}};
    for (tap = 0; tap < ACQ_FOLD_TAPS; tap = tap + 1) begin
      if (acq_line_fresh) begin
        entry = CHIPS - 1 - tap;
        acq_tap_code = host_code[2*tap+:2];
      end else begin
        entry = ACQ_FOLD_TAPS - 1 - tap;
        acq_tap_code = host_code[2*(tap+ACQ_FOLD_TAPS)+:2];
      end
      acq_tap_i = {
        acq_chip_line[2*ACQ_CHIP_W*entry+ACQ_CHIP_W-1],
        acq_chip_line[2*ACQ_CHIP_W*entry+:ACQ_CHIP_W]
      };
      acq_tap_q = {
        acq_chip_line[2*ACQ_CHIP_W*entry+2*ACQ_CHIP_W-1],
        acq_chip_line[2*ACQ_CHIP_W*entry+ACQ_CHIP_W+:ACQ_CHIP_W]
      };
      acq_tap_invert = {ACQ_TERM_W{acq_tap_code == CHIP_MINUS}};
      if ((acq_tap_code == CHIP_PLUS) || (acq_tap_code == CHIP_MINUS)) begin
        acq_terms_i[ACQ_TERM_W*tap+:ACQ_TERM_W] = acq_tap_i ^ acq_tap_invert;
        acq_terms_q[ACQ_TERM_W*tap+:ACQ_TERM_W] = acq_tap_q ^ acq_tap_invert;
      end
    end
  end

  always @(posedge clk) begin
    acq_terms_i_s1 <= acq_terms_i;
    acq_terms_q_s1 <= acq_terms_q;
  end

  // minus taps of the whole code, in groups of 16
  // The count trails host_code by two cycles, far less than the fill of the
  // line, and the code changes only between frames.
  localparam MINUS_W = LOG2N - 1;
  localparam GROUPS = CHIPS / 16;
  reg [5*GROUPS-1:0] acq_minus_groups_s1;
  reg [5*GROUPS-1:0] acq_minus_groups;
  reg [MINUS_W-1:0] acq_minus_count;
  reg [MINUS_W-1:0] acq_minus_sum;
  reg [MINUS_W-1:0] acq_group_count;
  integer group;
  integer chip;

  always @(*) begin
    acq_minus_groups = {(5 * GROUPS) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (chip = 16 * group; chip < 16 * group + 16; chip = chip + 1) begin
        acq_minus_groups[5*group+:5] = acq_minus_groups[5*group+:5] + {4'd0, host_code[2*chip+:2] == CHIP_MINUS};
      end
    end
    acq_minus_sum = {MINUS_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      acq_group_count = {MINUS_W{1'b0}};
      acq_group_count[4:0] = acq_minus_groups_s1[5*group+:5];
      acq_minus_sum = acq_minus_sum + acq_group_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_minus_groups_s1 <= {(5 * GROUPS) {1'b0}};
      acq_minus_count <= {MINUS_W{1'b0}};
    end else begin
      acq_minus_groups_s1 <= acq_minus_groups;
      acq_minus_count <= acq_minus_sum;
    end
  end

  // The line is valid for two cycles after each chip, so the fold needs no stall.
  reg acq_line_second;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_line_second <= 1'b0;
      acq_terms_valid_s1 <= 1'b0;
      acq_terms_tag_s1 <= {FOLD_TAG_W{1'b0}};
    end else begin
      acq_line_second <= acq_line_fresh;
      acq_terms_valid_s1 <= acq_line_fresh || acq_line_second;
      acq_terms_tag_s1 <= {acq_line_second, acq_line_phase};
    end
  end

  // adder trees
  wire acq_tree_valid;
  wire [FOLD_TAG_W-1:0] acq_tree_tag;
  // The Q tree runs in step with the I tree, so its own valid and tag are spare.
  // verilator lint_off UNUSEDSIGNAL
  wire [FOLD_TAG_W-1:0] acq_tree_tag_q;
  wire acq_tree_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ACQ_HALF_W-1:0] acq_half_i;
  wire signed [ACQ_HALF_W-1:0] acq_half_q;

  sfu_acq_tree #(
      .LEVELS(ACQ_TREE_LEVELS),
      .IN_W  (ACQ_TERM_W),
      .TAG_W (FOLD_TAG_W)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .acq_tree_in_valid(acq_terms_valid_s1),
      .acq_tree_in_tag(acq_terms_tag_s1),
      .acq_tree_in_terms(acq_terms_i_s1),
      .acq_tree_out_valid(acq_tree_valid),
      .acq_tree_out_tag(acq_tree_tag),
      .acq_tree_out_sum(acq_half_i)
  );

  sfu_acq_tree #(
      .LEVELS(ACQ_TREE_LEVELS),
      .IN_W  (ACQ_TERM_W),
      .TAG_W (FOLD_TAG_W)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .acq_tree_in_valid(acq_terms_valid_s1),
      .acq_tree_in_tag(acq_terms_tag_s1),
      .acq_tree_in_terms(acq_terms_q_s1),
      .acq_tree_out_valid(acq_tree_valid_q),
      .acq_tree_out_tag(acq_tree_tag_q),
      .acq_tree_out_sum(acq_half_q)
  );

  // join halves
  reg signed [ACQ_HALF_W-1:0] acq_older_i;
  reg signed [ACQ_HALF_W-1:0] acq_older_q;
  reg acq_joined_valid_s1;
  reg [ACQ_PHASE_W-1:0] acq_joined_phase_s1;
  reg signed [ACQ_CORR_W-1:0] acq_joined_i_s1;
  reg signed [ACQ_CORR_W-1:0] acq_joined_q_s1;
  wire acq_newer_half = acq_tree_tag[ACQ_PHASE_W];
  wire signed [ACQ_CORR_W-1:0] acq_minus_back = {{(ACQ_CORR_W - MINUS_W) {1'b0}}, acq_minus_count};

  always @(posedge clk) begin
    if (acq_tree_valid && !acq_newer_half) begin
      acq_older_i <= acq_half_i;
      acq_older_q <= acq_half_q;
    end
    acq_joined_i_s1 <= acq_older_i + acq_half_i + acq_minus_back;
    acq_joined_q_s1 <= acq_older_q + acq_half_q + acq_minus_back;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_joined_valid_s1 <= 1'b0;
      acq_joined_phase_s1 <= {ACQ_PHASE_W{1'b0}};
    end else begin
      acq_joined_valid_s1 <= acq_tree_valid && acq_newer_half;
      acq_joined_phase_s1 <= acq_tree_tag[ACQ_PHASE_W-1:0];
    end
  end

  // magnitude, max + min/2
  reg [ACQ_CORR_W-1:0] acq_abs_i_s2;
  reg [ACQ_CORR_W-1:0] acq_abs_q_s2;
  reg signed [ACQ_CORR_W-1:0] acq_value_i_s2;
  reg signed [ACQ_CORR_W-1:0] acq_value_q_s2;
  reg acq_valid_s2;
  reg [ACQ_PHASE_W-1:0] acq_phase_s2;

  always @(posedge clk) begin
    acq_abs_i_s2   <= acq_joined_i_s1[ACQ_CORR_W-1] ? -acq_joined_i_s1 : acq_joined_i_s1;
    acq_abs_q_s2   <= acq_joined_q_s1[ACQ_CORR_W-1] ? -acq_joined_q_s1 : acq_joined_q_s1;
    acq_value_i_s2 <= acq_joined_i_s1;
    acq_value_q_s2 <= acq_joined_q_s1;
  end

  // larger and smaller component
  reg [ACQ_CORR_W-1:0] acq_abs_max_s3;
  reg [ACQ_CORR_W-1:0] acq_abs_min_s3;
  reg signed [ACQ_CORR_W-1:0] acq_value_i_s3;
  reg signed [ACQ_CORR_W-1:0] acq_value_q_s3;
  reg acq_valid_s3;
  reg [ACQ_PHASE_W-1:0] acq_phase_s3;
  wire acq_i_larger = acq_abs_i_s2 > acq_abs_q_s2;

  always @(posedge clk) begin
    acq_abs_max_s3 <= acq_i_larger ? acq_abs_i_s2 : acq_abs_q_s2;
    acq_abs_min_s3 <= acq_i_larger ? acq_abs_q_s2 : acq_abs_i_s2;
    acq_value_i_s3 <= acq_value_i_s2;
    acq_value_q_s3 <= acq_value_q_s2;
  end

  always @(posedge clk) begin
    acq_corr_i   <= acq_value_i_s3;
    acq_corr_q   <= acq_value_q_s3;
    acq_corr_mag <= {1'b0, acq_abs_max_s3} + {1'b0, acq_abs_min_s3 >> 1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid_s2   <= 1'b0;
      acq_phase_s2   <= {ACQ_PHASE_W{1'b0}};
      acq_valid_s3   <= 1'b0;
      acq_phase_s3   <= {ACQ_PHASE_W{1'b0}};
      acq_corr_valid <= 1'b0;
      acq_corr_phase <= {ACQ_PHASE_W{1'b0}};
      acq_corr_first <= 1'b0;
    end else begin
      acq_valid_s2   <= acq_joined_valid_s1;
      acq_phase_s2   <= acq_joined_phase_s1;
      acq_valid_s3   <= acq_valid_s2;
      acq_phase_s3   <= acq_phase_s2;
      acq_corr_valid <= acq_valid_s3;
      acq_corr_phase <= acq_phase_s3;
      acq_corr_first <= acq_phase_s3 == {ACQ_PHASE_W{1'b0}};
    end
  end

endmodule
