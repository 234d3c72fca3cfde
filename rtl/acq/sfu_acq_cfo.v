// Carrier estimate and marker test on the tracked correlation.
// Every tracked symbol we form c(j) * conj(c(j-1)) from the top bits of the
// correlation, both taken at the chip phase picked in symbol j-1. Its real
// part is held against the marker fraction of |c(j-1)|^2, and the first K
// products are summed and turned into an angle by an iterative CORDIC, which
// gives the NCO step per sample.

module sfu_acq_cfo #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    cfo_restart,
    cfg_cfo_symbols,
    cfg_marker_frac,
    trk_valid,
    trk_i,
    trk_q,
    trk_held_i,
    trk_held_q,
    marker_hit,
    cfo_track,
    cfo_done,
    cfo_step,
    cfo_update,
    cfo_update_step
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire cfo_restart;
  input wire [3:0] cfg_cfo_symbols;
  input wire [FACTOR_W-1:0] cfg_marker_frac;
  input wire trk_valid;
  // Only the top bits of the correlation enter the products.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ACQ_CORR_W-1:0] trk_i;
  input wire [ACQ_CORR_W-1:0] trk_q;
  input wire [ACQ_CORR_W-1:0] trk_held_i;
  input wire [ACQ_CORR_W-1:0] trk_held_q;
  // verilator lint_on UNUSEDSIGNAL
  output reg marker_hit;
  input wire cfo_track;
  output reg cfo_done;
  output reg signed [NCO_W-1:0] cfo_step;
  output reg cfo_update;
  output reg signed [NCO_W-1:0] cfo_update_step;

  localparam PROD_SHIFT = ACQ_CORR_W - ACQ_PROD_IN_W;
  localparam MUL_W = 2 * ACQ_PROD_IN_W;
  localparam ITER_W = 5;

  // arctan(2^-i) in turns scaled by 2^20
  function [ACQ_ANGLE_W-1:0] cordic_atan;
    input [ITER_W-1:0] step;
    begin
      case (step)
        5'd0: cordic_atan = 20'd131072;
        5'd1: cordic_atan = 20'd77376;
        5'd2: cordic_atan = 20'd40884;
        5'd3: cordic_atan = 20'd20753;
        5'd4: cordic_atan = 20'd10417;
        5'd5: cordic_atan = 20'd5213;
        5'd6: cordic_atan = 20'd2607;
        5'd7: cordic_atan = 20'd1304;
        5'd8: cordic_atan = 20'd652;
        5'd9: cordic_atan = 20'd326;
        5'd10: cordic_atan = 20'd163;
        5'd11: cordic_atan = 20'd81;
        5'd12: cordic_atan = 20'd41;
        5'd13: cordic_atan = 20'd20;
        5'd14: cordic_atan = 20'd10;
        5'd15: cordic_atan = 20'd5;
        5'd16: cordic_atan = 20'd3;
        5'd17: cordic_atan = 20'd1;
        5'd18: cordic_atan = 20'd1;
        default: cordic_atan = 20'd0;
      endcase
    end
  endfunction

  // current symbol at the held phase, previous and current picks
  reg signed [ACQ_PROD_IN_W-1:0] cur_i;
  reg signed [ACQ_PROD_IN_W-1:0] cur_q;
  reg signed [ACQ_PROD_IN_W-1:0] prev_i;
  reg signed [ACQ_PROD_IN_W-1:0] prev_q;
  reg signed [ACQ_PROD_IN_W-1:0] pick_i;
  reg signed [ACQ_PROD_IN_W-1:0] pick_q;
  reg have_prev;
  reg [9:0] prod_pipe;
  reg [6:0] pair_pipe;

  // With two paths of similar strength in neighbouring chip phases, the
  // picks of two symbols can differ in carrier phase by up to half a turn. So
  // the current symbol enters the product at the phase of the previous pick,
  // and its own pick waits to be the previous operand one symbol later.
  always @(posedge clk) begin
    if (trk_valid) begin
      cur_i  <= trk_held_i[ACQ_CORR_W-1:PROD_SHIFT];
      cur_q  <= trk_held_q[ACQ_CORR_W-1:PROD_SHIFT];
      prev_i <= pick_i;
      prev_q <= pick_q;
      pick_i <= trk_i[ACQ_CORR_W-1:PROD_SHIFT];
      pick_q <= trk_q[ACQ_CORR_W-1:PROD_SHIFT];
    end
  end

  // products
  wire signed [MUL_W-1:0] ii_product;
  wire signed [MUL_W-1:0] qq_product;
  wire signed [MUL_W-1:0] qi_product;
  wire signed [MUL_W-1:0] iq_product;
  wire signed [MUL_W-1:0] ipow_product;
  wire signed [MUL_W-1:0] qpow_product;

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_ii (
      .clk(clk),
      .mul_a(cur_i),
      .mul_b(prev_i),
      .mul_product(ii_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qq (
      .clk(clk),
      .mul_a(cur_q),
      .mul_b(prev_q),
      .mul_product(qq_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qi (
      .clk(clk),
      .mul_a(cur_q),
      .mul_b(prev_i),
      .mul_product(qi_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_iq (
      .clk(clk),
      .mul_a(cur_i),
      .mul_b(prev_q),
      .mul_product(iq_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_ipow (
      .clk(clk),
      .mul_a(pick_i),
      .mul_b(pick_i),
      .mul_product(ipow_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qpow (
      .clk(clk),
      .mul_a(pick_q),
      .mul_b(pick_q),
      .mul_product(qpow_product)
  );

  // sums of products
  reg signed [ACQ_PROD_W-1:0] dot_re_s4;
  reg signed [ACQ_PROD_W-1:0] dot_im_s4;
  // verilator lint_off UNUSEDSIGNAL
  reg [ACQ_PROD_W-1:0] power_s4;
  // verilator lint_on UNUSEDSIGNAL

  wire [ACQ_PROD_W-1:0] dot_re;
  wire [ACQ_PROD_W-1:0] dot_im;
  wire [ACQ_PROD_W-1:0] power;

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_re (
      .add_a({ii_product[MUL_W-1], ii_product}),
      .add_b({qq_product[MUL_W-1], qq_product}),
      .add_carry(1'b0),
      .add_sum(dot_re)
  );

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_im (
      .add_a({qi_product[MUL_W-1], qi_product}),
      .add_b(~{iq_product[MUL_W-1], iq_product}),
      .add_carry(1'b1),
      .add_sum(dot_im)
  );

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_power (
      .add_a({ipow_product[MUL_W-1], ipow_product}),
      .add_b({qpow_product[MUL_W-1], qpow_product}),
      .add_carry(1'b0),
      .add_sum(power)
  );

  always @(posedge clk) begin
    dot_re_s4 <= dot_re;
    dot_im_s4 <= dot_im;
    power_s4  <= power;
  end

  // marker threshold from the previous power
  wire [ACQ_PROD_W-ACQ_POWER_SHIFT-1:0] power_scaled = power_s4[ACQ_PROD_W-1:ACQ_POWER_SHIFT];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_PROD_W-ACQ_POWER_SHIFT+FACTOR_W+1:0] marker_product;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [ACQ_PROD_W:0] marker_limit;
  wire [ACQ_PROD_W:0] marker_sum;

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W + 1)
  ) u_add_marker (
      .add_a({dot_re_s4[ACQ_PROD_W-1], dot_re_s4}),
      .add_b(marker_limit),
      .add_carry(1'b0),
      .add_sum(marker_sum)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_W - ACQ_POWER_SHIFT + 1),
      .B_W(FACTOR_W + 1)
  ) u_mul_marker (
      .clk(clk),
      .mul_a({1'b0, power_scaled}),
      .mul_b({1'b0, cfg_marker_frac}),
      .mul_product(marker_product)
  );

  always @(posedge clk) begin
    if (prod_pipe[9]) begin
      marker_limit <= marker_product[ACQ_PROD_W:0];
    end
  end

  // marker decision and the terms of the carrier sums
  reg marker_below_s5;
  reg dot_left_s5;
  reg signed [ACQ_PROD_W-1:0] dot_re_s5;
  reg signed [ACQ_PROD_W-1:0] dot_im_s5;
  reg signed [ACQ_PROD_W-1:0] term_re_s5;
  reg signed [ACQ_PROD_W-1:0] term_im_s5;

  always @(posedge clk) begin
    marker_below_s5 <= marker_sum[ACQ_PROD_W];
    dot_left_s5 <= dot_re_s4[ACQ_PROD_W-1];
    dot_re_s5 <= dot_re_s4;
    dot_im_s5 <= dot_im_s4;
    term_re_s5 <= dot_re_s4 >>> ACQ_CFO_SHIFT;
    term_im_s5 <= dot_im_s4 >>> ACQ_CFO_SHIFT;
  end

  // carrier sums
  // Each sum is added in two halves over two cycles, the carry registered in
  // between, because a 31-bit add with its load and hold select does not fit
  // one cycle. Sums change at most once per symbol.
  localparam SUM_LOW_W = ACQ_PROD_W / 2;
  localparam SUM_HIGH_W = ACQ_PROD_W - SUM_LOW_W;

  reg [3:0] cfo_needed;
  reg [3:0] cfo_count;
  reg [SUM_LOW_W-1:0] sum_re_low;
  reg [SUM_LOW_W-1:0] sum_im_low;
  reg [SUM_HIGH_W-1:0] sum_re_high;
  reg [SUM_HIGH_W-1:0] sum_im_high;
  reg [SUM_HIGH_W-1:0] term_re_high;
  reg [SUM_HIGH_W-1:0] term_im_high;
  reg carry_re;
  reg carry_im;
  reg high_pending;
  reg cordic_request;
  reg [1:0] request_delay;
  reg cordic_busy;
  reg cordic_half;
  reg cordic_last;
  reg cordic_start;
  reg loop_run;
  reg [ITER_W-1:0] cordic_iter;
  reg signed [ACQ_CORDIC_W-1:0] cordic_x;
  reg signed [ACQ_CORDIC_W-1:0] cordic_y;
  reg signed [ACQ_ANGLE_W-1:0] cordic_z;

  wire pair_ready = prod_pipe[6] && pair_pipe[6];
  wire [SUM_LOW_W:0] sum_re_low_next = {1'b0, sum_re_low} + {1'b0, term_re_s5[SUM_LOW_W-1:0]};
  wire [SUM_LOW_W:0] sum_im_low_next = {1'b0, sum_im_low} + {1'b0, term_im_s5[SUM_LOW_W-1:0]};
  wire signed [ACQ_PROD_W-1:0] sum_re = {sum_re_high, sum_re_low};
  wire signed [ACQ_PROD_W-1:0] sum_im = {sum_im_high, sum_im_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_prev <= 1'b0;
      prod_pipe <= 10'd0;
      pair_pipe <= 7'd0;
      marker_hit <= 1'b0;
      cfo_needed <= ACQ_CFO_DEFAULT;
      cfo_count <= 4'd0;
      sum_re_low <= {SUM_LOW_W{1'b0}};
      sum_im_low <= {SUM_LOW_W{1'b0}};
      sum_re_high <= {SUM_HIGH_W{1'b0}};
      sum_im_high <= {SUM_HIGH_W{1'b0}};
      term_re_high <= {SUM_HIGH_W{1'b0}};
      term_im_high <= {SUM_HIGH_W{1'b0}};
      carry_re <= 1'b0;
      carry_im <= 1'b0;
      high_pending <= 1'b0;
      cordic_request <= 1'b0;
      request_delay <= 2'b00;
      cordic_start <= 1'b0;
      loop_run <= 1'b0;
    end else begin
      prod_pipe <= {prod_pipe[8:0], trk_valid && !cfo_restart};
      pair_pipe <= {pair_pipe[5:0], trk_valid && have_prev && !cfo_restart};
      marker_hit <= 1'b0;
      cordic_request <= 1'b0;
      request_delay <= {request_delay[0], cordic_request} & {2{!cfo_restart}};
      cordic_start <= request_delay[1] && !cfo_restart;
      high_pending <= 1'b0;
      if (cfo_restart) begin
        have_prev <= 1'b0;
        prod_pipe <= 10'd0;
        pair_pipe <= 7'd0;
        cfo_needed <= (cfg_cfo_symbols == 4'd0) ? ACQ_CFO_DEFAULT : cfg_cfo_symbols;
        cfo_count <= 4'd0;
        sum_re_low <= {SUM_LOW_W{1'b0}};
        sum_im_low <= {SUM_LOW_W{1'b0}};
        sum_re_high <= {SUM_HIGH_W{1'b0}};
        sum_im_high <= {SUM_HIGH_W{1'b0}};
      end else begin
        if (trk_valid) begin
          have_prev <= 1'b1;
        end
        if (high_pending) begin
          sum_re_high <= sum_re_high + term_re_high + {{(SUM_HIGH_W - 1) {1'b0}}, carry_re};
          sum_im_high <= sum_im_high + term_im_high + {{(SUM_HIGH_W - 1) {1'b0}}, carry_im};
        end
        if (pair_ready) begin
          marker_hit <= marker_below_s5;
          if (cfo_count != cfo_needed) begin
            {carry_re, sum_re_low} <= sum_re_low_next;
            {carry_im, sum_im_low} <= sum_im_low_next;
            term_re_high <= term_re_s5[ACQ_PROD_W-1:SUM_LOW_W];
            term_im_high <= term_im_s5[ACQ_PROD_W-1:SUM_LOW_W];
            high_pending <= 1'b1;
            cfo_count <= cfo_count + 4'd1;
            cordic_request <= (cfo_count + 4'd1 == cfo_needed);
            loop_run <= 1'b0;
          end else if (cfo_track && !marker_below_s5 && !dot_left_s5) begin
            // one symbol's rotation for the tracking loop
            sum_re_low <= dot_re_s5[SUM_LOW_W-1:0];
            sum_im_low <= dot_im_s5[SUM_LOW_W-1:0];
            sum_re_high <= dot_re_s5[ACQ_PROD_W-1:SUM_LOW_W];
            sum_im_high <= dot_im_s5[ACQ_PROD_W-1:SUM_LOW_W];
            cordic_request <= 1'b1;
            loop_run <= 1'b1;
          end
        end
      end
    end
  end

  // Vectoring CORDIC, one micro-rotation every two cycles. The first cycle
  // registers the shifted operands with the direction already applied, so
  // the second is a plain add. A vector in the left half-plane is first
  // turned by half a turn so the iterations converge.
  localparam HALF_W = ACQ_CORDIC_W / 2;

  wire signed [ACQ_CORDIC_W-1:0] start_x = {sum_re[ACQ_PROD_W-1], sum_re};
  wire signed [ACQ_CORDIC_W-1:0] start_y = {sum_im[ACQ_PROD_W-1], sum_im};
  wire signed [NCO_W-1:0] angle_ext = {cordic_z, {(NCO_W - ACQ_ANGLE_W) {1'b0}}};
  wire rotate_down_now = cordic_y > 0;
  wire signed [ACQ_CORDIC_W-1:0] shifted_x = cordic_x >>> cordic_iter;
  wire signed [ACQ_CORDIC_W-1:0] shifted_y = cordic_y >>> cordic_iter;
  reg [ACQ_CORDIC_W-1:0] step_x;
  reg [ACQ_CORDIC_W-1:0] step_y;
  reg carry_x;
  reg carry_y;
  reg signed [ACQ_ANGLE_W-1:0] atan_step;
  reg rotate_down;

  // x + y/2^i and y - x/2^i when turning down, the opposite signs otherwise
  always @(posedge clk) begin
    step_x <= rotate_down_now ? shifted_y : ~shifted_y;
    step_y <= rotate_down_now ? ~shifted_x : shifted_x;
    carry_x <= !rotate_down_now;
    carry_y <= rotate_down_now;
    atan_step <= cordic_atan(cordic_iter);
    rotate_down <= rotate_down_now;
  end

  wire [ACQ_CORDIC_W-1:0] next_x;
  wire [ACQ_CORDIC_W-1:0] next_y;

  sfu_acq_add #(
      .WIDTH(ACQ_CORDIC_W)
  ) u_add_x (
      .add_a(cordic_x),
      .add_b(step_x),
      .add_carry(carry_x),
      .add_sum(next_x)
  );

  sfu_acq_add #(
      .WIDTH(ACQ_CORDIC_W)
  ) u_add_y (
      .add_a(cordic_y),
      .add_b(step_y),
      .add_carry(carry_y),
      .add_sum(next_y)
  );

  // half-turn of the start vector
  // The negation runs in two halves over two cycles on the settled sums, and
  // the CORDIC starts two cycles later to match.
  reg [HALF_W:0] negated_x_low;
  reg [HALF_W:0] negated_y_low;
  reg [ACQ_CORDIC_W-HALF_W-1:0] negated_x_high;
  reg [ACQ_CORDIC_W-HALF_W-1:0] negated_y_high;
  reg start_left;

  always @(posedge clk) begin
    negated_x_low <= {1'b0, ~start_x[HALF_W-1:0]} + 1'b1;
    negated_y_low <= {1'b0, ~start_y[HALF_W-1:0]} + 1'b1;
    negated_x_high <= ~start_x[ACQ_CORDIC_W-1:HALF_W] + {{(ACQ_CORDIC_W - HALF_W - 1) {1'b0}}, negated_x_low[HALF_W]};
    negated_y_high <= ~start_y[ACQ_CORDIC_W-1:HALF_W] + {{(ACQ_CORDIC_W - HALF_W - 1) {1'b0}}, negated_y_low[HALF_W]};
    start_left <= start_x[ACQ_CORDIC_W-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_busy <= 1'b0;
      cordic_half <= 1'b0;
      cordic_iter <= {ITER_W{1'b0}};
      cordic_x <= {ACQ_CORDIC_W{1'b0}};
      cordic_y <= {ACQ_CORDIC_W{1'b0}};
      cordic_z <= {ACQ_ANGLE_W{1'b0}};
      cordic_last <= 1'b0;
      cfo_done <= 1'b0;
      cfo_step <= {NCO_W{1'b0}};
      cfo_update <= 1'b0;
      cfo_update_step <= {NCO_W{1'b0}};
    end else begin
      cfo_done <= 1'b0;
      cfo_update <= 1'b0;
      cordic_last <= 1'b0;
      if (cfo_restart) begin
        cordic_busy <= 1'b0;
      end else if (cordic_start) begin
        cordic_busy <= 1'b1;
        cordic_half <= 1'b0;
        cordic_iter <= {ITER_W{1'b0}};
        if (start_left) begin
          cordic_x <= {negated_x_high, negated_x_low[HALF_W-1:0]};
          cordic_y <= {negated_y_high, negated_y_low[HALF_W-1:0]};
          cordic_z <= {1'b1, {(ACQ_ANGLE_W - 1) {1'b0}}};
        end else begin
          cordic_x <= start_x;
          cordic_y <= start_y;
          cordic_z <= {ACQ_ANGLE_W{1'b0}};
        end
      end else if (cordic_busy) begin
        cordic_half <= !cordic_half;
        if (cordic_half) begin
          cordic_x <= next_x;
          cordic_y <= next_y;
          if (rotate_down) begin
            cordic_z <= cordic_z + atan_step;
          end else begin
            cordic_z <= cordic_z - atan_step;
          end
          cordic_iter <= cordic_iter + 1'b1;
          if (cordic_iter == ACQ_CORDIC_STEPS - 1) begin
            cordic_busy <= 1'b0;
            cordic_last <= 1'b1;
          end
        end
      end
      if (cordic_last && !cfo_restart) begin
        if (loop_run) begin
          cfo_update_step <= angle_ext >>> (LOG2N + ACQ_LOOP_SHIFT);
          cfo_update <= 1'b1;
        end else begin
          cfo_step <= angle_ext >>> LOG2N;
          cfo_done <= 1'b1;
        end
      end
    end
  end

endmodule
