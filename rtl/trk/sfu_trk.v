// Tracker and predictor, a range and rate filter per controller.
// A front stage keeps its own copy of each controller's last measurement
// time, so we decide on reinitialization and queue the rate-gain division
// for the divider pool as soon as a command arrives. Commands wait in
// TRK_SLOTS slots and issue in order into the filter loop, which holds only
// the multiply-adds. A command whose controller is still in the loop waits.

module sfu_trk #(
    parameter CTRL_COUNT = 8
) (
    clk,
    rst_n,
    sys_time,

    // configuration
    cfg_trk_alpha,
    cfg_trk_beta,
    cfg_trk_dt_limit,
    host_trk_clear,

    // from the ranging unit
    rng_out_valid,
    trk_in_ready,
    rng_out_type,
    rng_out_status,
    rng_out_ctrl,
    rng_out_mask,
    rng_out_tag,
    rng_out_tof,
    rng_out_tk,
    rng_out_tp,

    // results
    trk_result_valid,
    trk_result_entry,
    trk_busy
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_trk.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] sys_time;

  // configuration
  input wire [TRK_GAIN_W-1:0] cfg_trk_alpha;
  input wire [TRK_GAIN_W-1:0] cfg_trk_beta;
  input wire [DT_LIMIT_W-1:0] cfg_trk_dt_limit;
  input wire [CTRL_COUNT-1:0] host_trk_clear;

  // from the ranging unit
  input wire rng_out_valid;
  output wire trk_in_ready;
  input wire rng_out_type;
  input wire [RES_STATUS_W-1:0] rng_out_status;
  input wire [CTRL_ID_W-1:0] rng_out_ctrl;
  input wire [CTRL_COUNT-1:0] rng_out_mask;
  input wire [TAG_W-1:0] rng_out_tag;
  input wire [TOF_W-1:0] rng_out_tof;
  input wire [TIME_W-1:0] rng_out_tk;
  input wire [TIME_W-1:0] rng_out_tp;

  // results
  output wire trk_result_valid;
  output wire [ENTRY_W-1:0] trk_result_entry;
  output wire trk_busy;

  localparam integer LAST_SLOT_INDEX = TRK_SLOTS - 1;
  localparam [TRK_SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[TRK_SLOT_W-1:0];
  localparam integer CTRL_COUNT_VALUE = CTRL_COUNT;
  localparam [CTRL_ID_W:0] CTRL_LIMIT = CTRL_COUNT_VALUE[CTRL_ID_W:0];
  localparam [TIME_W-1:0] GAIN_DT_MIN = RATE_GAIN_DT_MIN;
  localparam GAIN_DT_MIN_LOG2 = 16;
  localparam DT_LIMIT_SHIFT = 7;
  localparam FRONT_STAGES = 5;

  // Keep a controller index inside the table, the value is unused otherwise.
  function [TRK_INDEX_W-1:0] table_index;
    input [CTRL_ID_W-1:0] ctrl;
    begin
      table_index = ({1'b0, ctrl} < CTRL_LIMIT) ? ctrl[TRK_INDEX_W-1:0] : {TRK_INDEX_W{1'b0}};
    end
  endfunction

  // controller number of a table index
  function [CTRL_ID_W-1:0] ctrl_number;
    input [TRK_INDEX_W-1:0] index;
    begin
      ctrl_number = {CTRL_ID_W{1'b0}};
      ctrl_number[TRK_INDEX_W-1:0] = index;
    end
  endfunction

  // One-hot controller select, so that no read passes the last controller.
  function [CTRL_COUNT-1:0] ctrl_select;
    input [TRK_INDEX_W-1:0] index;
    integer i;
    begin
      for (i = 0; i < CTRL_COUNT; i = i + 1) ctrl_select[i] = index == i[TRK_INDEX_W-1:0];
    end
  endfunction

  // One-hot slot select, so that no read passes the last slot.
  function [TRK_SLOTS-1:0] slot_select;
    input [TRK_SLOT_W-1:0] slot;
    integer i;
    begin
      for (i = 0; i < TRK_SLOTS; i = i + 1) slot_select[i] = slot == i[TRK_SLOT_W-1:0];
    end
  endfunction

  // controller tables
  reg [CTRL_COUNT-1:0] trk_copy_valid;
  reg [TIME_W-1:0] trk_copy_time[0:CTRL_COUNT-1];
  reg [CTRL_COUNT-1:0] trk_state_valid;
  reg [RANGE_W-1:0] trk_state_r[0:CTRL_COUNT-1];
  reg [RATE_W-1:0] trk_state_v[0:CTRL_COUNT-1];
  reg [TIME_W-1:0] trk_state_t[0:CTRL_COUNT-1];
  reg [TRK_COUNT_W-1:0] trk_in_flight[0:CTRL_COUNT-1];
  reg [TRK_COUNT_W-1:0] trk_force[0:CTRL_COUNT-1];

  // slots
  reg trk_running;
  reg [TRK_SLOTS-1:0] trk_slot_busy;
  reg [TRK_SLOTS-1:0] trk_slot_done;
  reg [TRK_SLOTS-1:0] trk_slot_dividing;
  reg [TRK_SLOTS-1:0] trk_slot_reinit;
  reg trk_slot_type[0:TRK_SLOTS-1];
  reg [RES_STATUS_W-1:0] trk_slot_status[0:TRK_SLOTS-1];
  reg [CTRL_ID_W-1:0] trk_slot_ctrl[0:TRK_SLOTS-1];
  reg [CTRL_COUNT-1:0] trk_slot_mask[0:TRK_SLOTS-1];
  reg [TAG_W-1:0] trk_slot_tag[0:TRK_SLOTS-1];
  reg [TOF_W-1:0] trk_slot_tof[0:TRK_SLOTS-1];
  reg [RANGE_W-1:0] trk_slot_z_next[0:TRK_SLOTS-1];
  reg [TIME_W-1:0] trk_slot_tk[0:TRK_SLOTS-1];
  reg [TIME_W-1:0] trk_slot_tp[0:TRK_SLOTS-1];
  reg [TIME_W-1:0] trk_slot_dt[0:TRK_SLOTS-1];
  reg [TIME_W-1:0] trk_slot_dtp[0:TRK_SLOTS-1];
  reg [TRK_GAIN_Q_W-1:0] trk_slot_gain[0:TRK_SLOTS-1];
  reg [TRK_SLOTS-1:0] trk_slot_pending;
  reg [TRK_SLOTS-1:0] trk_slot_small;
  reg [TRK_SLOT_W-1:0] trk_accept_ptr;
  reg [TRK_SLOT_W-1:0] trk_issue_ptr;

  // divider pool
  reg [TRK_SLOT_W-1:0] trk_div_ptr;
  wire trk_div_start;
  wire trk_div_ready;
  reg [TIME_W-1:0] trk_div_dt;
  reg trk_div_small;
  wire [TIME_W-1:0] trk_div_divisor;
  wire trk_div_done;
  wire [TRK_SLOT_W-1:0] trk_div_slot;
  wire [TRK_GAIN_Q_W-1:0] trk_div_quotient;
  // The quotient never overflows because beta < 2^16 <= divisor.
  // verilator lint_off UNUSEDSIGNAL
  wire trk_div_overflow;
  // verilator lint_on UNUSEDSIGNAL

  // front stage
  reg [FRONT_STAGES:1] trk_front_valid;
  reg [TRK_SLOT_W-1:0] trk_front_slot[1:FRONT_STAGES];
  reg [FRONT_STAGES:1] trk_front_update;
  reg [FRONT_STAGES:1] trk_front_copy_valid;
  reg [TIME_W-1:0] trk_copy_time_s1;
  reg [TIME_W-1:0] trk_tk_s1;
  reg [TIME_W-1:0] trk_tp_s1;
  reg [TOF_W-1:0] trk_tof_s1;
  reg trk_dt_nonpositive_s4;
  reg trk_dt_nonpositive_s5;
  reg [TIME_W-1:0] trk_dt_s4;
  reg [TIME_W-1:0] trk_dt_s5;
  reg [TIME_W-1:0] trk_dtp_s4;
  reg [TIME_W-1:0] trk_dtp_s5;
  wire [TIME_W-1:0] trk_dt_s3;
  wire [TIME_W-1:0] trk_dtp_s3;
  wire [TRK_LIMIT_W-1:0] trk_margin_s5;

  // issue
  reg trk_issue_active;
  reg [CTRL_COUNT-1:0] trk_issue_mask;
  reg [TRK_KIND_W-1:0] trk_issue_kind;
  reg [CTRL_ID_W-1:0] trk_issue_ctrl;
  reg trk_issue_fire;
  reg trk_issue_free;
  reg [CTRL_COUNT-1:0] trk_issue_remaining;
  reg [CTRL_COUNT-1:0] trk_issue_remaining_next;
  reg trk_issue_pick_any;
  reg [TRK_INDEX_W-1:0] trk_issue_pick;

  // loop interface
  wire [CTRL_COUNT-1:0] trk_loop_update_mask;
  wire trk_loop_active;
  wire trk_loop_wb_valid;
  wire [CTRL_ID_W-1:0] trk_loop_wb_ctrl;
  wire [RANGE_W-1:0] trk_loop_wb_r;
  wire [RATE_W-1:0] trk_loop_wb_v;
  wire [TIME_W-1:0] trk_loop_wb_t;
  wire trk_loop_wb_force;

  // aging
  wire [TRK_INDEX_W-1:0] trk_age_ptr;
  wire [CTRL_COUNT-1:0] trk_age_kill;
  reg [CTRL_COUNT-1:0] trk_age_hold;

  // controller table reads
  reg [TIME_W-1:0] trk_in_copy_time;
  reg [RANGE_W-1:0] trk_issue_state_r;
  reg [RATE_W-1:0] trk_issue_state_v;
  reg [TIME_W-1:0] trk_issue_state_t;
  reg trk_wb_force;
  reg [TIME_W-1:0] trk_age_state_t;

  integer c;
  integer s;

  // accept
  wire trk_accept = rng_out_valid && trk_in_ready;
  wire [TRK_INDEX_W-1:0] trk_in_index = table_index(rng_out_ctrl);
  wire trk_in_update = rng_out_type == CMD_RANGE && rng_out_status == ST_OK &&
      {1'b0, rng_out_ctrl} < CTRL_LIMIT;
  wire [CTRL_COUNT-1:0] trk_in_select = ctrl_select(trk_in_index);
  wire trk_in_copy_valid = |(trk_copy_valid & ~host_trk_clear & trk_in_select);

  // ready stays low in reset and in the first cycle after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_running <= 1'b0;
    end else begin
      trk_running <= 1'b1;
    end
  end

  assign trk_in_ready = trk_running && !(|(trk_slot_busy & slot_select(trk_accept_ptr)));

  // slot pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_accept_ptr <= {TRK_SLOT_W{1'b0}};
      trk_issue_ptr  <= {TRK_SLOT_W{1'b0}};
    end else begin
      if (trk_accept) begin
        trk_accept_ptr <= (trk_accept_ptr == LAST_SLOT) ? {TRK_SLOT_W{1'b0}} : trk_accept_ptr + 1'b1;
      end
      if (trk_issue_free) begin
        trk_issue_ptr <= (trk_issue_ptr == LAST_SLOT) ? {TRK_SLOT_W{1'b0}} : trk_issue_ptr + 1'b1;
      end
    end
  end

  // Front copy of the last measurement time. A clear with updates in
  // flight keeps the copy, because the last of them reinitializes the
  // filter at exactly this time.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_copy_valid <= {CTRL_COUNT{1'b0}};
    end else begin
      for (c = 0; c < CTRL_COUNT; c = c + 1) begin
        if (trk_accept && trk_in_update && trk_in_index == c[TRK_INDEX_W-1:0]) begin
          trk_copy_valid[c] <= 1'b1;
        end else if ((host_trk_clear[c] && trk_in_flight[c] == 0) || trk_age_kill[c]) begin
          trk_copy_valid[c] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (trk_accept && trk_in_update) begin
      trk_copy_time[trk_in_index] <= rng_out_tk;
    end
  end

  // front stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_front_valid <= {FRONT_STAGES{1'b0}};
    end else begin
      trk_front_valid <= {trk_front_valid[FRONT_STAGES-1:1], trk_accept};
    end
  end

  always @(posedge clk) begin
    trk_front_slot[1] <= trk_accept_ptr;
    trk_front_update[1] <= trk_in_update;
    trk_front_copy_valid[1] <= trk_in_copy_valid;
    trk_copy_time_s1 <= trk_in_copy_time;
    trk_tk_s1 <= rng_out_tk;
    trk_tp_s1 <= rng_out_tp;
    trk_tof_s1 <= rng_out_tof;
    for (s = 2; s <= FRONT_STAGES; s = s + 1) begin
      trk_front_slot[s] <= trk_front_slot[s-1];
      trk_front_update[s] <= trk_front_update[s-1];
      trk_front_copy_valid[s] <= trk_front_copy_valid[s-1];
    end
    trk_dt_nonpositive_s4 <= trk_dt_s3[TIME_W-1] || trk_dt_s3 == {TIME_W{1'b0}};
    trk_dt_nonpositive_s5 <= trk_dt_nonpositive_s4;
    trk_dt_s4 <= trk_dt_s3;
    trk_dt_s5 <= trk_dt_s4;
    trk_dtp_s4 <= trk_dtp_s3;
    trk_dtp_s5 <= trk_dtp_s4;
  end

  // dt since the last measurement, and tp - tk for the prediction
  sfu_rng_add #(
      .WIDTH(TIME_W)
  ) u_dt (
      .clk(clk),
      .rng_add_a(trk_tk_s1),
      .rng_add_b(~trk_copy_time_s1),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(trk_dt_s3)
  );

  sfu_rng_add #(
      .WIDTH(TIME_W)
  ) u_dtp (
      .clk(clk),
      .rng_add_a(trk_tp_s1),
      .rng_add_b(~trk_tk_s1),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(trk_dtp_s3)
  );

  // limit * 128 - dt goes negative when dt is over the limit
  sfu_rng_add #(
      .WIDTH(TRK_LIMIT_W)
  ) u_dt_limit (
      .clk(clk),
      .rng_add_a({
        {(TRK_LIMIT_W - DT_LIMIT_W - DT_LIMIT_SHIFT) {1'b0}},
        cfg_trk_dt_limit,
        {DT_LIMIT_SHIFT{1'b0}}
      }),
      .rng_add_b(~{{(TRK_LIMIT_W - TIME_W) {trk_dt_s3[TIME_W-1]}}, trk_dt_s3}),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(trk_margin_s5)
  );

  wire trk_dispatch_s5 = trk_front_valid[FRONT_STAGES];
  wire [TRK_SLOT_W-1:0] trk_slot_s5 = trk_front_slot[FRONT_STAGES];
  wire trk_reinit_s5 = !trk_front_copy_valid[FRONT_STAGES] || trk_dt_nonpositive_s5 ||
      trk_margin_s5[TRK_LIMIT_W-1];
  wire trk_divide_s5 = trk_dispatch_s5 && trk_front_update[FRONT_STAGES] && !trk_reinit_s5;
  wire trk_small_s5 = trk_dt_s5[TIME_W-1:GAIN_DT_MIN_LOG2] == 0;

  // divider pool
  sfu_div_pool #(
      .NUM_W(TRK_GAIN_NUM_W),
      .DEN_W(TIME_W),
      .QUOT_W(TRK_GAIN_Q_W),
      .TAG_W(TRK_SLOT_W),
      .DIVIDERS(TRK_DIVIDERS)
  ) u_div_pool (
      .clk(clk),
      .rst_n(rst_n),
      .pool_start(trk_div_start),
      .pool_ready(trk_div_ready),
      .pool_tag(trk_div_ptr),
      .pool_numerator({
        {(TRK_GAIN_NUM_W - TRK_GAIN_W - RATE_FRAC_W) {1'b0}}, cfg_trk_beta, {RATE_FRAC_W{1'b0}}
      }),
      .pool_denominator(trk_div_divisor),
      .pool_done(trk_div_done),
      .pool_done_tag(trk_div_slot),
      .pool_quotient(trk_div_quotient),
      .pool_overflow(trk_div_overflow)
  );

  // Divisions are handed to the pool in slot order. The pointer passes a
  // slot once its front stage is done, at once when it needs no division.
  wire [TRK_SLOTS-1:0] trk_div_select = slot_select(trk_div_ptr);
  wire trk_div_pending = |(trk_slot_pending & trk_div_select);
  wire trk_div_needed = |(trk_slot_dividing & trk_div_select);
  wire trk_div_pass = trk_div_pending && (!trk_div_needed || trk_div_ready);
  assign trk_div_start = trk_div_pending && trk_div_needed && trk_div_ready;

  always @(*) begin
    trk_div_dt = {TIME_W{1'b0}};
    trk_div_small = 1'b0;
    for (s = 0; s < TRK_SLOTS; s = s + 1) begin
      if (trk_div_select[s]) begin
        trk_div_dt = trk_slot_dt[s];
        trk_div_small = trk_slot_small[s];
      end
    end
  end

  assign trk_div_divisor = trk_div_small ? GAIN_DT_MIN : trk_div_dt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_div_ptr <= {TRK_SLOT_W{1'b0}};
    end else if (trk_div_pass) begin
      trk_div_ptr <= (trk_div_ptr == LAST_SLOT) ? {TRK_SLOT_W{1'b0}} : trk_div_ptr + 1'b1;
    end
  end

  // slots
  genvar k;
  generate
    for (k = 0; k < TRK_SLOTS; k = k + 1) begin : g_slot
      wire trk_slot_dispatch_s5 = trk_dispatch_s5 && trk_slot_s5 == k;
      wire trk_slot_returned = trk_div_done && trk_div_slot == k;

      // slot control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_slot_busy[k] <= 1'b0;
          trk_slot_done[k] <= 1'b0;
          trk_slot_dividing[k] <= 1'b0;
          trk_slot_pending[k] <= 1'b0;
        end else begin
          if (trk_accept && trk_accept_ptr == k) begin
            trk_slot_busy[k] <= 1'b1;
          end else if (trk_issue_free && trk_issue_ptr == k) begin
            trk_slot_busy[k] <= 1'b0;
          end

          if (trk_slot_dispatch_s5) begin
            trk_slot_done[k] <= !trk_divide_s5;
            trk_slot_dividing[k] <= trk_divide_s5;
          end else if (trk_slot_returned) begin
            trk_slot_done[k] <= 1'b1;
            trk_slot_dividing[k] <= 1'b0;
          end else if (trk_issue_free && trk_issue_ptr == k) begin
            trk_slot_done[k] <= 1'b0;
          end

          if (trk_slot_dispatch_s5) begin
            trk_slot_pending[k] <= 1'b1;
          end else if (trk_div_pass && trk_div_ptr == k) begin
            trk_slot_pending[k] <= 1'b0;
          end
        end
      end

      // slot contents
      always @(posedge clk) begin
        if (trk_accept && trk_accept_ptr == k) begin
          trk_slot_type[k] <= rng_out_type;
          trk_slot_status[k] <= (rng_out_type == CMD_RANGE && rng_out_status == ST_OK && !trk_in_update) ?
              ST_TRK_NO_STATE : rng_out_status;
          trk_slot_ctrl[k] <= rng_out_ctrl;
          trk_slot_mask[k] <= rng_out_mask;
          trk_slot_tag[k] <= rng_out_tag;
          trk_slot_tof[k] <= rng_out_tof;
          trk_slot_tk[k] <= rng_out_tk;
          trk_slot_tp[k] <= rng_out_tp;
        end
        if (trk_front_valid[1] && trk_front_slot[1] == k) begin
          trk_slot_z_next[k] <= {{(RANGE_W - TOF_W) {trk_tof_s1[TOF_W-1]}}, trk_tof_s1} + 1'b1;
        end
        if (trk_slot_dispatch_s5) begin
          trk_slot_reinit[k] <= trk_reinit_s5;
          trk_slot_small[k] <= trk_small_s5;
          trk_slot_dt[k] <= trk_dt_s5;
          trk_slot_dtp[k] <= trk_dtp_s5;
        end
        if (trk_slot_returned) begin
          trk_slot_gain[k] <= trk_div_quotient;
        end
      end
    end
  endgenerate

  // head slot read, a plain multiplexer over the slots in use
  reg trk_head_done;
  reg trk_head_type;
  reg [RES_STATUS_W-1:0] trk_head_status;
  reg [CTRL_ID_W-1:0] trk_head_ctrl;
  reg [CTRL_COUNT-1:0] trk_head_mask;
  reg [TAG_W-1:0] trk_head_tag;
  reg [TOF_W-1:0] trk_head_tof;
  reg [RANGE_W-1:0] trk_head_z_next;
  reg [TIME_W-1:0] trk_head_time;
  reg [TIME_W-1:0] trk_head_dt;
  reg [TIME_W-1:0] trk_head_dtp;
  reg [TRK_GAIN_Q_W-1:0] trk_head_gain;
  reg trk_head_reinit;

  always @(*) begin
    trk_head_done = 1'b0;
    trk_head_type = 1'b0;
    trk_head_status = {RES_STATUS_W{1'b0}};
    trk_head_ctrl = {CTRL_ID_W{1'b0}};
    trk_head_mask = {CTRL_COUNT{1'b0}};
    trk_head_tag = {TAG_W{1'b0}};
    trk_head_tof = {TOF_W{1'b0}};
    trk_head_z_next = {RANGE_W{1'b0}};
    trk_head_time = {TIME_W{1'b0}};
    trk_head_dt = {TIME_W{1'b0}};
    trk_head_dtp = {TIME_W{1'b0}};
    trk_head_gain = {TRK_GAIN_Q_W{1'b0}};
    trk_head_reinit = 1'b0;
    for (s = 0; s < TRK_SLOTS; s = s + 1) begin
      if (trk_issue_ptr == s[TRK_SLOT_W-1:0]) begin
        trk_head_done = trk_slot_done[s];
        trk_head_type = trk_slot_type[s];
        trk_head_status = trk_slot_status[s];
        trk_head_ctrl = trk_slot_ctrl[s];
        trk_head_mask = trk_slot_mask[s];
        trk_head_tag = trk_slot_tag[s];
        trk_head_tof = trk_slot_tof[s];
        trk_head_z_next = trk_slot_z_next[s];
        trk_head_time = (trk_slot_type[s] == CMD_PREDICT) ? trk_slot_tp[s] : trk_slot_tk[s];
        trk_head_dt = trk_slot_dt[s];
        trk_head_dtp = trk_slot_dtp[s];
        trk_head_gain = trk_slot_gain[s];
        trk_head_reinit = trk_slot_reinit[s];
      end
    end
  end

  // issue in order, one operation per cycle

  always @(*) begin
    trk_issue_remaining = trk_issue_active ? trk_issue_mask : trk_head_mask;

    // lowest requested controller
    trk_issue_pick_any = 1'b0;
    trk_issue_pick = {TRK_INDEX_W{1'b0}};
    for (c = CTRL_COUNT - 1; c >= 0; c = c - 1) begin
      if (trk_issue_remaining[c]) begin
        trk_issue_pick_any = 1'b1;
        trk_issue_pick = c[TRK_INDEX_W-1:0];
      end
    end
    trk_issue_remaining_next = trk_issue_remaining & ~ctrl_select(trk_issue_pick);

    trk_issue_kind = TRK_KIND_REPORT;
    trk_issue_ctrl = trk_head_ctrl;
    trk_issue_fire = 1'b0;
    trk_issue_free = 1'b0;
    if (trk_head_done) begin
      if (trk_head_type == CMD_PREDICT) begin
        trk_issue_kind = TRK_KIND_PREDICT;
        trk_issue_ctrl = ctrl_number(trk_issue_pick);
        if (!trk_issue_pick_any) begin
          trk_issue_free = 1'b1;
        end else if (!(|(trk_loop_update_mask & ctrl_select(trk_issue_pick)))) begin
          trk_issue_fire = 1'b1;
          trk_issue_free = trk_issue_remaining_next == {CTRL_COUNT{1'b0}};
        end
      end else if (trk_head_status == ST_OK) begin
        trk_issue_kind = TRK_KIND_UPDATE;
        if (!(|(trk_loop_update_mask & ctrl_select(table_index(trk_head_ctrl))))) begin
          trk_issue_fire = 1'b1;
          trk_issue_free = 1'b1;
        end
      end else begin
        trk_issue_fire = 1'b1;
        trk_issue_free = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_issue_active <= 1'b0;
      trk_issue_mask   <= {CTRL_COUNT{1'b0}};
    end else if (trk_issue_fire && trk_issue_kind == TRK_KIND_PREDICT) begin
      trk_issue_active <= !trk_issue_free;
      trk_issue_mask   <= trk_issue_remaining_next;
    end else if (trk_issue_free) begin
      trk_issue_active <= 1'b0;
    end
  end

  wire [TRK_INDEX_W-1:0] trk_issue_index = table_index(trk_issue_ctrl);
  wire [CTRL_COUNT-1:0] trk_issue_select = ctrl_select(trk_issue_index);
  wire trk_issue_state_valid = |(trk_state_valid & trk_issue_select);

  sfu_trk_loop #(
      .CTRL_COUNT(CTRL_COUNT)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .trk_loop_issue(trk_issue_fire),
      .trk_loop_kind(trk_issue_kind),
      .trk_loop_ctrl(trk_issue_ctrl),
      .trk_loop_tag(trk_head_tag),
      .trk_loop_status(trk_head_status),
      .trk_loop_tof(trk_head_tof),
      .trk_loop_z_next(trk_head_z_next),
      .trk_loop_time(trk_head_time),
      .trk_loop_dt(trk_head_dt),
      .trk_loop_dtp(trk_head_dtp),
      .trk_loop_gain(trk_head_gain),
      .trk_loop_reinit(trk_head_reinit),
      .trk_loop_alpha(cfg_trk_alpha),
      .trk_loop_state_valid(trk_issue_state_valid),
      .trk_loop_state_r(trk_issue_state_r),
      .trk_loop_state_v(trk_issue_state_v),
      .trk_loop_state_t(trk_issue_state_t),
      .trk_loop_update_mask(trk_loop_update_mask),
      .trk_loop_active(trk_loop_active),
      .trk_loop_wb_valid(trk_loop_wb_valid),
      .trk_loop_wb_ctrl(trk_loop_wb_ctrl),
      .trk_loop_wb_force(trk_loop_wb_force),
      .trk_loop_wb_r(trk_loop_wb_r),
      .trk_loop_wb_v(trk_loop_wb_v),
      .trk_loop_wb_t(trk_loop_wb_t),
      .trk_result_valid(trk_result_valid),
      .trk_result_entry(trk_result_entry)
  );

  // A clear reinitializes every update already in flight for that
  // controller. Updates leave in order, so we count how many of the next
  // write-backs must reinitialize.
  wire [TRK_INDEX_W-1:0] trk_wb_index = table_index(trk_loop_wb_ctrl);
  assign trk_loop_wb_force = trk_wb_force;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CTRL_COUNT; c = c + 1) begin
        trk_in_flight[c] <= {TRK_COUNT_W{1'b0}};
        trk_force[c] <= {TRK_COUNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CTRL_COUNT; c = c + 1) begin
        trk_in_flight[c] <= trk_in_flight[c] + {{(TRK_COUNT_W - 1) {1'b0}}, trk_accept && trk_in_update && trk_in_index == c[TRK_INDEX_W-1:0]} -
            {{(TRK_COUNT_W - 1) {1'b0}}, trk_loop_wb_valid && trk_wb_index == c[TRK_INDEX_W-1:0]};
        if (host_trk_clear[c]) begin
          trk_force[c] <= trk_in_flight[c] - {{(TRK_COUNT_W - 1) {1'b0}}, trk_loop_wb_valid && trk_wb_index == c[TRK_INDEX_W-1:0]};
        end else if (trk_loop_wb_valid && trk_wb_index == c[TRK_INDEX_W-1:0] && trk_force[c] != 0) begin
          trk_force[c] <= trk_force[c] - 1'b1;
        end
      end
    end
  end

  // filter state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_state_valid <= {CTRL_COUNT{1'b0}};
    end else begin
      for (c = 0; c < CTRL_COUNT; c = c + 1) begin
        if (trk_loop_wb_valid && trk_wb_index == c[TRK_INDEX_W-1:0]) begin
          trk_state_valid[c] <= 1'b1;
        end else if (host_trk_clear[c] || trk_age_kill[c]) begin
          trk_state_valid[c] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (trk_loop_wb_valid) begin
      trk_state_r[trk_wb_index] <= trk_loop_wb_r;
      trk_state_v[trk_wb_index] <= trk_loop_wb_v;
      trk_state_t[trk_wb_index] <= trk_loop_wb_t;
    end
  end

  // table reads, a plain multiplexer over the controllers in use
  wire [CTRL_COUNT-1:0] trk_wb_select = ctrl_select(trk_wb_index);
  wire [CTRL_COUNT-1:0] trk_age_select = ctrl_select(trk_age_ptr);

  always @(*) begin
    trk_in_copy_time = {TIME_W{1'b0}};
    trk_issue_state_r = {RANGE_W{1'b0}};
    trk_issue_state_v = {RATE_W{1'b0}};
    trk_issue_state_t = {TIME_W{1'b0}};
    trk_wb_force = 1'b0;
    trk_age_state_t = {TIME_W{1'b0}};
    for (c = 0; c < CTRL_COUNT; c = c + 1) begin
      if (trk_in_select[c]) begin
        trk_in_copy_time = trk_copy_time[c];
      end
      if (trk_issue_select[c]) begin
        trk_issue_state_r = trk_state_r[c];
        trk_issue_state_v = trk_state_v[c];
        trk_issue_state_t = trk_state_t[c];
      end
      if (trk_wb_select[c]) begin
        trk_wb_force = trk_force[c] != 0 || host_trk_clear[c];
      end
      if (trk_age_select[c]) begin
        trk_age_state_t = trk_state_t[c];
      end
    end
  end

  // aging
  always @(*) begin
    for (c = 0; c < CTRL_COUNT; c = c + 1) begin
      trk_age_hold[c] = trk_in_flight[c] != 0 || (trk_accept && trk_in_update && trk_in_index == c[TRK_INDEX_W-1:0]);
    end
  end

  sfu_trk_age #(
      .CTRL_COUNT(CTRL_COUNT),
      .INDEX_W(TRK_INDEX_W)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .sys_time(sys_time),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .trk_age_state_valid(trk_state_valid),
      .trk_age_ptr(trk_age_ptr),
      .trk_age_state_t(trk_age_state_t),
      .trk_age_hold(trk_age_hold),
      .trk_age_wb_valid(trk_loop_wb_valid),
      .trk_age_wb_ctrl(trk_wb_index),
      .trk_age_kill(trk_age_kill)
  );

  assign trk_busy = |trk_front_valid || |trk_slot_busy || trk_loop_active || trk_issue_active;

endmodule
