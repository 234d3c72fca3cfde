// Ranging arithmetic, asymmetric double-sided two-way ranging.
// We look up the three local timestamps, form the four intervals, the
// denominator and the drift-corrected numerator in a fixed pipeline, and
// hand the division to a small pool of dividers. Every command holds its
// slot from acceptance until the tracker takes it, so results leave strictly
// in acceptance order. We take at most one command every RNG_CMD_SPACING
// cycles, the rate of the tracker's update loop.

module sfu_rng #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8
) (
    clk,
    rst_n,

    // host command stream
    host_cmd_valid,
    rng_cmd_ready,
    host_cmd_type,
    host_cmd_ctrl,
    host_cmd_mask,
    host_cmd_poll_tag,
    host_cmd_reply_tag,
    host_cmd_final_tag,
    host_cmd_rx1,
    host_cmd_tx2,
    host_cmd_rx3,
    host_cmd_tp,

    // timestamp lookup
    rng_lookup_valid,
    rng_lookup_tx1_tag,
    rng_lookup_rx2_tag,
    rng_lookup_tx3_tag,
    tsu_lookup_tx1_time,
    tsu_lookup_tx1_hit,
    tsu_lookup_rx2_time,
    tsu_lookup_rx2_drift2,
    tsu_lookup_rx2_hit,
    tsu_lookup_tx3_time,
    tsu_lookup_tx3_hit,

    // to the tracker
    rng_out_valid,
    trk_in_ready,
    rng_out_type,
    rng_out_status,
    rng_out_ctrl,
    rng_out_mask,
    rng_out_tag,
    rng_out_tof,
    rng_out_tk,
    rng_out_tp
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "sfu_rng.vh"

  input wire clk;
  input wire rst_n;

  // host command stream
  input wire host_cmd_valid;
  output wire rng_cmd_ready;
  input wire host_cmd_type;
  input wire [CTRL_ID_W-1:0] host_cmd_ctrl;
  input wire [CTRL_COUNT-1:0] host_cmd_mask;
  input wire [TAG_W-1:0] host_cmd_poll_tag;
  input wire [TAG_W-1:0] host_cmd_reply_tag;
  input wire [TAG_W-1:0] host_cmd_final_tag;
  input wire [TIME_W-1:0] host_cmd_rx1;
  input wire [TIME_W-1:0] host_cmd_tx2;
  input wire [TIME_W-1:0] host_cmd_rx3;
  input wire [TIME_W-1:0] host_cmd_tp;

  // timestamp lookup
  output wire rng_lookup_valid;
  output wire [TAG_W-1:0] rng_lookup_tx1_tag;
  output wire [TAG_W-1:0] rng_lookup_rx2_tag;
  output wire [TAG_W-1:0] rng_lookup_tx3_tag;
  input wire [TIME_W-1:0] tsu_lookup_tx1_time;
  input wire tsu_lookup_tx1_hit;
  input wire [TIME_W-1:0] tsu_lookup_rx2_time;
  input wire [DRIFT2_W-1:0] tsu_lookup_rx2_drift2;
  input wire tsu_lookup_rx2_hit;
  input wire [TIME_W-1:0] tsu_lookup_tx3_time;
  input wire tsu_lookup_tx3_hit;

  // to the tracker
  output wire rng_out_valid;
  input wire trk_in_ready;
  output wire rng_out_type;
  output wire [RES_STATUS_W-1:0] rng_out_status;
  output wire [CTRL_ID_W-1:0] rng_out_ctrl;
  output wire [CTRL_COUNT-1:0] rng_out_mask;
  output wire [TAG_W-1:0] rng_out_tag;
  output wire [TOF_W-1:0] rng_out_tof;
  output wire [TIME_W-1:0] rng_out_tk;
  output wire [TIME_W-1:0] rng_out_tp;

  localparam integer LAST_SLOT_INDEX = RNG_SLOTS - 1;
  localparam [RNG_SLOT_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[RNG_SLOT_W-1:0];
  localparam NUM_DELAY = 2;
  localparam DEN_DELAY = 6;
  localparam INTERVAL_DELAY = 10;

  // One-hot slot select, so that no read passes the last slot.
  function [RNG_SLOTS-1:0] slot_select;
    input [RNG_SLOT_W-1:0] slot;
    integer i;
    begin
      for (i = 0; i < RNG_SLOTS; i = i + 1) slot_select[i] = slot == i[RNG_SLOT_W-1:0];
    end
  endfunction

  // slot state
  reg rng_running;
  reg [RNG_SLOTS-1:0] rng_slot_busy;
  reg [RNG_SLOTS-1:0] rng_slot_done;
  reg [RNG_SLOTS-1:0] rng_slot_dividing;
  reg [RNG_SLOTS-1:0] rng_slot_negative;
  reg rng_slot_type[0:RNG_SLOTS-1];
  reg [RES_STATUS_W-1:0] rng_slot_status[0:RNG_SLOTS-1];
  reg [CTRL_ID_W-1:0] rng_slot_ctrl[0:RNG_SLOTS-1];
  reg [CTRL_COUNT-1:0] rng_slot_mask[0:RNG_SLOTS-1];
  reg [TAG_W-1:0] rng_slot_tag[0:RNG_SLOTS-1];
  reg [TOF_W-1:0] rng_slot_tof[0:RNG_SLOTS-1];
  reg [TIME_W-1:0] rng_slot_tk[0:RNG_SLOTS-1];
  reg [TIME_W-1:0] rng_slot_tp[0:RNG_SLOTS-1];
  reg [RNG_SLOT_W-1:0] rng_accept_ptr;
  reg [RNG_SLOT_W-1:0] rng_out_ptr;

  // command spacing
  reg [RNG_CMD_GAP_W-1:0] rng_cmd_gap;
  reg rng_cmd_open;

  // pipeline
  reg rng_valid_s1;
  reg rng_type_s1;
  reg [RNG_SLOT_W-1:0] rng_slot_s1;
  reg [TAG_W-1:0] rng_poll_tag_s1;
  reg [TAG_W-1:0] rng_reply_tag_s1;
  reg [TAG_W-1:0] rng_final_tag_s1;
  reg [TIME_W-1:0] rng_rx1_s1;
  reg [TIME_W-1:0] rng_tx2_s1;
  reg [TIME_W-1:0] rng_rx3_s1;

  reg rng_valid_s2;
  reg rng_type_s2;
  reg [RNG_SLOT_W-1:0] rng_slot_s2;
  reg [TIME_W-1:0] rng_rx1_s2;
  reg [TIME_W-1:0] rng_tx2_s2;
  reg [TIME_W-1:0] rng_rx3_s2;

  reg rng_valid_s3;
  reg rng_type_s3;
  reg rng_stale_s3;
  reg [RNG_SLOT_W-1:0] rng_slot_s3;
  reg [TIME_W-1:0] rng_rx1_s3;
  reg [TIME_W-1:0] rng_tx2_s3;
  reg [TIME_W-1:0] rng_rx3_s3;
  reg [TIME_W-1:0] rng_tx1_s3;
  reg [TIME_W-1:0] rng_rx2_s3;
  reg [TIME_W-1:0] rng_tx3_s3;
  reg [DRIFT2_W-1:0] rng_drift2_s3;

  // valid, range, stale flags and slot from s4 to s15
  localparam CARRY_STAGES = 12;
  reg [CARRY_STAGES-1:0] rng_valid_pipe;
  reg [CARRY_STAGES-1:0] rng_range_pipe;
  reg [CARRY_STAGES-1:0] rng_stale_pipe;
  reg [CARRY_STAGES*RNG_SLOT_W-1:0] rng_slot_pipe;

  wire [TIME_W-1:0] rng_ra_s5;
  wire [TIME_W-1:0] rng_da_s5;
  wire [TIME_W-1:0] rng_rb_s5;
  wire [TIME_W-1:0] rng_db_s5;
  // the copies feed the products, which read only the low interval bits
  // verilator lint_off UNUSEDSIGNAL
  wire [(RNG_INTERVAL_COPIES-1)*TIME_W-1:0] rng_ra_copy_s5;
  wire [(RNG_INTERVAL_COPIES-1)*TIME_W-1:0] rng_da_copy_s5;
  wire [(RNG_INTERVAL_COPIES-1)*TIME_W-1:0] rng_rb_copy_s5;
  wire [(RNG_INTERVAL_COPIES-1)*TIME_W-1:0] rng_db_copy_s5;
  // verilator lint_on UNUSEDSIGNAL
  reg [DRIFT2_W-1:0] rng_drift2_s4;
  reg [DRIFT2_W-1:0] rng_drift2_s5;
  reg [DRIFT2_W-1:0] rng_drift2_s6;
  reg [DRIFT2_W-1:0] rng_drift2_s7;
  reg [DRIFT2_W-1:0] rng_drift2_s8;
  // The drift and the spread come in three copies, each serving a third of
  // the digits of the other operand of the third product, because a single
  // register missed the clock behind that fan-out. The attribute keeps
  // synthesis from merging the copies.
  (* keep *) reg [RNG_DRIFT_COPIES*DRIFT2_W-1:0] rng_drift2_s9;
  reg [INTERVAL_DELAY-1:0] rng_interval_err_pipe;

  wire [RNG_SUM_W-1:0] rng_sum_a_s7;
  wire [RNG_SUM_W-1:0] rng_sum_b_s7;
  wire [RNG_DRIFT_COPIES*RNG_SPREAD_W-1:0] rng_spread_s9;
  wire [RNG_SPREAD_W-1:0] rng_den_s9;
  wire [RNG_NUM_W-1:0] rng_ab_s9;
  wire [RNG_NUM_W-1:0] rng_cd_s9;
  wire [RNG_NUM_W-1:0] rng_num_s13;
  wire [RNG_NUM_W-1:0] rng_num_abs_s15;
  reg [RNG_SPREAD_W-1:0] rng_den_pipe[0:DEN_DELAY-1];
  reg [DEN_DELAY-1:0] rng_den_zero_pipe;
  reg [NUM_DELAY-1:0] rng_negative_pipe;

  // divider pool results
  // Divisions come at least RNG_CMD_SPACING cycles apart, so the pool always
  // has a free divider and its ready flag is only checked.
  // verilator lint_off UNUSEDSIGNAL
  wire rng_div_ready_s15;
  // verilator lint_on UNUSEDSIGNAL
  wire rng_div_done_s43;
  wire [RNG_SLOT_W-1:0] rng_div_slot_s43;
  wire [RNG_QUOT_W-1:0] rng_quotient_s43;
  wire rng_overflow_s43;

  wire rng_accept = host_cmd_valid && rng_cmd_ready;
  wire rng_out_fire = rng_out_valid && trk_in_ready;

  // stage s15 view of the carried flags
  wire rng_valid_s15 = rng_valid_pipe[CARRY_STAGES-1];
  wire rng_range_s15 = rng_range_pipe[CARRY_STAGES-1];
  wire rng_stale_s15 = rng_stale_pipe[CARRY_STAGES-1];
  wire [RNG_SLOT_W-1:0] rng_slot_s15 = rng_slot_pipe[(CARRY_STAGES-1)*RNG_SLOT_W+:RNG_SLOT_W];
  wire rng_interval_err_s15 = rng_interval_err_pipe[INTERVAL_DELAY-1];
  wire rng_den_zero_s15 = rng_den_zero_pipe[DEN_DELAY-1];
  wire rng_negative_s15 = rng_negative_pipe[NUM_DELAY-1];
  wire [RES_STATUS_W-1:0] rng_status_s15 = rng_stale_s15 ? ST_RNG_STALE_TAG :
      rng_interval_err_s15 ? ST_RNG_INTERVAL : rng_den_zero_s15 ? ST_RNG_DENOM : ST_OK;
  wire rng_divide_s15 = rng_valid_s15 && rng_range_s15 && rng_status_s15 == ST_OK;

  // ready stays low in reset and in the first cycle after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_running <= 1'b0;
    end else begin
      rng_running <= 1'b1;
    end
  end

  // Ready stays low for the RNG_CMD_SPACING - 1 cycles after a transfer. A
  // faster host would queue results behind the tracker and push the later
  // results of a burst past the latency limit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_cmd_gap  <= {RNG_CMD_GAP_W{1'b0}};
      rng_cmd_open <= 1'b1;
    end else if (rng_accept) begin
      rng_cmd_gap  <= RNG_CMD_GAP;
      rng_cmd_open <= 1'b0;
    end else if (!rng_cmd_open) begin
      rng_cmd_gap  <= rng_cmd_gap - 1'b1;
      rng_cmd_open <= (rng_cmd_gap == RNG_CMD_GAP_LAST);
    end
  end

  assign rng_cmd_ready = rng_running && rng_cmd_open && !rng_slot_busy[rng_accept_ptr];

  // lookup request
  assign rng_lookup_valid = rng_valid_s1 && rng_type_s1 == CMD_RANGE;
  assign rng_lookup_tx1_tag = rng_poll_tag_s1;
  assign rng_lookup_rx2_tag = rng_reply_tag_s1;
  assign rng_lookup_tx3_tag = rng_final_tag_s1;

  // slot pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_accept_ptr <= {RNG_SLOT_W{1'b0}};
      rng_out_ptr <= {RNG_SLOT_W{1'b0}};
    end else begin
      if (rng_accept) begin
        rng_accept_ptr <= (rng_accept_ptr == LAST_SLOT) ? {RNG_SLOT_W{1'b0}} : rng_accept_ptr + 1'b1;
      end
      if (rng_out_fire) begin
        rng_out_ptr <= (rng_out_ptr == LAST_SLOT) ? {RNG_SLOT_W{1'b0}} : rng_out_ptr + 1'b1;
      end
    end
  end

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_valid_s1   <= 1'b0;
      rng_valid_s2   <= 1'b0;
      rng_valid_s3   <= 1'b0;
      rng_valid_pipe <= {CARRY_STAGES{1'b0}};
    end else begin
      rng_valid_s1   <= rng_accept;
      rng_valid_s2   <= rng_valid_s1;
      rng_valid_s3   <= rng_valid_s2;
      rng_valid_pipe <= {rng_valid_pipe[CARRY_STAGES-2:0], rng_valid_s3};
    end
  end

  // command capture
  always @(posedge clk) begin
    rng_type_s1 <= host_cmd_type;
    rng_slot_s1 <= rng_accept_ptr;
    rng_poll_tag_s1 <= host_cmd_poll_tag;
    rng_reply_tag_s1 <= host_cmd_reply_tag;
    rng_final_tag_s1 <= host_cmd_final_tag;
    rng_rx1_s1 <= host_cmd_rx1;
    rng_tx2_s1 <= host_cmd_tx2;
    rng_rx3_s1 <= host_cmd_rx3;

    rng_type_s2 <= rng_type_s1;
    rng_slot_s2 <= rng_slot_s1;
    rng_rx1_s2 <= rng_rx1_s1;
    rng_tx2_s2 <= rng_tx2_s1;
    rng_rx3_s2 <= rng_rx3_s1;

    // lookup results arrive TS_LOOKUP_LAT after the request
    rng_type_s3 <= rng_type_s2;
    rng_slot_s3 <= rng_slot_s2;
    rng_rx1_s3 <= rng_rx1_s2;
    rng_tx2_s3 <= rng_tx2_s2;
    rng_rx3_s3 <= rng_rx3_s2;
    rng_tx1_s3 <= tsu_lookup_tx1_time;
    rng_rx2_s3 <= tsu_lookup_rx2_time;
    rng_tx3_s3 <= tsu_lookup_tx3_time;
    rng_drift2_s3 <= tsu_lookup_rx2_drift2;
    rng_stale_s3 <= !(tsu_lookup_tx1_hit && tsu_lookup_rx2_hit && tsu_lookup_tx3_hit);

    rng_range_pipe <= {rng_range_pipe[CARRY_STAGES-2:0], rng_type_s3 == CMD_RANGE};
    rng_stale_pipe <= {rng_stale_pipe[CARRY_STAGES-2:0], rng_stale_s3};
    rng_slot_pipe <= {rng_slot_pipe[(CARRY_STAGES-1)*RNG_SLOT_W-1:0], rng_slot_s3};
  end

  // intervals
  sfu_rng_add #(
      .WIDTH (TIME_W),
      .COPIES(RNG_INTERVAL_COPIES)
  ) u_ra (
      .clk(clk),
      .rng_add_a(rng_rx2_s3),
      .rng_add_b(~rng_tx1_s3),
      .rng_add_carry_in(1'b1),
      .rng_add_sum({rng_ra_copy_s5, rng_ra_s5})
  );

  sfu_rng_add #(
      .WIDTH (TIME_W),
      .COPIES(RNG_INTERVAL_COPIES)
  ) u_da (
      .clk(clk),
      .rng_add_a(rng_tx3_s3),
      .rng_add_b(~rng_rx2_s3),
      .rng_add_carry_in(1'b1),
      .rng_add_sum({rng_da_copy_s5, rng_da_s5})
  );

  sfu_rng_add #(
      .WIDTH (TIME_W),
      .COPIES(RNG_INTERVAL_COPIES)
  ) u_rb (
      .clk(clk),
      .rng_add_a(rng_rx3_s3),
      .rng_add_b(~rng_tx2_s3),
      .rng_add_carry_in(1'b1),
      .rng_add_sum({rng_rb_copy_s5, rng_rb_s5})
  );

  sfu_rng_add #(
      .WIDTH (TIME_W),
      .COPIES(RNG_INTERVAL_COPIES)
  ) u_db (
      .clk(clk),
      .rng_add_a(rng_tx2_s3),
      .rng_add_b(~rng_rx1_s3),
      .rng_add_carry_in(1'b1),
      .rng_add_sum({rng_db_copy_s5, rng_db_s5})
  );

  // An interval is valid only when its upper bits are all zero, which
  // covers both a negative value and one of 2^32 or more.
  wire rng_interval_err_s5 = |{
    rng_ra_s5[TIME_W-1:INTERVAL_W],
    rng_da_s5[TIME_W-1:INTERVAL_W],
    rng_rb_s5[TIME_W-1:INTERVAL_W],
    rng_db_s5[TIME_W-1:INTERVAL_W]
  };

  always @(posedge clk) begin
    rng_drift2_s4 <= rng_drift2_s3;
    rng_drift2_s5 <= rng_drift2_s4;
    rng_drift2_s6 <= rng_drift2_s5;
    rng_drift2_s7 <= rng_drift2_s6;
    rng_drift2_s8 <= rng_drift2_s7;
    rng_drift2_s9 <= {RNG_DRIFT_COPIES{rng_drift2_s8}};
    rng_interval_err_pipe <= {rng_interval_err_pipe[INTERVAL_DELAY-2:0], rng_interval_err_s5};
  end

  // pair sums
  sfu_rng_add #(
      .WIDTH(RNG_SUM_W)
  ) u_sum_a (
      .clk(clk),
      .rng_add_a({2'b00, rng_ra_s5[INTERVAL_W-1:0]}),
      .rng_add_b({2'b00, rng_da_s5[INTERVAL_W-1:0]}),
      .rng_add_carry_in(1'b0),
      .rng_add_sum(rng_sum_a_s7)
  );

  sfu_rng_add #(
      .WIDTH(RNG_SUM_W)
  ) u_sum_b (
      .clk(clk),
      .rng_add_a({2'b00, rng_rb_s5[INTERVAL_W-1:0]}),
      .rng_add_b({2'b00, rng_db_s5[INTERVAL_W-1:0]}),
      .rng_add_carry_in(1'b0),
      .rng_add_sum(rng_sum_b_s7)
  );

  // spread Ra + Da - Rb - Db and denominator
  sfu_rng_add #(
      .WIDTH (RNG_SPREAD_W),
      .COPIES(RNG_DRIFT_COPIES)
  ) u_spread (
      .clk(clk),
      .rng_add_a({1'b0, rng_sum_a_s7}),
      .rng_add_b(~{1'b0, rng_sum_b_s7}),
      .rng_add_carry_in(1'b1),
      .rng_add_sum(rng_spread_s9)
  );

  sfu_rng_add #(
      .WIDTH(RNG_SPREAD_W)
  ) u_den (
      .clk(clk),
      .rng_add_a({1'b0, rng_sum_a_s7}),
      .rng_add_b({1'b0, rng_sum_b_s7}),
      .rng_add_carry_in(1'b0),
      .rng_add_sum(rng_den_s9)
  );

  // The intervals come straight from the adder registers, whose fan-out
  // into 13-bit digit products missed the clock. These products take 8-bit
  // digits, four per operand, and two copies of each interval, each copy
  // serving two digits of the other operand.
  sfu_rng_mac #(
      .A_W(INTERVAL_W + 1),
      .B_W(INTERVAL_W + 1),
      .ADDENDS(1),
      .WIDTH(RNG_NUM_W),
      .DIGIT_W(RNG_PRODUCT_DIGIT_W),
      .COPIES(RNG_INTERVAL_COPIES - 1)
  ) u_product_ab (
      .clk(clk),
      .rng_mac_a({1'b0, rng_ra_copy_s5[TIME_W+:INTERVAL_W], 1'b0, rng_ra_copy_s5[0+:INTERVAL_W]}),
      .rng_mac_b({1'b0, rng_rb_copy_s5[TIME_W+:INTERVAL_W], 1'b0, rng_rb_copy_s5[0+:INTERVAL_W]}),
      .rng_mac_addends({RNG_NUM_W{1'b0}}),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(rng_ab_s9)
  );

  sfu_rng_mac #(
      .A_W(INTERVAL_W + 1),
      .B_W(INTERVAL_W + 1),
      .ADDENDS(1),
      .WIDTH(RNG_NUM_W),
      .DIGIT_W(RNG_PRODUCT_DIGIT_W),
      .COPIES(RNG_INTERVAL_COPIES - 1)
  ) u_product_cd (
      .clk(clk),
      .rng_mac_a({1'b0, rng_da_copy_s5[TIME_W+:INTERVAL_W], 1'b0, rng_da_copy_s5[0+:INTERVAL_W]}),
      .rng_mac_b({1'b0, rng_db_copy_s5[TIME_W+:INTERVAL_W], 1'b0, rng_db_copy_s5[0+:INTERVAL_W]}),
      .rng_mac_addends({RNG_NUM_W{1'b0}}),
      .rng_mac_carry_in(1'b0),
      .rng_mac_result(rng_cd_s9)
  );

  // Num = Ra*Rb - Da*Db + D2*(N*32)*spread, the power-of-two factor N*32
  // placed as low zero bits of the drift operand
  sfu_rng_mac #(
      .A_W(RNG_DRIFT_W),
      .B_W(RNG_SPREAD_W),
      .ADDENDS(2),
      .WIDTH(RNG_NUM_W),
      .DIGIT_W(RNG_PRODUCT_DIGIT_W),
      .COPIES(RNG_DRIFT_COPIES)
  ) u_numerator (
      .clk(clk),
      .rng_mac_a({
        rng_drift2_s9[2*DRIFT2_W+:DRIFT2_W],
        {RNG_DRIFT_SHIFT{1'b0}},
        rng_drift2_s9[DRIFT2_W+:DRIFT2_W],
        {RNG_DRIFT_SHIFT{1'b0}},
        rng_drift2_s9[0+:DRIFT2_W],
        {RNG_DRIFT_SHIFT{1'b0}}
      }),
      .rng_mac_b(rng_spread_s9),
      .rng_mac_addends({~rng_cd_s9, rng_ab_s9}),
      .rng_mac_carry_in(1'b1),
      .rng_mac_result(rng_num_s13)
  );

  // magnitude
  sfu_rng_add #(
      .WIDTH(RNG_NUM_W)
  ) u_magnitude (
      .clk(clk),
      .rng_add_a(rng_num_s13 ^ {RNG_NUM_W{rng_num_s13[RNG_NUM_W-1]}}),
      .rng_add_b({RNG_NUM_W{1'b0}}),
      .rng_add_carry_in(rng_num_s13[RNG_NUM_W-1]),
      .rng_add_sum(rng_num_abs_s15)
  );

  integer d;
  always @(posedge clk) begin
    rng_den_pipe[0] <= rng_den_s9;
    for (d = 1; d < DEN_DELAY; d = d + 1) rng_den_pipe[d] <= rng_den_pipe[d-1];
    rng_den_zero_pipe <= {rng_den_zero_pipe[DEN_DELAY-2:0], rng_den_s9 == {RNG_SPREAD_W{1'b0}}};
    rng_negative_pipe <= {rng_negative_pipe[NUM_DELAY-2:0], rng_num_s13[RNG_NUM_W-1]};
  end

  // divider pool
  sfu_div_pool #(
      .NUM_W(RNG_DIVIDEND_W),
      .DEN_W(RNG_SPREAD_W),
      .QUOT_W(RNG_QUOT_W),
      .TAG_W(RNG_SLOT_W),
      .DIVIDERS(RNG_DIVIDERS)
  ) u_div_pool (
      .clk(clk),
      .rst_n(rst_n),
      .pool_start(rng_divide_s15),
      .pool_ready(rng_div_ready_s15),
      .pool_tag(rng_slot_s15),
      .pool_numerator({rng_num_abs_s15, {TOF_FRAC_W{1'b0}}}),
      .pool_denominator(rng_den_pipe[DEN_DELAY-1]),
      .pool_done(rng_div_done_s43),
      .pool_done_tag(rng_div_slot_s43),
      .pool_quotient(rng_quotient_s43),
      .pool_overflow(rng_overflow_s43)
  );

  // signed and saturated time of flight
  wire rng_negative_s43 = |(rng_slot_negative & slot_select(rng_div_slot_s43));
  wire [TOF_W-1:0] rng_magnitude_s43 = {1'b0, rng_quotient_s43};
  wire [TOF_W-1:0] rng_tof_s43 = rng_overflow_s43 ? (rng_negative_s43 ? RNG_TOF_MIN : RNG_TOF_MAX) :
      (rng_negative_s43 ? ~rng_magnitude_s43 + 1'b1 : rng_magnitude_s43);

  // slot control
  genvar k;
  generate
    for (k = 0; k < RNG_SLOTS; k = k + 1) begin : g_slot
      wire rng_slot_returned_s43 = rng_slot_dividing[k] && rng_div_done_s43 && rng_div_slot_s43 == k;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rng_slot_busy[k] <= 1'b0;
          rng_slot_done[k] <= 1'b0;
          rng_slot_dividing[k] <= 1'b0;
        end else begin
          if (rng_accept && rng_accept_ptr == k) begin
            rng_slot_busy[k] <= 1'b1;
          end else if (rng_out_fire && rng_out_ptr == k) begin
            rng_slot_busy[k] <= 1'b0;
          end

          if (rng_valid_s15 && rng_slot_s15 == k) begin
            rng_slot_done[k] <= !rng_divide_s15;
            rng_slot_dividing[k] <= rng_divide_s15;
          end else if (rng_slot_returned_s43) begin
            rng_slot_done[k] <= 1'b1;
            rng_slot_dividing[k] <= 1'b0;
          end else if (rng_out_fire && rng_out_ptr == k) begin
            rng_slot_done[k] <= 1'b0;
          end
        end
      end

      // slot contents
      always @(posedge clk) begin
        if (rng_accept && rng_accept_ptr == k) begin
          rng_slot_type[k] <= host_cmd_type;
          rng_slot_ctrl[k] <= host_cmd_ctrl;
          rng_slot_mask[k] <= host_cmd_mask;
          rng_slot_tag[k]  <= (host_cmd_type == CMD_RANGE) ? host_cmd_reply_tag : {TAG_W{1'b0}};
          rng_slot_tp[k]   <= host_cmd_tp;
        end
        if (rng_valid_s3 && rng_slot_s3 == k) begin
          rng_slot_tk[k] <= (rng_type_s3 == CMD_RANGE && !rng_stale_s3) ? rng_rx2_s3 : {TIME_W{1'b0}};
        end
        if (rng_valid_s15 && rng_slot_s15 == k) begin
          rng_slot_status[k] <= rng_range_s15 ? rng_status_s15 : ST_OK;
          rng_slot_negative[k] <= rng_negative_s15;
          rng_slot_tof[k] <= {TOF_W{1'b0}};
        end else if (rng_slot_returned_s43) begin
          rng_slot_tof[k] <= rng_tof_s43;
        end
      end
    end
  endgenerate

  // to the tracker
  assign rng_out_valid = rng_slot_done[rng_out_ptr];
  assign rng_out_type = rng_slot_type[rng_out_ptr];
  assign rng_out_status = rng_slot_status[rng_out_ptr];
  assign rng_out_ctrl = rng_slot_ctrl[rng_out_ptr];
  assign rng_out_mask = rng_slot_mask[rng_out_ptr];
  assign rng_out_tag = rng_slot_tag[rng_out_ptr];
  assign rng_out_tof = rng_slot_tof[rng_out_ptr];
  assign rng_out_tk = rng_slot_tk[rng_out_ptr];
  assign rng_out_tp = rng_slot_tp[rng_out_ptr];

endmodule
