// Tracker filter loop and predictor.
// An issued operation carries the controller state read at issue. We form
// the innovation e in one multiply-add, the new range and rate from e in two
// more, and write back from L9, so the same controller can issue again ten
// cycles after its last update. A shared tail then extrapolates the range
// to the presentation time and formats the result trk_loop_entry_s14 at L15.

module sfu_trk_loop #(
    parameter CTRL_COUNT = 8
) (
    clk,
    rst_n,

    // issue
    trk_loop_issue,
    trk_loop_kind,
    trk_loop_ctrl,
    trk_loop_tag,
    trk_loop_status,
    trk_loop_tof,
    trk_loop_z_next,
    trk_loop_time,
    trk_loop_dt,
    trk_loop_dtp,
    trk_loop_gain,
    trk_loop_reinit,
    trk_loop_alpha,
    trk_loop_state_valid,
    trk_loop_state_r,
    trk_loop_state_v,
    trk_loop_state_t,

    // interlock and write back
    trk_loop_update_mask,
    trk_loop_active,
    trk_loop_wb_valid,
    trk_loop_wb_ctrl,
    trk_loop_wb_force,
    trk_loop_wb_r,
    trk_loop_wb_v,
    trk_loop_wb_t,

    // result
    trk_result_valid,
    trk_result_entry
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_trk.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // issue
  input wire trk_loop_issue;
  input wire [TRK_KIND_W-1:0] trk_loop_kind;
  input wire [CTRL_ID_W-1:0] trk_loop_ctrl;
  input wire [TAG_W-1:0] trk_loop_tag;
  input wire [RES_STATUS_W-1:0] trk_loop_status;
  input wire [TOF_W-1:0] trk_loop_tof;
  input wire [RANGE_W-1:0] trk_loop_z_next;
  input wire [TIME_W-1:0] trk_loop_time;
  input wire [TIME_W-1:0] trk_loop_dt;
  input wire [TIME_W-1:0] trk_loop_dtp;
  input wire [TRK_GAIN_Q_W-1:0] trk_loop_gain;
  input wire trk_loop_reinit;
  input wire [TRK_GAIN_W-1:0] trk_loop_alpha;
  input wire trk_loop_state_valid;
  input wire [RANGE_W-1:0] trk_loop_state_r;
  input wire [RATE_W-1:0] trk_loop_state_v;
  input wire [TIME_W-1:0] trk_loop_state_t;

  // interlock and write back
  output wire [CTRL_COUNT-1:0] trk_loop_update_mask;
  output wire trk_loop_active;
  output wire trk_loop_wb_valid;
  output wire [CTRL_ID_W-1:0] trk_loop_wb_ctrl;
  input wire trk_loop_wb_force;
  output wire [RANGE_W-1:0] trk_loop_wb_r;
  output wire [RATE_W-1:0] trk_loop_wb_v;
  output wire [TIME_W-1:0] trk_loop_wb_t;

  // result
  output reg trk_result_valid;
  output reg [ENTRY_W-1:0] trk_result_entry;

  localparam [RANGE_W-1:0] RANGE_MAX = {1'b0, {(RANGE_W - 1) {1'b1}}};
  localparam [RANGE_W-1:0] RANGE_MIN = {1'b1, {(RANGE_W - 1) {1'b0}}};
  localparam TAIL_FIRST = TRK_LOOP_LAST + 1;

  // Saturate a signed value to RANGE_W bits.
  function [RANGE_W-1:0] saturate;
    input [TRK_V_SUM_W-1:0] value;
    input integer top;
    integer b;
    reg same;
    begin
      same = 1'b1;
      for (b = RANGE_W; b < TRK_V_SUM_W; b = b + 1) begin
        if (b <= top && value[b] != value[RANGE_W-1]) same = 1'b0;
      end
      if (same) saturate = value[RANGE_W-1:0];
      else saturate = value[top] ? RANGE_MIN : RANGE_MAX;
    end
  endfunction

  // per-stage operation fields
  reg [TRK_STAGES:1] trk_loop_valid;
  reg [TRK_KIND_W-1:0] trk_loop_kind_s[1:TRK_STAGES];
  reg [CTRL_ID_W-1:0] trk_loop_ctrl_s[1:TRK_STAGES];
  reg [TAG_W-1:0] trk_loop_tag_s[1:TRK_STAGES];
  reg [RES_STATUS_W-1:0] trk_loop_status_s[1:TRK_STAGES];
  reg [TOF_W-1:0] trk_loop_tof_s[1:TRK_STAGES];
  reg [TIME_W-1:0] trk_loop_time_s[1:TRK_STAGES];
  reg [TRK_STAGES:1] trk_loop_reinit_s;
  reg [TRK_STAGES:1] trk_loop_state_valid_s;
  reg [RANGE_W-1:0] trk_loop_r_s[1:TRK_STAGES];
  reg [RATE_W-1:0] trk_loop_v_s[1:TRK_STAGES];
  reg [TIME_W-1:0] trk_loop_dtp_s[1:TRK_STAGES];
  reg [TRK_GAIN_Q_W-1:0] trk_loop_gain_s[1:4];
  reg [TRK_GAIN_W-1:0] trk_loop_alpha_s[1:4];
  reg [TIME_W-1:0] trk_loop_dt_s1;

  // Three copies of every product operand, each serving a third of the
  // digit products, because a single register missed the clock behind that
  // fan-out. The attribute keeps synthesis from merging the copies, and v
  // is stored inverted for the innovation.
  (* keep *) reg [3*RATE_W-1:0] trk_loop_v_inv_s1;
  (* keep *) reg [3*TIME_W-1:0] trk_loop_dt_copy_s1;
  (* keep *) reg [3*TRK_GAIN_W-1:0] trk_loop_alpha_copy_s5;
  (* keep *) reg [3*TRK_GAIN_Q_W-1:0] trk_loop_gain_copy_s5;
  (* keep *) reg [3*RATE_W-1:0] trk_loop_v_copy_s10;
  (* keep *) reg [3*TIME_W-1:0] trk_loop_dtp_copy_s10;
  reg [RANGE_W-1:0] trk_loop_z_next_s1;
  reg [TIME_W-1:0] trk_loop_t_s1;

  wire [TIME_W-1:0] trk_loop_pred_dtp_s3;
  // The low 32 bits of the innovation sum are the fraction that is floored.
  // Five copies of the sum split the fan-out of e over the next two products.
  // verilator lint_off UNUSEDSIGNAL
  wire [5*TRK_E_SUM_W-1:0] trk_loop_e_sum_s5;
  // verilator lint_on UNUSEDSIGNAL
  wire [TRK_R_SUM_W-1:0] trk_loop_r_sum_s9;
  wire [TRK_V_SUM_W-1:0] trk_loop_v_sum_s9;
  wire [TRK_P_SUM_W-1:0] trk_loop_p_sum_s14;
  wire [TRK_ERROR_W-1:0] trk_loop_e_s5[0:4];
  wire [RANGE_W-1:0] trk_loop_z_s5 = {
    {(RANGE_W - TOF_W) {trk_loop_tof_s[5][TOF_W-1]}}, trk_loop_tof_s[5]
  };
  wire [RANGE_W-1:0] trk_loop_z_s9 = {
    {(RANGE_W - TOF_W) {trk_loop_tof_s[9][TOF_W-1]}}, trk_loop_tof_s[9]
  };

  integer s;
  integer c;

  genvar e;
  generate
    for (e = 0; e < 5; e = e + 1) begin : g_error_copy
      assign trk_loop_e_s5[e] = trk_loop_e_sum_s5[e*TRK_E_SUM_W+RANGE_W+:TRK_ERROR_W];
    end
  endgenerate

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_loop_valid <= {TRK_STAGES{1'b0}};
    end else begin
      trk_loop_valid <= {trk_loop_valid[TRK_STAGES-1:1], trk_loop_issue};
    end
  end

  // operation fields down the pipeline
  always @(posedge clk) begin
    trk_loop_kind_s[1] <= trk_loop_kind;
    trk_loop_ctrl_s[1] <= trk_loop_ctrl;
    trk_loop_tag_s[1] <= trk_loop_tag;
    trk_loop_status_s[1] <= trk_loop_status;
    trk_loop_tof_s[1] <= trk_loop_tof;
    trk_loop_time_s[1] <= trk_loop_time;
    trk_loop_reinit_s[1] <= trk_loop_reinit;
    trk_loop_state_valid_s[1] <= trk_loop_state_valid;
    trk_loop_r_s[1] <= trk_loop_state_r;
    trk_loop_v_s[1] <= trk_loop_state_v;
    trk_loop_dtp_s[1] <= trk_loop_dtp;
    trk_loop_gain_s[1] <= trk_loop_gain;
    trk_loop_alpha_s[1] <= trk_loop_alpha;
    trk_loop_dt_s1 <= trk_loop_dt;
    trk_loop_v_inv_s1 <= ~{3{trk_loop_state_v}};
    trk_loop_dt_copy_s1 <= {3{trk_loop_dt}};
    trk_loop_z_next_s1 <= trk_loop_z_next;
    trk_loop_t_s1 <= trk_loop_state_t;

    for (s = 2; s <= TRK_STAGES; s = s + 1) begin
      trk_loop_kind_s[s] <= trk_loop_kind_s[s-1];
      trk_loop_ctrl_s[s] <= trk_loop_ctrl_s[s-1];
      trk_loop_tag_s[s] <= trk_loop_tag_s[s-1];
      trk_loop_status_s[s] <= trk_loop_status_s[s-1];
      trk_loop_tof_s[s] <= trk_loop_tof_s[s-1];
      trk_loop_time_s[s] <= trk_loop_time_s[s-1];
      trk_loop_reinit_s[s] <= trk_loop_reinit_s[s-1];
      trk_loop_state_valid_s[s] <= trk_loop_state_valid_s[s-1];
      trk_loop_r_s[s] <= trk_loop_r_s[s-1];
      trk_loop_v_s[s] <= trk_loop_v_s[s-1];
      trk_loop_dtp_s[s] <= trk_loop_dtp_s[s-1];
    end
    for (s = 2; s <= 4; s = s + 1) begin
      trk_loop_gain_s[s]  <= trk_loop_gain_s[s-1];
      trk_loop_alpha_s[s] <= trk_loop_alpha_s[s-1];
    end
    trk_loop_alpha_copy_s5 <= {3{trk_loop_alpha_s[4]}};
    trk_loop_gain_copy_s5  <= {3{trk_loop_gain_s[4]}};

    // a prediction uses its own time since the last update
    if (trk_loop_kind_s[3] == TRK_KIND_PREDICT) begin
      trk_loop_dtp_s[4] <= trk_loop_pred_dtp_s3;
    end

    // range and rate leaving the loop
    trk_loop_v_copy_s10   <= {3{trk_loop_v_s[TRK_LOOP_LAST]}};
    trk_loop_dtp_copy_s10 <= {3{trk_loop_dtp_s[TRK_LOOP_LAST]}};
    if (trk_loop_kind_s[TRK_LOOP_LAST] == TRK_KIND_UPDATE) begin
      trk_loop_r_s[TAIL_FIRST] <= trk_loop_wb_r;
      trk_loop_v_s[TAIL_FIRST] <= trk_loop_wb_v;
      trk_loop_v_copy_s10 <= {3{trk_loop_wb_v}};
    end
  end

  // prediction interval
  sfu_rng_add #(
      .WIDTH(TIME_W)
  ) u_pred_dtp (
      .clk(clk),
      .rng_add_a(trk_loop_time_s[1]),
      .rng_add_b(~trk_loop_t_s1),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(trk_loop_pred_dtp_s3)
  );

  // e = z - (r + asr(v*dt, 32)), formed as the ceiling of
  // (z*2^32 - r*2^32 - v*dt) / 2^32 with ~v*dt + dt = -v*dt and
  // {~r, ones} = -r*2^32 - 1, so that the top bits of the sum are e.
  sfu_rng_mac #(
      .A_W(RATE_W),
      .B_W(TIME_W),
      .ADDENDS(3),
      .WIDTH(TRK_E_SUM_W),
      .DIGIT_W(TRK_PRODUCT_DIGIT_W),
      .COPIES(3),
      .SUM_COPIES(5)
  ) u_error (
      .clk(clk),
      .rng_mac_a(trk_loop_v_inv_s1),
      .rng_mac_b(trk_loop_dt_copy_s1),
      .rng_mac_addends({
        {{(TRK_E_SUM_W - TIME_W) {trk_loop_dt_s1[TIME_W-1]}}, trk_loop_dt_s1},
        {
          {(TRK_E_SUM_W - 2 * RANGE_W) {~trk_loop_r_s[1][RANGE_W-1]}},
          ~trk_loop_r_s[1],
          {RANGE_W{1'b1}}
        },
        {
          {(TRK_E_SUM_W - 2 * RANGE_W) {trk_loop_z_next_s1[RANGE_W-1]}},
          trk_loop_z_next_s1,
          {RANGE_W{1'b0}}
        }
      }),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(trk_loop_e_sum_s5)
  );

  // r' = z + asr((alpha - 2^16) * e, 16), the same as rp + asr(alpha*e, 16)
  sfu_rng_mac #(
      .A_W(TRK_GAIN_W + 1),
      .B_W(TRK_ERROR_W),
      .ADDENDS(1),
      .WIDTH(TRK_R_SUM_W),
      .DIGIT_W(TRK_PRODUCT_DIGIT_W),
      .COPIES(3)
  ) u_range (
      .clk(clk),
      .rng_mac_a({
        1'b1,
        trk_loop_alpha_copy_s5[2*TRK_GAIN_W+:TRK_GAIN_W],
        1'b1,
        trk_loop_alpha_copy_s5[TRK_GAIN_W+:TRK_GAIN_W],
        1'b1,
        trk_loop_alpha_copy_s5[0+:TRK_GAIN_W]
      }),
      .rng_mac_b({trk_loop_e_s5[1], trk_loop_e_s5[1], trk_loop_e_s5[0]}),
      .rng_mac_addends({
        {(TRK_R_SUM_W - RANGE_W - TRK_GAIN_W) {trk_loop_z_s5[RANGE_W-1]}},
        trk_loop_z_s5,
        {TRK_GAIN_W{1'b0}}
      }),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(trk_loop_r_sum_s9)
  );

  // v' = v + asr(gain * e, 24)
  sfu_rng_mac #(
      .A_W(TRK_GAIN_Q_W + 1),
      .B_W(TRK_ERROR_W),
      .ADDENDS(1),
      .WIDTH(TRK_V_SUM_W),
      .DIGIT_W(TRK_PRODUCT_DIGIT_W),
      .COPIES(3)
  ) u_rate (
      .clk(clk),
      .rng_mac_a({
        1'b0,
        trk_loop_gain_copy_s5[2*TRK_GAIN_Q_W+:TRK_GAIN_Q_W],
        1'b0,
        trk_loop_gain_copy_s5[TRK_GAIN_Q_W+:TRK_GAIN_Q_W],
        1'b0,
        trk_loop_gain_copy_s5[0+:TRK_GAIN_Q_W]
      }),
      .rng_mac_b({trk_loop_e_s5[4], trk_loop_e_s5[3], trk_loop_e_s5[2]}),
      .rng_mac_addends({
        {(TRK_V_SUM_W - RATE_W - 24) {trk_loop_v_s[5][RATE_W-1]}}, trk_loop_v_s[5], 24'd0
      }),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(trk_loop_v_sum_s9)
  );

  // write back
  assign trk_loop_wb_valid = trk_loop_valid[TRK_LOOP_LAST] && trk_loop_kind_s[TRK_LOOP_LAST] == TRK_KIND_UPDATE;
  assign trk_loop_wb_ctrl = trk_loop_ctrl_s[TRK_LOOP_LAST];
  assign trk_loop_wb_t = trk_loop_time_s[TRK_LOOP_LAST];
  assign trk_loop_wb_r = (trk_loop_reinit_s[TRK_LOOP_LAST] || trk_loop_wb_force) ? trk_loop_z_s9 : saturate(
      {{(TRK_V_SUM_W - TRK_R_SUM_W) {trk_loop_r_sum_s9[TRK_R_SUM_W-1]}}, trk_loop_r_sum_s9} >> 16,
      TRK_R_SUM_W - 17
  );
  assign trk_loop_wb_v = (trk_loop_reinit_s[TRK_LOOP_LAST] || trk_loop_wb_force) ? {RATE_W{1'b0}} : saturate(
      trk_loop_v_sum_s9 >> 24, TRK_V_SUM_W - 25
  );

  // interlock
  reg [CTRL_COUNT-1:0] trk_loop_updating;
  always @(*) begin
    trk_loop_updating = {CTRL_COUNT{1'b0}};
    for (s = 1; s <= TRK_LOOP_LAST; s = s + 1) begin
      for (c = 0; c < CTRL_COUNT; c = c + 1) begin
        if (trk_loop_valid[s] && trk_loop_kind_s[s] == TRK_KIND_UPDATE && trk_loop_ctrl_s[s] == c[CTRL_ID_W-1:0]) begin
          trk_loop_updating[c] = 1'b1;
        end
      end
    end
  end
  assign trk_loop_update_mask = trk_loop_updating;
  assign trk_loop_active = |trk_loop_valid;

  // pr = sat32(r + asr(v * dtp, 32))
  sfu_rng_mac #(
      .A_W(RATE_W),
      .B_W(TIME_W),
      .ADDENDS(1),
      .WIDTH(TRK_P_SUM_W),
      .DIGIT_W(TRK_PRODUCT_DIGIT_W),
      .COPIES(3)
  ) u_predict (
      .clk(clk),
      .rng_mac_a(trk_loop_v_copy_s10),
      .rng_mac_b(trk_loop_dtp_copy_s10),
      .rng_mac_addends({
        {(TRK_P_SUM_W - 2 * RANGE_W) {trk_loop_r_s[TAIL_FIRST][RANGE_W-1]}},
        trk_loop_r_s[TAIL_FIRST],
        {RANGE_W{1'b0}}
      }),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(trk_loop_p_sum_s14)
  );

  // result trk_loop_entry_s14
  localparam LAST = TRK_STAGES;
  wire [RANGE_W-1:0] trk_loop_predicted_s14 = saturate(
      {{(TRK_V_SUM_W - TRK_P_SUM_W) {trk_loop_p_sum_s14[TRK_P_SUM_W-1]}}, trk_loop_p_sum_s14} >> 32,
      TRK_P_SUM_W - 33
  );
  wire trk_loop_predict_s14 = trk_loop_kind_s[LAST] == TRK_KIND_PREDICT;
  wire trk_loop_ok_s14 = trk_loop_kind_s[LAST] == TRK_KIND_UPDATE || (trk_loop_predict_s14 && trk_loop_state_valid_s[LAST]);
  reg [ENTRY_W-1:0] trk_loop_entry_s14;

  always @(*) begin
    trk_loop_entry_s14 = {ENTRY_W{1'b0}};
    trk_loop_entry_s14[ENTRY_TYPE_LSB+:RES_TYPE_W] = trk_loop_predict_s14 ? RES_TYPE_PREDICT : RES_TYPE_RANGE;
    trk_loop_entry_s14[ENTRY_CTRL_LSB+:CTRL_ID_W] = trk_loop_ctrl_s[LAST];
    trk_loop_entry_s14[ENTRY_TIME_LSB+:TIME_W] = trk_loop_time_s[LAST];
    if (trk_loop_predict_s14) begin
      trk_loop_entry_s14[ENTRY_STATUS_LSB+:RES_STATUS_W] = trk_loop_state_valid_s[LAST] ? ST_OK : ST_TRK_NO_STATE;
      if (trk_loop_ok_s14) begin
        trk_loop_entry_s14[ENTRY_VALUE24_LSB+:TOF_W] = trk_loop_v_s[LAST][RATE_W-1:RATE_W-TOF_W];
      end
    end else begin
      trk_loop_entry_s14[ENTRY_STATUS_LSB+:RES_STATUS_W] = trk_loop_status_s[LAST];
      trk_loop_entry_s14[ENTRY_TAG_LSB+:TAG_W] = trk_loop_tag_s[LAST];
      if (trk_loop_ok_s14) begin
        trk_loop_entry_s14[ENTRY_VALUE24_LSB+:TOF_W] = trk_loop_tof_s[LAST];
      end
    end
    if (trk_loop_ok_s14) begin
      trk_loop_entry_s14[ENTRY_VALUE32_LSB+:RANGE_W] = trk_loop_predicted_s14;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_result_valid <= 1'b0;
    end else begin
      trk_result_valid <= trk_loop_valid[LAST];
    end
  end

  always @(posedge clk) begin
    trk_result_entry <= trk_loop_entry_s14;
  end

endmodule
