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
    acq_cfo_restart,
    cfg_cfo_symbols,
    cfg_marker_frac,
    acq_trk_valid,
    acq_trk_i,
    acq_trk_q,
    acq_trk_held_i,
    acq_trk_held_q,
    acq_marker_hit,
    acq_cfo_track,
    acq_cfo_done,
    acq_cfo_step,
    acq_cfo_update,
    acq_cfo_update_step,
    acq_cfo_dot_valid,
    acq_cfo_dot_re,
    acq_cfo_dot_im,
    acq_cfo_marker_limit
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire acq_cfo_restart;
  input wire [ACQ_SYM_CFG_W-1:0] cfg_cfo_symbols;
  input wire [FACTOR_W-1:0] cfg_marker_frac;
  input wire acq_trk_valid;
  // Only the top bits of the correlation enter the products.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ACQ_CORR_W-1:0] acq_trk_i;
  input wire [ACQ_CORR_W-1:0] acq_trk_q;
  input wire [ACQ_CORR_W-1:0] acq_trk_held_i;
  input wire [ACQ_CORR_W-1:0] acq_trk_held_q;
  // verilator lint_on UNUSEDSIGNAL
  output reg acq_marker_hit;
  input wire acq_cfo_track;
  output reg acq_cfo_done;
  output reg signed [NCO_W-1:0] acq_cfo_step;
  output reg acq_cfo_update;
  output reg signed [NCO_W-1:0] acq_cfo_update_step;
  output wire acq_cfo_dot_valid;
  output wire [ACQ_PROD_W-1:0] acq_cfo_dot_re;
  output wire [ACQ_PROD_W-1:0] acq_cfo_dot_im;
  output wire [ACQ_PROD_W:0] acq_cfo_marker_limit;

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
  reg signed [ACQ_PROD_IN_W-1:0] acq_cur_i_s1;
  reg signed [ACQ_PROD_IN_W-1:0] acq_cur_q_s1;
  reg signed [ACQ_PROD_IN_W-1:0] acq_prev_i_s1;
  reg signed [ACQ_PROD_IN_W-1:0] acq_prev_q_s1;
  reg signed [ACQ_PROD_IN_W-1:0] acq_pick_i_s1;
  reg signed [ACQ_PROD_IN_W-1:0] acq_pick_q_s1;
  reg acq_have_prev;
  reg [9:0] acq_prod_pipe;
  reg [6:0] acq_pair_pipe;

  // With two paths of similar strength in neighbouring chip phases, the
  // picks of two symbols can differ in carrier phase by up to half a turn. So
  // the current symbol enters the product at the phase of the previous pick,
  // and its own pick waits to be the previous operand one symbol later.
  always @(posedge clk) begin
    if (acq_trk_valid) begin
      acq_cur_i_s1  <= acq_trk_held_i[ACQ_CORR_W-1:PROD_SHIFT];
      acq_cur_q_s1  <= acq_trk_held_q[ACQ_CORR_W-1:PROD_SHIFT];
      acq_prev_i_s1 <= acq_pick_i_s1;
      acq_prev_q_s1 <= acq_pick_q_s1;
      acq_pick_i_s1 <= acq_trk_i[ACQ_CORR_W-1:PROD_SHIFT];
      acq_pick_q_s1 <= acq_trk_q[ACQ_CORR_W-1:PROD_SHIFT];
    end
  end

  // products
  wire signed [MUL_W-1:0] acq_ii_product;
  wire signed [MUL_W-1:0] acq_qq_product;
  wire signed [MUL_W-1:0] acq_qi_product;
  wire signed [MUL_W-1:0] acq_iq_product;
  wire signed [MUL_W-1:0] acq_ipow_product;
  wire signed [MUL_W-1:0] acq_qpow_product;

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_ii (
      .clk(clk),
      .acq_mul_a(acq_cur_i_s1),
      .acq_mul_b(acq_prev_i_s1),
      .acq_mul_product(acq_ii_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qq (
      .clk(clk),
      .acq_mul_a(acq_cur_q_s1),
      .acq_mul_b(acq_prev_q_s1),
      .acq_mul_product(acq_qq_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qi (
      .clk(clk),
      .acq_mul_a(acq_cur_q_s1),
      .acq_mul_b(acq_prev_i_s1),
      .acq_mul_product(acq_qi_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_iq (
      .clk(clk),
      .acq_mul_a(acq_cur_i_s1),
      .acq_mul_b(acq_prev_q_s1),
      .acq_mul_product(acq_iq_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_ipow (
      .clk(clk),
      .acq_mul_a(acq_pick_i_s1),
      .acq_mul_b(acq_pick_i_s1),
      .acq_mul_product(acq_ipow_product)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_IN_W),
      .B_W(ACQ_PROD_IN_W)
  ) u_mul_qpow (
      .clk(clk),
      .acq_mul_a(acq_pick_q_s1),
      .acq_mul_b(acq_pick_q_s1),
      .acq_mul_product(acq_qpow_product)
  );

  // sums of products
  reg signed [ACQ_PROD_W-1:0] acq_dot_re_s6;
  reg signed [ACQ_PROD_W-1:0] acq_dot_im_s6;
  // verilator lint_off UNUSEDSIGNAL
  reg [ACQ_PROD_W-1:0] acq_power_s6;
  // verilator lint_on UNUSEDSIGNAL

  wire [ACQ_PROD_W-1:0] acq_dot_re;
  wire [ACQ_PROD_W-1:0] acq_dot_im;
  wire [ACQ_PROD_W-1:0] acq_power;

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_re (
      .acq_add_a({acq_ii_product[MUL_W-1], acq_ii_product}),
      .acq_add_b({acq_qq_product[MUL_W-1], acq_qq_product}),
      .acq_add_carry(1'b0),
      .acq_add_sum(acq_dot_re)
  );

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_im (
      .acq_add_a({acq_qi_product[MUL_W-1], acq_qi_product}),
      .acq_add_b(~{acq_iq_product[MUL_W-1], acq_iq_product}),
      .acq_add_carry(1'b1),
      .acq_add_sum(acq_dot_im)
  );

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W)
  ) u_add_power (
      .acq_add_a({acq_ipow_product[MUL_W-1], acq_ipow_product}),
      .acq_add_b({acq_qpow_product[MUL_W-1], acq_qpow_product}),
      .acq_add_carry(1'b0),
      .acq_add_sum(acq_power)
  );

  always @(posedge clk) begin
    acq_dot_re_s6 <= acq_dot_re;
    acq_dot_im_s6 <= acq_dot_im;
    acq_power_s6  <= acq_power;
  end

  // marker threshold from the previous power
  wire [ACQ_PROD_W-ACQ_POWER_SHIFT-1:0] acq_power_scaled = acq_power_s6[ACQ_PROD_W-1:ACQ_POWER_SHIFT];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_PROD_W-ACQ_POWER_SHIFT+FACTOR_W+1:0] acq_marker_product;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [ACQ_PROD_W:0] acq_marker_limit;
  wire [ACQ_PROD_W:0] acq_marker_sum;

  sfu_acq_add #(
      .WIDTH(ACQ_PROD_W + 1)
  ) u_add_marker (
      .acq_add_a({acq_dot_re_s6[ACQ_PROD_W-1], acq_dot_re_s6}),
      .acq_add_b(acq_marker_limit),
      .acq_add_carry(1'b0),
      .acq_add_sum(acq_marker_sum)
  );

  sfu_acq_mul #(
      .A_W(ACQ_PROD_W - ACQ_POWER_SHIFT + 1),
      .B_W(FACTOR_W + 1)
  ) u_mul_marker (
      .clk(clk),
      .acq_mul_a({1'b0, acq_power_scaled}),
      .acq_mul_b({1'b0, cfg_marker_frac}),
      .acq_mul_product(acq_marker_product)
  );

  always @(posedge clk) begin
    if (acq_prod_pipe[9]) begin
      acq_marker_limit <= acq_marker_product[ACQ_PROD_W:0];
    end
  end

  // marker decision and the terms of the carrier sums
  reg acq_marker_below_s7;
  reg acq_dot_left_s7;
  reg signed [ACQ_PROD_W-1:0] acq_dot_re_s7;
  reg signed [ACQ_PROD_W-1:0] acq_dot_im_s7;
  reg signed [ACQ_PROD_W-1:0] acq_term_re_s7;
  reg signed [ACQ_PROD_W-1:0] acq_term_im_s7;

  always @(posedge clk) begin
    acq_marker_below_s7 <= acq_marker_sum[ACQ_PROD_W];
    acq_dot_left_s7 <= acq_dot_re_s6[ACQ_PROD_W-1];
    acq_dot_re_s7 <= acq_dot_re_s6;
    acq_dot_im_s7 <= acq_dot_im_s6;
    acq_term_re_s7 <= acq_dot_re_s6 >>> ACQ_CFO_SHIFT;
    acq_term_im_s7 <= acq_dot_im_s6 >>> ACQ_CFO_SHIFT;
  end

  // carrier sums
  // Each sum is added in two halves over two cycles, the carry registered in
  // between, because a 31-bit add with its load and hold select does not fit
  // one cycle. Sums change at most once per symbol.
  localparam SUM_LOW_W = ACQ_PROD_W / 2;
  localparam SUM_HIGH_W = ACQ_PROD_W - SUM_LOW_W;

  reg [3:0] acq_cfo_needed;
  reg [3:0] acq_cfo_count;
  reg [SUM_LOW_W-1:0] acq_sum_re_low;
  reg [SUM_LOW_W-1:0] acq_sum_im_low;
  reg [SUM_HIGH_W-1:0] acq_sum_re_high;
  reg [SUM_HIGH_W-1:0] acq_sum_im_high;
  reg [SUM_HIGH_W-1:0] acq_term_re_high_s8;
  reg [SUM_HIGH_W-1:0] acq_term_im_high_s8;
  reg acq_carry_re_s8;
  reg acq_carry_im_s8;
  reg acq_high_pending;
  reg acq_cordic_request;
  reg [1:0] acq_request_delay;
  reg acq_cordic_busy;
  reg acq_cordic_half;
  reg acq_cordic_last;
  reg acq_cordic_start;
  reg acq_loop_run;
  reg [ITER_W-1:0] acq_cordic_iter;
  reg signed [ACQ_CORDIC_W-1:0] acq_cordic_x;
  reg signed [ACQ_CORDIC_W-1:0] acq_cordic_y;
  reg signed [ACQ_ANGLE_W-1:0] acq_cordic_z;

  wire acq_pair_ready = acq_prod_pipe[6] && acq_pair_pipe[6];
  wire [SUM_LOW_W:0] acq_sum_re_low_next = {1'b0, acq_sum_re_low} + {1'b0, acq_term_re_s7[SUM_LOW_W-1:0]};
  wire [SUM_LOW_W:0] acq_sum_im_low_next = {1'b0, acq_sum_im_low} + {1'b0, acq_term_im_s7[SUM_LOW_W-1:0]};
  wire signed [ACQ_PROD_W-1:0] acq_sum_re = {acq_sum_re_high, acq_sum_re_low};
  wire signed [ACQ_PROD_W-1:0] acq_sum_im = {acq_sum_im_high, acq_sum_im_low};

  // pair outputs for a marker test outside this unit
  // The limit is that of the previous pick until three cycles after the pair.
  assign acq_cfo_dot_valid = acq_pair_ready;
  assign acq_cfo_dot_re = acq_dot_re_s7;
  assign acq_cfo_dot_im = acq_dot_im_s7;
  assign acq_cfo_marker_limit = acq_marker_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_have_prev <= 1'b0;
      acq_prod_pipe <= 10'd0;
      acq_pair_pipe <= 7'd0;
      acq_marker_hit <= 1'b0;
      acq_cfo_needed <= ACQ_CFO_DEFAULT;
      acq_cfo_count <= 4'd0;
      acq_sum_re_low <= {SUM_LOW_W{1'b0}};
      acq_sum_im_low <= {SUM_LOW_W{1'b0}};
      acq_sum_re_high <= {SUM_HIGH_W{1'b0}};
      acq_sum_im_high <= {SUM_HIGH_W{1'b0}};
      acq_term_re_high_s8 <= {SUM_HIGH_W{1'b0}};
      acq_term_im_high_s8 <= {SUM_HIGH_W{1'b0}};
      acq_carry_re_s8 <= 1'b0;
      acq_carry_im_s8 <= 1'b0;
      acq_high_pending <= 1'b0;
      acq_cordic_request <= 1'b0;
      acq_request_delay <= 2'b00;
      acq_cordic_start <= 1'b0;
      acq_loop_run <= 1'b0;
    end else begin
      acq_prod_pipe <= {acq_prod_pipe[8:0], acq_trk_valid && !acq_cfo_restart};
      acq_pair_pipe <= {acq_pair_pipe[5:0], acq_trk_valid && acq_have_prev && !acq_cfo_restart};
      acq_marker_hit <= 1'b0;
      acq_cordic_request <= 1'b0;
      acq_request_delay <= {acq_request_delay[0], acq_cordic_request} & {2{!acq_cfo_restart}};
      acq_cordic_start <= acq_request_delay[1] && !acq_cfo_restart;
      acq_high_pending <= 1'b0;
      if (acq_cfo_restart) begin
        acq_have_prev   <= 1'b0;
        acq_prod_pipe   <= 10'd0;
        acq_pair_pipe   <= 7'd0;
        acq_cfo_needed  <= (cfg_cfo_symbols == 4'd0) ? ACQ_CFO_DEFAULT : cfg_cfo_symbols;
        acq_cfo_count   <= 4'd0;
        acq_sum_re_low  <= {SUM_LOW_W{1'b0}};
        acq_sum_im_low  <= {SUM_LOW_W{1'b0}};
        acq_sum_re_high <= {SUM_HIGH_W{1'b0}};
        acq_sum_im_high <= {SUM_HIGH_W{1'b0}};
      end else begin
        if (acq_trk_valid) begin
          acq_have_prev <= 1'b1;
        end
        if (acq_high_pending) begin
          acq_sum_re_high <= acq_sum_re_high + acq_term_re_high_s8 + {{(SUM_HIGH_W - 1) {1'b0}}, acq_carry_re_s8};
          acq_sum_im_high <= acq_sum_im_high + acq_term_im_high_s8 + {{(SUM_HIGH_W - 1) {1'b0}}, acq_carry_im_s8};
        end
        if (acq_pair_ready) begin
          acq_marker_hit <= acq_marker_below_s7;
          if (acq_cfo_count != acq_cfo_needed) begin
            {acq_carry_re_s8, acq_sum_re_low} <= acq_sum_re_low_next;
            {acq_carry_im_s8, acq_sum_im_low} <= acq_sum_im_low_next;
            acq_term_re_high_s8 <= acq_term_re_s7[ACQ_PROD_W-1:SUM_LOW_W];
            acq_term_im_high_s8 <= acq_term_im_s7[ACQ_PROD_W-1:SUM_LOW_W];
            acq_high_pending <= 1'b1;
            acq_cfo_count <= acq_cfo_count + 4'd1;
            acq_cordic_request <= (acq_cfo_count + 4'd1 == acq_cfo_needed);
            acq_loop_run <= 1'b0;
          end else if (acq_cfo_track && !acq_marker_below_s7 && !acq_dot_left_s7) begin
            // one symbol's rotation for the tracking loop
            acq_sum_re_low <= acq_dot_re_s7[SUM_LOW_W-1:0];
            acq_sum_im_low <= acq_dot_im_s7[SUM_LOW_W-1:0];
            acq_sum_re_high <= acq_dot_re_s7[ACQ_PROD_W-1:SUM_LOW_W];
            acq_sum_im_high <= acq_dot_im_s7[ACQ_PROD_W-1:SUM_LOW_W];
            acq_cordic_request <= 1'b1;
            acq_loop_run <= 1'b1;
          end
        end
      end
    end
  end

  // Vectoring CORDIC, one micro-rotation every two cycles. The first cycle
  // shifts the operands, applies the direction and adds the low byte, and
  // the second adds the rest with the registered carry. A vector in the left
  // half-plane is first turned by half a turn so the iterations converge.
  localparam HALF_W = ACQ_CORDIC_W / 2;
  localparam LOW_W = 8;
  localparam HIGH_W = ACQ_CORDIC_W - LOW_W;

  wire signed [ACQ_CORDIC_W-1:0] acq_start_x = {acq_sum_re[ACQ_PROD_W-1], acq_sum_re};
  wire signed [ACQ_CORDIC_W-1:0] acq_start_y = {acq_sum_im[ACQ_PROD_W-1], acq_sum_im};
  wire signed [NCO_W-1:0] acq_angle_ext = {acq_cordic_z, {(NCO_W - ACQ_ANGLE_W) {1'b0}}};
  wire acq_rotate_down_now = acq_cordic_y > 0;
  wire signed [ACQ_CORDIC_W-1:0] acq_shifted_x = acq_cordic_x >>> acq_cordic_iter;
  wire signed [ACQ_CORDIC_W-1:0] acq_shifted_y = acq_cordic_y >>> acq_cordic_iter;

  // x + y/2^i and y - x/2^i when turning down, the opposite signs otherwise
  wire [ACQ_CORDIC_W-1:0] acq_step_x = acq_rotate_down_now ? acq_shifted_y : ~acq_shifted_y;
  wire [ACQ_CORDIC_W-1:0] acq_step_y = acq_rotate_down_now ? ~acq_shifted_x : acq_shifted_x;
  wire [LOW_W:0] acq_low_x;
  wire [LOW_W:0] acq_low_y;

  sfu_acq_add #(
      .WIDTH(LOW_W + 1)
  ) u_add_low_x (
      .acq_add_a({1'b0, acq_cordic_x[LOW_W-1:0]}),
      .acq_add_b({1'b0, acq_step_x[LOW_W-1:0]}),
      .acq_add_carry(!acq_rotate_down_now),
      .acq_add_sum(acq_low_x)
  );

  sfu_acq_add #(
      .WIDTH(LOW_W + 1)
  ) u_add_low_y (
      .acq_add_a({1'b0, acq_cordic_y[LOW_W-1:0]}),
      .acq_add_b({1'b0, acq_step_y[LOW_W-1:0]}),
      .acq_add_carry(acq_rotate_down_now),
      .acq_add_sum(acq_low_y)
  );

  reg [LOW_W:0] acq_low_x_s1;
  reg [LOW_W:0] acq_low_y_s1;
  reg [HIGH_W-1:0] acq_step_high_x_s1;
  reg [HIGH_W-1:0] acq_step_high_y_s1;
  reg signed [ACQ_ANGLE_W-1:0] acq_atan_step;

  always @(posedge clk) begin
    acq_low_x_s1 <= acq_low_x;
    acq_low_y_s1 <= acq_low_y;
    acq_step_high_x_s1 <= acq_step_x[ACQ_CORDIC_W-1:LOW_W];
    acq_step_high_y_s1 <= acq_step_y[ACQ_CORDIC_W-1:LOW_W];
    acq_atan_step <= acq_rotate_down_now ? cordic_atan(acq_cordic_iter) : -cordic_atan(acq_cordic_iter);
  end

  wire [HIGH_W-1:0] acq_high_x;
  wire [HIGH_W-1:0] acq_high_y;

  sfu_acq_add #(
      .WIDTH(HIGH_W)
  ) u_add_high_x (
      .acq_add_a(acq_cordic_x[ACQ_CORDIC_W-1:LOW_W]),
      .acq_add_b(acq_step_high_x_s1),
      .acq_add_carry(acq_low_x_s1[LOW_W]),
      .acq_add_sum(acq_high_x)
  );

  sfu_acq_add #(
      .WIDTH(HIGH_W)
  ) u_add_high_y (
      .acq_add_a(acq_cordic_y[ACQ_CORDIC_W-1:LOW_W]),
      .acq_add_b(acq_step_high_y_s1),
      .acq_add_carry(acq_low_y_s1[LOW_W]),
      .acq_add_sum(acq_high_y)
  );

  wire [ACQ_CORDIC_W-1:0] acq_next_x = {acq_high_x, acq_low_x_s1[LOW_W-1:0]};
  wire [ACQ_CORDIC_W-1:0] acq_next_y = {acq_high_y, acq_low_y_s1[LOW_W-1:0]};

  // half-turn of the start vector
  // The negation runs in two halves over two cycles on the settled sums, and
  // the CORDIC starts two cycles later to match.
  reg [HALF_W:0] acq_negated_x_low;
  reg [HALF_W:0] acq_negated_y_low;
  reg [ACQ_CORDIC_W-HALF_W-1:0] acq_negated_x_high;
  reg [ACQ_CORDIC_W-HALF_W-1:0] acq_negated_y_high;
  reg acq_start_left;

  always @(posedge clk) begin
    acq_negated_x_low <= {1'b0, ~acq_start_x[HALF_W-1:0]} + 1'b1;
    acq_negated_y_low <= {1'b0, ~acq_start_y[HALF_W-1:0]} + 1'b1;
    acq_negated_x_high <= ~acq_start_x[ACQ_CORDIC_W-1:HALF_W] + {{(ACQ_CORDIC_W - HALF_W - 1) {1'b0}}, acq_negated_x_low[HALF_W]};
    acq_negated_y_high <= ~acq_start_y[ACQ_CORDIC_W-1:HALF_W] + {{(ACQ_CORDIC_W - HALF_W - 1) {1'b0}}, acq_negated_y_low[HALF_W]};
    acq_start_left <= acq_start_x[ACQ_CORDIC_W-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_cordic_busy <= 1'b0;
      acq_cordic_half <= 1'b0;
      acq_cordic_iter <= {ITER_W{1'b0}};
      acq_cordic_x <= {ACQ_CORDIC_W{1'b0}};
      acq_cordic_y <= {ACQ_CORDIC_W{1'b0}};
      acq_cordic_z <= {ACQ_ANGLE_W{1'b0}};
      acq_cordic_last <= 1'b0;
      acq_cfo_done <= 1'b0;
      acq_cfo_step <= {NCO_W{1'b0}};
      acq_cfo_update <= 1'b0;
      acq_cfo_update_step <= {NCO_W{1'b0}};
    end else begin
      acq_cfo_done <= 1'b0;
      acq_cfo_update <= 1'b0;
      acq_cordic_last <= 1'b0;
      if (acq_cfo_restart) begin
        acq_cordic_busy <= 1'b0;
      end else if (acq_cordic_start) begin
        acq_cordic_busy <= 1'b1;
        acq_cordic_half <= 1'b0;
        acq_cordic_iter <= {ITER_W{1'b0}};
        if (acq_start_left) begin
          acq_cordic_x <= {acq_negated_x_high, acq_negated_x_low[HALF_W-1:0]};
          acq_cordic_y <= {acq_negated_y_high, acq_negated_y_low[HALF_W-1:0]};
          acq_cordic_z <= {1'b1, {(ACQ_ANGLE_W - 1) {1'b0}}};
        end else begin
          acq_cordic_x <= acq_start_x;
          acq_cordic_y <= acq_start_y;
          acq_cordic_z <= {ACQ_ANGLE_W{1'b0}};
        end
      end else if (acq_cordic_busy) begin
        acq_cordic_half <= !acq_cordic_half;
        if (acq_cordic_half) begin
          acq_cordic_x <= acq_next_x;
          acq_cordic_y <= acq_next_y;
          acq_cordic_z <= acq_cordic_z + acq_atan_step;
          acq_cordic_iter <= acq_cordic_iter + 1'b1;
          if (acq_cordic_iter == ACQ_CORDIC_STEPS - 1) begin
            acq_cordic_busy <= 1'b0;
            acq_cordic_last <= 1'b1;
          end
        end
      end
      if (acq_cordic_last && !acq_cfo_restart) begin
        if (acq_loop_run) begin
          acq_cfo_update_step <= acq_angle_ext >>> (LOG2N + ACQ_LOOP_SHIFT);
          acq_cfo_update <= 1'b1;
        end else begin
          acq_cfo_step <= acq_angle_ext >>> LOG2N;
          acq_cfo_done <= 1'b1;
        end
      end
    end
  end

endmodule
