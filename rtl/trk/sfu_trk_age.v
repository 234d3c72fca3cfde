// Tracker state aging.
// We read one controller per cycle in rotation, compute the age of its
// state against the system time and invalidate it when the age is negative
// or over the dt limit. A controller with an update in flight, or written
// since its time was read, is left alone until the next round.

module sfu_trk_age #(
    parameter CTRL_COUNT = 8,
    parameter INDEX_W = 3
) (
    clk,
    rst_n,
    sys_time,
    cfg_trk_dt_limit,
    trk_age_state_valid,
    trk_age_ptr,
    trk_age_state_t,
    trk_age_hold,
    trk_age_wb_valid,
    trk_age_wb_ctrl,
    trk_age_kill
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_trk.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] sys_time;
  input wire [DT_LIMIT_W-1:0] cfg_trk_dt_limit;
  input wire [CTRL_COUNT-1:0] trk_age_state_valid;
  output reg [INDEX_W-1:0] trk_age_ptr;
  input wire [TIME_W-1:0] trk_age_state_t;
  input wire [CTRL_COUNT-1:0] trk_age_hold;
  input wire trk_age_wb_valid;
  input wire [INDEX_W-1:0] trk_age_wb_ctrl;
  output reg [CTRL_COUNT-1:0] trk_age_kill;

  localparam AGE_STAGES = 5;
  localparam DT_LIMIT_SHIFT = 7;
  localparam integer LAST_CTRL_INDEX = CTRL_COUNT - 1;
  localparam [INDEX_W-1:0] LAST_CTRL = LAST_CTRL_INDEX[INDEX_W-1:0];

  // One-hot controller select, so that no read passes the last controller.
  function [CTRL_COUNT-1:0] ctrl_select;
    input [INDEX_W-1:0] index;
    integer i;
    begin
      for (i = 0; i < CTRL_COUNT; i = i + 1) ctrl_select[i] = index == i[INDEX_W-1:0];
    end
  endfunction

  reg [AGE_STAGES:1] trk_age_valid;
  reg [INDEX_W-1:0] trk_age_ctrl[1:AGE_STAGES];
  reg [AGE_STAGES:1] trk_age_touched;
  reg [TIME_W-1:0] trk_age_now_s1;
  reg [TIME_W-1:0] trk_age_t_s1;
  reg trk_age_negative_s4;
  reg trk_age_negative_s5;
  wire [INDEX_W-1:0] trk_age_index = trk_age_ctrl[AGE_STAGES];
  wire [CTRL_COUNT-1:0] trk_age_ptr_select = ctrl_select(trk_age_ptr);
  wire [CTRL_COUNT-1:0] trk_age_index_select = ctrl_select(trk_age_index);
  wire [TIME_W-1:0] trk_age_s3;
  wire [TRK_LIMIT_W-1:0] trk_age_excess_s5;

  integer s;
  integer c;

  // rotation and stage control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_age_ptr <= {INDEX_W{1'b0}};
      trk_age_valid <= {AGE_STAGES{1'b0}};
      trk_age_touched <= {AGE_STAGES{1'b0}};
    end else begin
      trk_age_ptr <= (trk_age_ptr == LAST_CTRL) ? {INDEX_W{1'b0}} : trk_age_ptr + 1'b1;
      trk_age_valid <= {trk_age_valid[AGE_STAGES-1:1], |(trk_age_state_valid & trk_age_ptr_select)};
      trk_age_touched[1] <= trk_age_wb_valid && trk_age_wb_ctrl == trk_age_ptr;
      for (s = 2; s <= AGE_STAGES; s = s + 1) begin
        trk_age_touched[s] <= trk_age_touched[s-1] || (trk_age_wb_valid && trk_age_wb_ctrl == trk_age_ctrl[s-1]);
      end
    end
  end

  always @(posedge clk) begin
    trk_age_ctrl[1] <= trk_age_ptr;
    for (s = 2; s <= AGE_STAGES; s = s + 1) trk_age_ctrl[s] <= trk_age_ctrl[s-1];
    trk_age_now_s1 <= sys_time;
    trk_age_t_s1 <= trk_age_state_t;
    trk_age_negative_s4 <= trk_age_s3[TIME_W-1];
    trk_age_negative_s5 <= trk_age_negative_s4;
  end

  // age of the state
  sfu_rng_add #(
      .WIDTH(TIME_W)
  ) u_age (
      .clk(clk),
      .rng_add_a(trk_age_now_s1),
      .rng_add_b(~trk_age_t_s1),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(trk_age_s3)
  );

  // age - limit * 128 - 1 is not negative when the age is over the limit
  sfu_rng_add #(
      .WIDTH(TRK_LIMIT_W)
  ) u_age_limit (
      .clk(clk),
      .rng_add_a({{(TRK_LIMIT_W - TIME_W) {trk_age_s3[TIME_W-1]}}, trk_age_s3}),
      .rng_add_b(~{{(TRK_LIMIT_W - DT_LIMIT_W - DT_LIMIT_SHIFT) {1'b0}}, cfg_trk_dt_limit, {DT_LIMIT_SHIFT{1'b0}}}),
      .rng_add_carry_in(1'b0),
      .rng_add_sum(trk_age_excess_s5)
  );

  // invalidate
  wire trk_age_expired = trk_age_valid[AGE_STAGES] && !trk_age_touched[AGE_STAGES] &&
      (trk_age_negative_s5 || !trk_age_excess_s5[TRK_LIMIT_W-1]);
  wire trk_age_blocked = |(trk_age_hold & trk_age_index_select) || (trk_age_wb_valid && trk_age_wb_ctrl == trk_age_index);

  always @(*) begin
    trk_age_kill = {CTRL_COUNT{1'b0}};
    for (c = 0; c < CTRL_COUNT; c = c + 1) begin
      if (trk_age_expired && !trk_age_blocked && trk_age_index == c[INDEX_W-1:0])
        trk_age_kill[c] = 1'b1;
    end
  end

endmodule
