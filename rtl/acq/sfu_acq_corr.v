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
    corr_in_cycle,
    corr_in_i0,
    corr_in_q0,
    corr_in_i1,
    corr_in_q1,
    host_code,
    corr_valid,
    corr_phase,
    corr_i,
    corr_q,
    corr_mag
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [ACQ_CYC_W-1:0] corr_in_cycle;
  input wire [SAMPLE_W-1:0] corr_in_i0;
  input wire [SAMPLE_W-1:0] corr_in_q0;
  input wire [SAMPLE_W-1:0] corr_in_i1;
  input wire [SAMPLE_W-1:0] corr_in_q1;
  input wire [CODE_W-1:0] host_code;
  output reg corr_valid;
  output reg [ACQ_PHASE_W-1:0] corr_phase;
  output reg signed [ACQ_CORR_W-1:0] corr_i;
  output reg signed [ACQ_CORR_W-1:0] corr_q;
  output reg [ACQ_MAG_W-1:0] corr_mag;

  localparam FOLD_TAG_W = ACQ_PHASE_W + 1;

  // lane pair sums
  wire signed [ACQ_CHIP_W-1:0] pair_i = {{2{corr_in_i0[SAMPLE_W-1]}}, corr_in_i0} + {{2{corr_in_i1[SAMPLE_W-1]}}, corr_in_i1};
  wire signed [ACQ_CHIP_W-1:0] pair_q = {{2{corr_in_q0[SAMPLE_W-1]}}, corr_in_q0} + {{2{corr_in_q1[SAMPLE_W-1]}}, corr_in_q1};
  reg signed [ACQ_CHIP_W-1:0] pair_i_s1;
  reg signed [ACQ_CHIP_W-1:0] pair_q_s1;

  always @(posedge clk) begin
    pair_i_s1 <= pair_i;
    pair_q_s1 <= pair_q;
  end

  // chip line, newest chip at entry 0
  reg [2*ACQ_CHIP_W*CHIPS-1:0] chip_line;
  reg [ACQ_PHASE_W-1:0] line_phase;
  reg line_fresh;
  wire chip_done = corr_in_cycle[0];
  wire signed [ACQ_CHIP_W-1:0] chip_i = pair_i_s1 + pair_i;
  wire signed [ACQ_CHIP_W-1:0] chip_q = pair_q_s1 + pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_line  <= {(2 * ACQ_CHIP_W * CHIPS) {1'b0}};
      line_phase <= {ACQ_PHASE_W{1'b0}};
      line_fresh <= 1'b0;
    end else begin
      line_fresh <= chip_done;
      if (chip_done) begin
        chip_line  <= {chip_line[2*ACQ_CHIP_W*(CHIPS-1)-1:0], chip_q, chip_i};
        line_phase <= corr_in_cycle[LOG2N-2:1];
      end
    end
  end

  // ternary taps, older half first
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] terms_i_s1;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] terms_q_s1;
  reg terms_valid_s1;
  reg [FOLD_TAG_W-1:0] terms_tag_s1;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] terms_i;
  reg [ACQ_TERM_W*ACQ_FOLD_TAPS-1:0] terms_q;
  reg signed [ACQ_TERM_W-1:0] tap_i;
  reg signed [ACQ_TERM_W-1:0] tap_q;
  reg [CHIP_CODE_W-1:0] tap_code;
  integer tap;
  integer entry;

  always @(*) begin
    terms_i = {(ACQ_TERM_W * ACQ_FOLD_TAPS) {1'b0}};
    terms_q = {(ACQ_TERM_W * ACQ_FOLD_TAPS) {1'b0}};
    for (tap = 0; tap < ACQ_FOLD_TAPS; tap = tap + 1) begin
      if (line_fresh) begin
        entry = CHIPS - 1 - tap;
        tap_code = host_code[2*tap+:2];
      end else begin
        entry = ACQ_FOLD_TAPS - 1 - tap;
        tap_code = host_code[2*(tap+ACQ_FOLD_TAPS)+:2];
      end
      tap_i = {
        chip_line[2*ACQ_CHIP_W*entry+ACQ_CHIP_W-1], chip_line[2*ACQ_CHIP_W*entry+:ACQ_CHIP_W]
      };
      tap_q = {
        chip_line[2*ACQ_CHIP_W*entry+2*ACQ_CHIP_W-1],
        chip_line[2*ACQ_CHIP_W*entry+ACQ_CHIP_W+:ACQ_CHIP_W]
      };
      if (tap_code == CHIP_PLUS) begin
        terms_i[ACQ_TERM_W*tap+:ACQ_TERM_W] = tap_i;
        terms_q[ACQ_TERM_W*tap+:ACQ_TERM_W] = tap_q;
      end else if (tap_code == CHIP_MINUS) begin
        terms_i[ACQ_TERM_W*tap+:ACQ_TERM_W] = -tap_i;
        terms_q[ACQ_TERM_W*tap+:ACQ_TERM_W] = -tap_q;
      end
    end
  end

  always @(posedge clk) begin
    terms_i_s1 <= terms_i;
    terms_q_s1 <= terms_q;
  end

  // The line is valid for two cycles after each chip, so the fold needs no stall.
  reg line_second;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_second <= 1'b0;
      terms_valid_s1 <= 1'b0;
      terms_tag_s1 <= {FOLD_TAG_W{1'b0}};
    end else begin
      line_second <= line_fresh;
      terms_valid_s1 <= line_fresh || line_second;
      terms_tag_s1 <= {line_second, line_phase};
    end
  end

  // adder trees
  wire tree_valid;
  wire [FOLD_TAG_W-1:0] tree_tag;
  // The Q tree runs in step with the I tree, so its own valid and tag are spare.
  // verilator lint_off UNUSEDSIGNAL
  wire [FOLD_TAG_W-1:0] tree_tag_q;
  wire tree_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ACQ_HALF_W-1:0] half_i;
  wire signed [ACQ_HALF_W-1:0] half_q;

  sfu_acq_tree #(
      .LEVELS(ACQ_TREE_LEVELS),
      .IN_W  (ACQ_TERM_W),
      .TAG_W (FOLD_TAG_W)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .tree_in_valid(terms_valid_s1),
      .tree_in_tag(terms_tag_s1),
      .tree_in_terms(terms_i_s1),
      .tree_out_valid(tree_valid),
      .tree_out_tag(tree_tag),
      .tree_out_sum(half_i)
  );

  sfu_acq_tree #(
      .LEVELS(ACQ_TREE_LEVELS),
      .IN_W  (ACQ_TERM_W),
      .TAG_W (FOLD_TAG_W)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .tree_in_valid(terms_valid_s1),
      .tree_in_tag(terms_tag_s1),
      .tree_in_terms(terms_q_s1),
      .tree_out_valid(tree_valid_q),
      .tree_out_tag(tree_tag_q),
      .tree_out_sum(half_q)
  );

  // join halves
  reg signed [ACQ_HALF_W-1:0] older_i;
  reg signed [ACQ_HALF_W-1:0] older_q;
  reg joined_valid_s1;
  reg [ACQ_PHASE_W-1:0] joined_phase_s1;
  reg signed [ACQ_CORR_W-1:0] joined_i_s1;
  reg signed [ACQ_CORR_W-1:0] joined_q_s1;
  wire newer_half = tree_tag[ACQ_PHASE_W];

  always @(posedge clk) begin
    if (tree_valid && !newer_half) begin
      older_i <= half_i;
      older_q <= half_q;
    end
    joined_i_s1 <= older_i + half_i;
    joined_q_s1 <= older_q + half_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_valid_s1 <= 1'b0;
      joined_phase_s1 <= {ACQ_PHASE_W{1'b0}};
    end else begin
      joined_valid_s1 <= tree_valid && newer_half;
      joined_phase_s1 <= tree_tag[ACQ_PHASE_W-1:0];
    end
  end

  // magnitude, max + min/2
  reg [ACQ_CORR_W-1:0] abs_i_s2;
  reg [ACQ_CORR_W-1:0] abs_q_s2;
  reg signed [ACQ_CORR_W-1:0] value_i_s2;
  reg signed [ACQ_CORR_W-1:0] value_q_s2;
  reg valid_s2;
  reg [ACQ_PHASE_W-1:0] phase_s2;

  always @(posedge clk) begin
    abs_i_s2   <= joined_i_s1[ACQ_CORR_W-1] ? -joined_i_s1 : joined_i_s1;
    abs_q_s2   <= joined_q_s1[ACQ_CORR_W-1] ? -joined_q_s1 : joined_q_s1;
    value_i_s2 <= joined_i_s1;
    value_q_s2 <= joined_q_s1;
  end

  // larger and smaller component
  reg [ACQ_CORR_W-1:0] abs_max_s3;
  reg [ACQ_CORR_W-1:0] abs_min_s3;
  reg signed [ACQ_CORR_W-1:0] value_i_s3;
  reg signed [ACQ_CORR_W-1:0] value_q_s3;
  reg valid_s3;
  reg [ACQ_PHASE_W-1:0] phase_s3;
  wire i_larger = abs_i_s2 > abs_q_s2;

  always @(posedge clk) begin
    abs_max_s3 <= i_larger ? abs_i_s2 : abs_q_s2;
    abs_min_s3 <= i_larger ? abs_q_s2 : abs_i_s2;
    value_i_s3 <= value_i_s2;
    value_q_s3 <= value_q_s2;
  end

  always @(posedge clk) begin
    corr_i   <= value_i_s3;
    corr_q   <= value_q_s3;
    corr_mag <= {1'b0, abs_max_s3} + {1'b0, abs_min_s3 >> 1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      phase_s2   <= {ACQ_PHASE_W{1'b0}};
      valid_s3   <= 1'b0;
      phase_s3   <= {ACQ_PHASE_W{1'b0}};
      corr_valid <= 1'b0;
      corr_phase <= {ACQ_PHASE_W{1'b0}};
    end else begin
      valid_s2   <= joined_valid_s1;
      phase_s2   <= joined_phase_s1;
      valid_s3   <= valid_s2;
      phase_s3   <= phase_s2;
      corr_valid <= valid_s3;
      corr_phase <= phase_s3;
    end
  end

endmodule
