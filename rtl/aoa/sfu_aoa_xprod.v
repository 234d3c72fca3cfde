// Cross products and saturating sums of the held taps.
// Each of the M multipliers owns every M-th tap and works through it in
// seven steps (three for P, two for each energy), noise taps first, with
// all multipliers in step. A multiplier's own sums form a ring whose head
// is always the tap being summed, so an update reads the head and writes
// the tail, and the ring is back in tap order after every period. The
// first judged period of a frame writes the sums and later ones add.

module sfu_aoa_xprod #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    aoa_taps_close,
    aoa_taps_period,
    aoa_taps_hold_a,
    aoa_taps_hold_b,
    aoa_taps_noise_a,
    aoa_taps_noise_b,
    aoa_acq_judge,
    aoa_acq_judge_period,
    aoa_acq_judge_last,
    aoa_acq_end,
    aoa_acq_end_status,
    aoa_angle_rd_tap,
    aoa_xprod_done,
    aoa_xprod_sat,
    aoa_xprod_rd_p_re,
    aoa_xprod_rd_p_im,
    aoa_xprod_rd_e_a,
    aoa_xprod_rd_e_b,
    aoa_xprod_noise
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire aoa_taps_close;
  input wire [SYM_COUNT_W-1:0] aoa_taps_period;
  // The bits below the operand are dropped by the shift of the operands.
  // verilator lint_off UNUSEDSIGNAL
  input wire [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  input wire [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  input wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_a;
  input wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_b;
  // verilator lint_on UNUSEDSIGNAL
  input wire aoa_acq_judge;
  input wire [SYM_COUNT_W-1:0] aoa_acq_judge_period;
  input wire aoa_acq_judge_last;
  input wire aoa_acq_end;
  input wire [RES_STATUS_W-1:0] aoa_acq_end_status;
  input wire [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;
  output reg aoa_xprod_done;
  output reg aoa_xprod_sat;
  output reg [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  output reg [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  output reg [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  output reg [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;
  output reg [AOA_FLOOR_W-1:0] aoa_xprod_noise;

  localparam MULS = AOA_MULTIPLIERS;
  localparam GROUPS = (WINDOW + MULS - 1) / MULS;
  localparam ROUNDS = (AOA_NOISE_TAPS + MULS - 1) / MULS;
  localparam SCHEDULE = 7 * GROUPS + 4 * ROUNDS;
  localparam COUNT_W = $clog2(GROUPS);
  localparam WAIT_W = $clog2(AOA_JUDGE_DELAY + 1);
  localparam OPNDS_W = 4 * AOA_OPND_W;
  localparam WIDE_W = AOA_OPND_W + 1;
  localparam PRODUCT_W = WIDE_W + AOA_OPND_W;
  localparam VALUE_W = PRODUCT_W + 1;
  localparam SUMS_W = 4 * AOA_SUM_W;
  localparam FLOOR_SUM_W = AOA_SUM_W + 3;
  localparam [AOA_SUM_W-1:0] P_MAX = {1'b0, {(AOA_SUM_W - 1) {1'b1}}};
  localparam [AOA_SUM_W-1:0] P_MIN = {1'b1, {(AOA_SUM_W - 1) {1'b0}}};
  localparam [AOA_SUM_W-1:0] E_MAX = {AOA_SUM_W{1'b1}};
  localparam integer LAST_GROUP_INDEX = GROUPS - 1;
  localparam integer LAST_ROUND_INDEX = ROUNDS - 1;
  localparam integer JUDGE_DELAY_VALUE = AOA_JUDGE_DELAY;
  localparam [COUNT_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LAST_ROUND = LAST_ROUND_INDEX[COUNT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_DUE = JUDGE_DELAY_VALUE[WAIT_W-1:0];
  localparam [2:0] STEP_E_A_LOAD = 3'd0;
  localparam [2:0] STEP_E_A_ADD = 3'd1;
  localparam [2:0] STEP_E_B_LOAD = 3'd2;
  localparam [2:0] STEP_E_B_ADD = 3'd3;
  localparam [2:0] STEP_P_FIRST = 3'd4;
  localparam [2:0] STEP_P_IM = 3'd5;
  localparam [2:0] STEP_P_RE = 3'd6;

  // build checks
  generate
    if (AOA_MULTIPLIERS > AOA_MUL_MAX) begin : g_refused
      // A window too wide for the symbol needs more multipliers than the
      // block allows, and the missing module stops elaboration.
      sfu_aoa_xprod_too_many_multipliers u_too_many_multipliers ();
    end
    if (SCHEDULE > AOA_PROD_BUDGET) begin : g_late
      sfu_aoa_xprod_schedule_over_budget u_schedule_over_budget ();
    end
  endgenerate

  function [AOA_SUM_W-1:0] clamp_signed;
    input [AOA_SUM_W:0] wide;
    begin
      if (wide[AOA_SUM_W] != wide[AOA_SUM_W-1]) clamp_signed = wide[AOA_SUM_W] ? P_MIN : P_MAX;
      else clamp_signed = wide[AOA_SUM_W-1:0];
    end
  endfunction

  function [AOA_SUM_W-1:0] clamp_unsigned;
    input [AOA_SUM_W:0] wide;
    begin
      clamp_unsigned = wide[AOA_SUM_W] ? E_MAX : wide[AOA_SUM_W-1:0];
    end
  endfunction

  function [AOA_SUM_W:0] widen_value;
    input [VALUE_W-1:0] value;
    begin
      widen_value = {{(AOA_SUM_W + 1 - VALUE_W) {value[VALUE_W-1]}}, value};
    end
  endfunction

  // judgment window
  // A judgment counts from the cycle of the close up to the cycle before
  // the start, JD cycles after the close.
  reg xprod_frame;
  reg xprod_first;
  reg xprod_waiting;
  reg [WAIT_W-1:0] xprod_wait;
  reg [SYM_COUNT_W-1:0] xprod_wait_period;
  reg xprod_judged;
  reg xprod_judged_last;
  wire xprod_drop = aoa_acq_end && (aoa_acq_end_status != AOA_ST_OK);
  wire [SYM_COUNT_W-1:0] xprod_watch_period = aoa_taps_close ? aoa_taps_period : xprod_wait_period;
  wire xprod_judge_hit = aoa_acq_judge && (aoa_taps_close || xprod_waiting) &&
      (aoa_acq_judge_period == xprod_watch_period);
  wire xprod_due = xprod_waiting && (xprod_wait == WAIT_DUE);
  wire xprod_start = xprod_due && xprod_judged && xprod_frame && !xprod_drop;
  wire xprod_new_frame = aoa_taps_close && (aoa_taps_period == {SYM_COUNT_W{1'b0}});
  wire xprod_done_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_frame <= 1'b0;
      xprod_first <= 1'b0;
      xprod_waiting <= 1'b0;
      xprod_wait <= {WAIT_W{1'b0}};
      xprod_wait_period <= {SYM_COUNT_W{1'b0}};
      xprod_judged <= 1'b0;
      xprod_judged_last <= 1'b0;
    end else begin
      if (xprod_drop) xprod_frame <= 1'b0;
      else if (xprod_new_frame) xprod_frame <= 1'b1;
      else if (xprod_done_now) xprod_frame <= 1'b0;

      if (xprod_new_frame) xprod_first <= 1'b1;
      else if (xprod_start) xprod_first <= 1'b0;

      if (aoa_taps_close) begin
        xprod_waiting <= 1'b1;
        xprod_wait <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
        xprod_wait_period <= aoa_taps_period;
        xprod_judged <= xprod_judge_hit;
        xprod_judged_last <= xprod_judge_hit && aoa_acq_judge_last;
      end else if (xprod_waiting) begin
        xprod_waiting <= !xprod_due;
        xprod_wait <= xprod_wait + 1'b1;
        if (xprod_judge_hit) begin
          xprod_judged <= 1'b1;
          xprod_judged_last <= aoa_acq_judge_last;
        end
      end
    end
  end

  // sequencer
  // A tap's operands are fetched in the cycle before its first step, which
  // is the last step of the tap before.
  reg xprod_run;
  reg xprod_noise;
  reg [COUNT_W-1:0] xprod_group;
  reg [2:0] xprod_step;
  reg xprod_write;
  reg xprod_last;
  wire [2:0] xprod_last_step = xprod_noise ? STEP_E_B_ADD : STEP_P_RE;
  wire xprod_tap_end = xprod_run && (xprod_step == xprod_last_step);
  wire xprod_rounds_end = xprod_noise && (xprod_group == LAST_ROUND);
  wire xprod_groups_end = !xprod_noise && (xprod_group == LAST_GROUP);
  wire xprod_fetch = xprod_start || (xprod_tap_end && !xprod_groups_end);
  wire xprod_fetch_noise = xprod_start || (xprod_noise && !xprod_rounds_end);
  wire [COUNT_W-1:0] xprod_fetch_group = (xprod_start || xprod_rounds_end) ? {COUNT_W{1'b0}} :
      xprod_group + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_run   <= 1'b0;
      xprod_noise <= 1'b0;
      xprod_group <= {COUNT_W{1'b0}};
      xprod_step  <= 3'd0;
      xprod_write <= 1'b0;
      xprod_last  <= 1'b0;
    end else begin
      if (xprod_start) begin
        xprod_run   <= 1'b1;
        xprod_write <= xprod_first;
        xprod_last  <= xprod_judged_last;
      end else if (xprod_tap_end && xprod_groups_end) begin
        xprod_run <= 1'b0;
      end
      if (xprod_fetch) begin
        xprod_noise <= xprod_fetch_noise;
        xprod_group <= xprod_fetch_group;
        xprod_step  <= 3'd0;
      end else if (xprod_run) begin
        xprod_step <= xprod_step + 1'b1;
      end
    end
  end

  // step tags down the multiplier pipeline
  // s2 holds the multiplier inputs, s6 the product and s7 the tap's values.
  localparam STEP_TAG_W = 1 + 1 + 3 + COUNT_W;
  reg [STEP_TAG_W-1:0] xprod_tag_s2;
  reg [STEP_TAG_W-1:0] xprod_tag_s3;
  reg [STEP_TAG_W-1:0] xprod_tag_s4;
  reg [STEP_TAG_W-1:0] xprod_tag_s5;
  reg [STEP_TAG_W-1:0] xprod_tag_s6;
  reg [STEP_TAG_W-1:0] xprod_tag_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_tag_s2 <= {STEP_TAG_W{1'b0}};
      xprod_tag_s3 <= {STEP_TAG_W{1'b0}};
      xprod_tag_s4 <= {STEP_TAG_W{1'b0}};
      xprod_tag_s5 <= {STEP_TAG_W{1'b0}};
      xprod_tag_s6 <= {STEP_TAG_W{1'b0}};
      xprod_tag_s7 <= {STEP_TAG_W{1'b0}};
    end else begin
      xprod_tag_s2 <= {xprod_run, xprod_noise, xprod_step, xprod_group};
      xprod_tag_s3 <= xprod_tag_s2;
      xprod_tag_s4 <= xprod_tag_s3;
      xprod_tag_s5 <= xprod_tag_s4;
      xprod_tag_s6 <= xprod_tag_s5;
      xprod_tag_s7 <= xprod_tag_s6;
    end
  end

  wire [2:0] xprod_step_s5 = xprod_tag_s5[COUNT_W+:3];

  // step decode for the combine
  // The step reaches every bit of the combine's select and of the value
  // enables, so it is decoded from s5 into flops of its own.
  reg xprod_subtract_s6;
  reg xprod_add_e_a_s6;
  reg xprod_add_e_b_s6;
  reg xprod_add_p_im_s6;
  reg xprod_add_p_re_s6;
  reg xprod_load_e_a_s6;
  reg xprod_load_e_b_s6;
  reg xprod_load_p_im_s6;
  reg xprod_load_p_re_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_subtract_s6  <= 1'b0;
      xprod_add_e_a_s6   <= 1'b0;
      xprod_add_e_b_s6   <= 1'b0;
      xprod_add_p_im_s6  <= 1'b0;
      xprod_add_p_re_s6  <= 1'b0;
      xprod_load_e_a_s6  <= 1'b1;
      xprod_load_e_b_s6  <= 1'b0;
      xprod_load_p_im_s6 <= 1'b0;
      xprod_load_p_re_s6 <= 1'b0;
    end else begin
      xprod_subtract_s6 <= (xprod_step_s5 == STEP_P_IM) || (xprod_step_s5 == STEP_P_RE);
      xprod_add_e_a_s6 <= xprod_step_s5 == STEP_E_A_ADD;
      xprod_add_e_b_s6 <= xprod_step_s5 == STEP_E_B_ADD;
      xprod_add_p_im_s6 <= xprod_step_s5 == STEP_P_IM;
      xprod_add_p_re_s6 <= xprod_step_s5 == STEP_P_RE;
      xprod_load_e_a_s6 <= (xprod_step_s5 == STEP_E_A_LOAD) || (xprod_step_s5 == STEP_E_A_ADD);
      xprod_load_e_b_s6 <= (xprod_step_s5 == STEP_E_B_LOAD) || (xprod_step_s5 == STEP_E_B_ADD);
      xprod_load_p_im_s6 <= (xprod_step_s5 == STEP_P_FIRST) || (xprod_step_s5 == STEP_P_IM);
      xprod_load_p_re_s6 <= (xprod_step_s5 == STEP_P_FIRST) || (xprod_step_s5 == STEP_P_RE) ||
          (xprod_step_s5 == 3'd7);
    end
  end

  wire xprod_issue_s7 = xprod_tag_s7[STEP_TAG_W-1];
  wire xprod_noise_s7 = xprod_tag_s7[STEP_TAG_W-2];
  wire [2:0] xprod_step_s7 = xprod_tag_s7[COUNT_W+:3];
  wire [COUNT_W-1:0] xprod_group_s7 = xprod_tag_s7[COUNT_W-1:0];
  wire xprod_noise_update_s7 = xprod_issue_s7 && xprod_noise_s7 && (xprod_step_s7 == STEP_E_B_ADD);
  wire xprod_window_update_s7 = xprod_issue_s7 && !xprod_noise_s7 && (xprod_step_s7 == STEP_P_RE);
  wire xprod_noise_end_s7 = xprod_noise_update_s7 && (xprod_group_s7 == LAST_ROUND);
  wire xprod_period_end_s7 = xprod_window_update_s7 && (xprod_group_s7 == LAST_GROUP);

  // multiplier lanes
  wire [MULS*AOA_SUM_W-1:0] xprod_lane_new_e_a;
  wire [MULS*AOA_SUM_W-1:0] xprod_lane_new_e_b;
  wire [MULS-1:0] xprod_lane_noise;
  wire [MULS-1:0] xprod_lane_sat;
  wire [2*AOA_NOISE_TAPS*AOA_SUM_W-1:0] xprod_noise_sums;
  wire [WINDOW*SUMS_W-1:0] xprod_sums;

  genvar lane;
  genvar group;
  generate
    for (lane = 0; lane < MULS; lane = lane + 1) begin : g_lane
      localparam ENTRIES = (WINDOW - lane + MULS - 1) / MULS;

      // operand tables, {b_Q, b_I, a_Q, a_I} after the shift
      wire [GROUPS*OPNDS_W-1:0] xprod_window_opnds;
      wire [GROUPS-1:0] xprod_window_valid;
      wire [ROUNDS*OPNDS_W-1:0] xprod_noise_opnds;
      wire [ROUNDS-1:0] xprod_noise_valid;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_window
        localparam TAP = lane + MULS * group;
        if (TAP < WINDOW) begin : g_real
          assign xprod_window_opnds[OPNDS_W*group+:OPNDS_W] = {
            aoa_taps_hold_b[AOA_TAP_PAIR_W*TAP+AOA_TAP_W+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_hold_b[AOA_TAP_PAIR_W*TAP+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_hold_a[AOA_TAP_PAIR_W*TAP+AOA_TAP_W+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_hold_a[AOA_TAP_PAIR_W*TAP+AOA_OPND_SHIFT+:AOA_OPND_W]
          };
          assign xprod_window_valid[group] = 1'b1;
        end else begin : g_empty
          assign xprod_window_opnds[OPNDS_W*group+:OPNDS_W] = {OPNDS_W{1'b0}};
          assign xprod_window_valid[group] = 1'b0;
        end
      end

      for (group = 0; group < ROUNDS; group = group + 1) begin : g_round
        localparam TAP = lane + MULS * group;
        if (TAP < AOA_NOISE_TAPS) begin : g_real
          assign xprod_noise_opnds[OPNDS_W*group+:OPNDS_W] = {
            aoa_taps_noise_b[AOA_TAP_PAIR_W*TAP+AOA_TAP_W+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_noise_b[AOA_TAP_PAIR_W*TAP+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_noise_a[AOA_TAP_PAIR_W*TAP+AOA_TAP_W+AOA_OPND_SHIFT+:AOA_OPND_W],
            aoa_taps_noise_a[AOA_TAP_PAIR_W*TAP+AOA_OPND_SHIFT+:AOA_OPND_W]
          };
          assign xprod_noise_valid[group] = 1'b1;
        end else begin : g_empty
          assign xprod_noise_opnds[OPNDS_W*group+:OPNDS_W] = {OPNDS_W{1'b0}};
          assign xprod_noise_valid[group] = 1'b0;
        end
      end

      // fetch
      reg [OPNDS_W-1:0] xprod_fetched;
      reg xprod_fetched_valid;
      reg [OPNDS_W-1:0] xprod_opnds_s1;
      reg xprod_valid_s1;
      integer index;

      always @(*) begin
        xprod_fetched = {OPNDS_W{1'b0}};
        xprod_fetched_valid = 1'b0;
        for (index = 0; index < GROUPS; index = index + 1) begin
          if (!xprod_fetch_noise && (xprod_fetch_group == index[COUNT_W-1:0])) begin
            xprod_fetched = xprod_fetched | xprod_window_opnds[OPNDS_W*index+:OPNDS_W];
            xprod_fetched_valid = xprod_fetched_valid | xprod_window_valid[index];
          end
        end
        for (index = 0; index < ROUNDS; index = index + 1) begin
          if (xprod_fetch_noise && (xprod_fetch_group == index[COUNT_W-1:0])) begin
            xprod_fetched = xprod_fetched | xprod_noise_opnds[OPNDS_W*index+:OPNDS_W];
            xprod_fetched_valid = xprod_fetched_valid | xprod_noise_valid[index];
          end
        end
      end

      always @(posedge clk) begin
        if (xprod_fetch) xprod_opnds_s1 <= xprod_fetched;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xprod_valid_s1 <= 1'b0;
        end else if (xprod_fetch) begin
          xprod_valid_s1 <= xprod_fetched_valid;
        end
      end

      // multiplier inputs
      // P takes k1 = a_I(b_I + b_Q), k2 = b_I(a_I + a_Q) and
      // k3 = b_Q(a_I - a_Q), with Re P = k1 - k3 and Im P = k1 - k2. Every
      // sum of two operands fits 17 bits.
      wire signed [AOA_OPND_W-1:0] xprod_a_i = xprod_opnds_s1[0+:AOA_OPND_W];
      wire signed [AOA_OPND_W-1:0] xprod_a_q = xprod_opnds_s1[AOA_OPND_W+:AOA_OPND_W];
      wire signed [AOA_OPND_W-1:0] xprod_b_i = xprod_opnds_s1[2*AOA_OPND_W+:AOA_OPND_W];
      wire signed [AOA_OPND_W-1:0] xprod_b_q = xprod_opnds_s1[3*AOA_OPND_W+:AOA_OPND_W];
      wire signed [WIDE_W-1:0] xprod_wide_a_i = {xprod_a_i[AOA_OPND_W-1], xprod_a_i};
      wire signed [WIDE_W-1:0] xprod_wide_a_q = {xprod_a_q[AOA_OPND_W-1], xprod_a_q};
      wire signed [WIDE_W-1:0] xprod_wide_b_i = {xprod_b_i[AOA_OPND_W-1], xprod_b_i};
      wire signed [WIDE_W-1:0] xprod_wide_b_q = {xprod_b_q[AOA_OPND_W-1], xprod_b_q};
      reg signed [WIDE_W-1:0] xprod_mul_x;
      reg signed [AOA_OPND_W-1:0] xprod_mul_y;
      reg signed [WIDE_W-1:0] xprod_mul_x_s2;
      reg signed [AOA_OPND_W-1:0] xprod_mul_y_s2;
      reg xprod_valid_s2;

      always @(*) begin
        case (xprod_step)
          STEP_E_A_LOAD: begin
            xprod_mul_x = xprod_wide_a_i;
            xprod_mul_y = xprod_a_i;
          end
          STEP_E_A_ADD: begin
            xprod_mul_x = xprod_wide_a_q;
            xprod_mul_y = xprod_a_q;
          end
          STEP_E_B_LOAD: begin
            xprod_mul_x = xprod_wide_b_i;
            xprod_mul_y = xprod_b_i;
          end
          STEP_E_B_ADD: begin
            xprod_mul_x = xprod_wide_b_q;
            xprod_mul_y = xprod_b_q;
          end
          STEP_P_FIRST: begin
            xprod_mul_x = xprod_wide_b_i + xprod_wide_b_q;
            xprod_mul_y = xprod_a_i;
          end
          STEP_P_IM: begin
            xprod_mul_x = xprod_wide_a_i + xprod_wide_a_q;
            xprod_mul_y = xprod_b_i;
          end
          default: begin
            xprod_mul_x = xprod_wide_a_i - xprod_wide_a_q;
            xprod_mul_y = xprod_b_q;
          end
        endcase
      end

      always @(posedge clk) begin
        xprod_mul_x_s2 <= xprod_mul_x;
        xprod_mul_y_s2 <= xprod_mul_y;
      end

      reg xprod_valid_s3;
      reg xprod_valid_s4;
      reg xprod_valid_s5;
      reg xprod_valid_s6;
      reg xprod_valid_s7;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xprod_valid_s2 <= 1'b0;
          xprod_valid_s3 <= 1'b0;
          xprod_valid_s4 <= 1'b0;
          xprod_valid_s5 <= 1'b0;
          xprod_valid_s6 <= 1'b0;
          xprod_valid_s7 <= 1'b0;
        end else begin
          xprod_valid_s2 <= xprod_valid_s1;
          xprod_valid_s3 <= xprod_valid_s2;
          xprod_valid_s4 <= xprod_valid_s3;
          xprod_valid_s5 <= xprod_valid_s4;
          xprod_valid_s6 <= xprod_valid_s5;
          xprod_valid_s7 <= xprod_valid_s6;
        end
      end

      wire signed [PRODUCT_W-1:0] xprod_product_s6;

      sfu_acq_mul #(
          .A_W(WIDE_W),
          .B_W(AOA_OPND_W)
      ) u_mul (
          .clk(clk),
          .acq_mul_a(xprod_mul_x_s2),
          .acq_mul_b(xprod_mul_y_s2),
          .acq_mul_product(xprod_product_s6)
      );

      // products into the tap's values
      reg [VALUE_W-1:0] xprod_e_a_s7;
      reg [VALUE_W-1:0] xprod_e_b_s7;
      reg [VALUE_W-1:0] xprod_p_re_s7;
      reg [VALUE_W-1:0] xprod_p_im_s7;
      wire xprod_combine_subtract = xprod_subtract_s6;
      wire [VALUE_W-1:0] xprod_combine_term = {xprod_product_s6[PRODUCT_W-1], xprod_product_s6} ^
          {VALUE_W{xprod_combine_subtract}};
      wire [VALUE_W-1:0] xprod_combine_base = (xprod_e_a_s7 & {VALUE_W{xprod_add_e_a_s6}}) |
          (xprod_e_b_s7 & {VALUE_W{xprod_add_e_b_s6}}) |
          (xprod_p_im_s7 & {VALUE_W{xprod_add_p_im_s6}}) |
          (xprod_p_re_s7 & {VALUE_W{xprod_add_p_re_s6}});
      wire [VALUE_W-1:0] xprod_combined;

      sfu_acq_add #(
          .WIDTH(VALUE_W)
      ) u_combine (
          .acq_add_a(xprod_combine_base),
          .acq_add_b(xprod_combine_term),
          .acq_add_carry(xprod_combine_subtract),
          .acq_add_sum(xprod_combined)
      );

      always @(posedge clk) begin
        if (xprod_load_e_a_s6) xprod_e_a_s7 <= xprod_combined;
        if (xprod_load_e_b_s6) xprod_e_b_s7 <= xprod_combined;
        if (xprod_load_p_im_s6) xprod_p_im_s7 <= xprod_combined;
        if (xprod_load_p_re_s6) xprod_p_re_s7 <= xprod_combined;
      end

      // saturating adds into the sums
      // The noise taps share the energy adders with the window taps.
      wire xprod_window_update = xprod_window_update_s7 && xprod_valid_s7;
      wire xprod_noise_update = xprod_noise_update_s7 && xprod_valid_s7;
      reg [SUMS_W*ENTRIES-1:0] xprod_ring;
      wire [SUMS_W-1:0] xprod_head = xprod_ring[0+:SUMS_W];
      reg [AOA_SUM_W-1:0] xprod_noise_old_a;
      reg [AOA_SUM_W-1:0] xprod_noise_old_b;

      always @(*) begin
        xprod_noise_old_a = {AOA_SUM_W{1'b0}};
        xprod_noise_old_b = {AOA_SUM_W{1'b0}};
        for (index = 0; index < ROUNDS; index = index + 1) begin
          if ((xprod_group_s7 == index[COUNT_W-1:0]) && (lane + MULS * index < AOA_NOISE_TAPS)) begin
            xprod_noise_old_a = xprod_noise_sums[AOA_SUM_W*((lane+MULS*index)%AOA_NOISE_TAPS)+:AOA_SUM_W];
            xprod_noise_old_b = xprod_noise_sums[AOA_SUM_W*(AOA_NOISE_TAPS+(lane+MULS*index)%AOA_NOISE_TAPS)+:AOA_SUM_W];
          end
        end
      end

      // old sums, masked in the first period
      // The write flag reaches every bit of four sums, so we register the
      // masked sums a cycle ahead of the adders. The updates of a lane come
      // at least four cycles apart, so the head, the noise sums, the tag and
      // the flag never change in the cycle before an update.
      wire [AOA_SUM_W-1:0] xprod_keep = {AOA_SUM_W{!xprod_write}};
      wire [AOA_SUM_W-1:0] xprod_masked_p_re = xprod_head[0+:AOA_SUM_W] & xprod_keep;
      wire [AOA_SUM_W-1:0] xprod_masked_p_im = xprod_head[AOA_SUM_W+:AOA_SUM_W] & xprod_keep;
      wire [AOA_SUM_W-1:0] xprod_masked_e_a = (xprod_noise_s7 ? xprod_noise_old_a :
          xprod_head[2*AOA_SUM_W+:AOA_SUM_W]) & xprod_keep;
      wire [AOA_SUM_W-1:0] xprod_masked_e_b = (xprod_noise_s7 ? xprod_noise_old_b :
          xprod_head[3*AOA_SUM_W+:AOA_SUM_W]) & xprod_keep;
      reg [AOA_SUM_W-1:0] xprod_old_p_re_s7;
      reg [AOA_SUM_W-1:0] xprod_old_p_im_s7;
      reg [AOA_SUM_W-1:0] xprod_old_e_a_s7;
      reg [AOA_SUM_W-1:0] xprod_old_e_b_s7;

      always @(posedge clk) begin
        xprod_old_p_re_s7 <= xprod_masked_p_re;
        xprod_old_p_im_s7 <= xprod_masked_p_im;
        xprod_old_e_a_s7  <= xprod_masked_e_a;
        xprod_old_e_b_s7  <= xprod_masked_e_b;
      end

      wire [AOA_SUM_W:0] xprod_wide_p_re;
      wire [AOA_SUM_W:0] xprod_wide_p_im;
      wire [AOA_SUM_W:0] xprod_wide_e_a;
      wire [AOA_SUM_W:0] xprod_wide_e_b;

      sfu_acq_add #(
          .WIDTH(AOA_SUM_W + 1)
      ) u_add_p_re (
          .acq_add_a({xprod_old_p_re_s7[AOA_SUM_W-1], xprod_old_p_re_s7}),
          .acq_add_b(widen_value(xprod_p_re_s7)),
          .acq_add_carry(1'b0),
          .acq_add_sum(xprod_wide_p_re)
      );

      sfu_acq_add #(
          .WIDTH(AOA_SUM_W + 1)
      ) u_add_p_im (
          .acq_add_a({xprod_old_p_im_s7[AOA_SUM_W-1], xprod_old_p_im_s7}),
          .acq_add_b(widen_value(xprod_p_im_s7)),
          .acq_add_carry(1'b0),
          .acq_add_sum(xprod_wide_p_im)
      );

      sfu_acq_add #(
          .WIDTH(AOA_SUM_W + 1)
      ) u_add_e_a (
          .acq_add_a({1'b0, xprod_old_e_a_s7}),
          .acq_add_b(widen_value(xprod_e_a_s7)),
          .acq_add_carry(1'b0),
          .acq_add_sum(xprod_wide_e_a)
      );

      sfu_acq_add #(
          .WIDTH(AOA_SUM_W + 1)
      ) u_add_e_b (
          .acq_add_a({1'b0, xprod_old_e_b_s7}),
          .acq_add_b(widen_value(xprod_e_b_s7)),
          .acq_add_carry(1'b0),
          .acq_add_sum(xprod_wide_e_b)
      );

      wire [SUMS_W-1:0] xprod_new = {
        clamp_unsigned(xprod_wide_e_b),
        clamp_unsigned(xprod_wide_e_a),
        clamp_signed(xprod_wide_p_im),
        clamp_signed(xprod_wide_p_re)
      };
      wire xprod_p_over = (xprod_wide_p_re[AOA_SUM_W] != xprod_wide_p_re[AOA_SUM_W-1]) ||
          (xprod_wide_p_im[AOA_SUM_W] != xprod_wide_p_im[AOA_SUM_W-1]);
      wire xprod_e_over = xprod_wide_e_a[AOA_SUM_W] || xprod_wide_e_b[AOA_SUM_W];

      always @(posedge clk) begin
        if (xprod_window_update) xprod_ring <= {xprod_new, xprod_ring[SUMS_W*ENTRIES-1:SUMS_W]};
      end

      assign xprod_lane_new_e_a[AOA_SUM_W*lane+:AOA_SUM_W] = xprod_new[2*AOA_SUM_W+:AOA_SUM_W];
      assign xprod_lane_new_e_b[AOA_SUM_W*lane+:AOA_SUM_W] = xprod_new[3*AOA_SUM_W+:AOA_SUM_W];
      assign xprod_lane_noise[lane] = xprod_noise_update;
      assign xprod_lane_sat[lane] = (xprod_window_update && (xprod_p_over || xprod_e_over)) ||
          (xprod_noise_update && xprod_e_over);

      // taps of this lane in tap order
      for (group = 0; group < ENTRIES; group = group + 1) begin : g_entry
        assign xprod_sums[SUMS_W*(lane+MULS*group)+:SUMS_W] = xprod_ring[SUMS_W*group+:SUMS_W];
      end
    end
  endgenerate

  // noise sums, N_A(0..3) then N_B(0..3)
  genvar noise;
  generate
    for (noise = 0; noise < AOA_NOISE_TAPS; noise = noise + 1) begin : g_noise
      localparam LANE = noise % MULS;
      localparam integer ROUND_INDEX = noise / MULS;
      localparam [COUNT_W-1:0] ROUND = ROUND_INDEX[COUNT_W-1:0];
      reg [AOA_SUM_W-1:0] xprod_noise_a;
      reg [AOA_SUM_W-1:0] xprod_noise_b;

      always @(posedge clk) begin
        if (xprod_lane_noise[LANE] && (xprod_group_s7 == ROUND)) begin
          xprod_noise_a <= xprod_lane_new_e_a[AOA_SUM_W*LANE+:AOA_SUM_W];
          xprod_noise_b <= xprod_lane_new_e_b[AOA_SUM_W*LANE+:AOA_SUM_W];
        end
      end

      assign xprod_noise_sums[AOA_SUM_W*noise+:AOA_SUM_W] = xprod_noise_a;
      assign xprod_noise_sums[AOA_SUM_W*(AOA_NOISE_TAPS+noise)+:AOA_SUM_W] = xprod_noise_b;
    end
  endgenerate

  // frame flags
  assign xprod_done_now = xprod_period_end_s7 && xprod_last && xprod_frame && !xprod_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_xprod_done <= 1'b0;
      aoa_xprod_sat  <= 1'b0;
    end else begin
      aoa_xprod_done <= xprod_done_now;
      if (xprod_start && xprod_first) aoa_xprod_sat <= 1'b0;
      else if (|xprod_lane_sat) aoa_xprod_sat <= 1'b1;
    end
  end

  // noise floor
  // We add the eight noise sums one a cycle once the last noise tap of a
  // period is in, which ends long before the window taps do.
  reg xprod_floor_run;
  reg [2:0] xprod_floor_index;
  reg [FLOOR_SUM_W-1:0] xprod_floor_sum;
  wire [FLOOR_SUM_W-1:0] xprod_floor_next;
  wire [AOA_SUM_W-1:0] xprod_floor_term = xprod_noise_sums[AOA_SUM_W*xprod_floor_index+:AOA_SUM_W];

  sfu_acq_add #(
      .WIDTH(FLOOR_SUM_W)
  ) u_floor (
      .acq_add_a(xprod_floor_sum),
      .acq_add_b({3'd0, xprod_floor_term}),
      .acq_add_carry(1'b0),
      .acq_add_sum(xprod_floor_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xprod_floor_run   <= 1'b0;
      xprod_floor_index <= 3'd0;
    end else begin
      if (xprod_noise_end_s7) xprod_floor_run <= 1'b1;
      else if (xprod_floor_index == 3'd7) xprod_floor_run <= 1'b0;
      if (xprod_floor_run) xprod_floor_index <= xprod_floor_index + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (xprod_noise_end_s7) xprod_floor_sum <= {FLOOR_SUM_W{1'b0}};
    else if (xprod_floor_run) xprod_floor_sum <= xprod_floor_next;
    if (xprod_floor_run && (xprod_floor_index == 3'd7))
      aoa_xprod_noise <= xprod_floor_next[FLOOR_SUM_W-1:2];
  end

  // read port
  reg [SUMS_W-1:0] xprod_read;
  integer tap;

  always @(*) begin
    xprod_read = {SUMS_W{1'b0}};
    for (tap = 0; tap < WINDOW; tap = tap + 1) begin
      if (aoa_angle_rd_tap == tap[AOA_TAP_INDEX_W-1:0])
        xprod_read = xprod_read | xprod_sums[SUMS_W*tap+:SUMS_W];
    end
  end

  always @(posedge clk) begin
    aoa_xprod_rd_p_re <= xprod_read[0+:AOA_SUM_W];
    aoa_xprod_rd_p_im <= xprod_read[AOA_SUM_W+:AOA_SUM_W];
    aoa_xprod_rd_e_a  <= xprod_read[2*AOA_SUM_W+:AOA_SUM_W];
    aoa_xprod_rd_e_b  <= xprod_read[3*AOA_SUM_W+:AOA_SUM_W];
  end

endmodule
