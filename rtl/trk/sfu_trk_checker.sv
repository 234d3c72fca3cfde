// Interlock, slot, counter and result checks for the tracker

module sfu_trk_checker #(
    parameter CTRL_COUNT = 8,
    parameter INDEX_W = 3,
    parameter SLOTS = 12,
    parameter SLOT_W = 4,
    parameter COUNT_W = 5,
    parameter RESULT_LATENCY = 15,
    parameter DIV_LATENCY = 45
) (
    input logic clk,
    input logic rst_n,
    input logic rng_out_valid,
    input logic trk_in_ready,
    input logic trk_issue_fire,
    input logic trk_issue_free,
    input logic [1:0] trk_issue_kind,
    input logic [2:0] trk_issue_ctrl,
    input logic [INDEX_W-1:0] trk_issue_index,
    input logic trk_head_done,
    input logic [CTRL_COUNT-1:0] trk_loop_update_mask,
    input logic trk_loop_wb_valid,
    input logic trk_loop_wb_force,
    input logic [INDEX_W-1:0] trk_wb_index,
    input logic [CTRL_COUNT-1:0] trk_age_kill,
    input logic [COUNT_W-1:0] trk_in_flight[CTRL_COUNT],
    input logic [COUNT_W-1:0] trk_force[CTRL_COUNT],
    input logic trk_dispatch_s5,
    input logic [SLOT_W-1:0] trk_slot_s5,
    input logic [SLOTS-1:0] trk_slot_busy,
    input logic [SLOTS-1:0] trk_slot_done,
    input logic [SLOTS-1:0] trk_slot_dividing,
    input logic [SLOT_W-1:0] trk_issue_ptr,
    input logic trk_result_valid,
    input logic [127:0] trk_result_entry,
    input logic trk_busy,
    input logic [SLOTS-1:0] trk_slot_pending,
    input logic [SLOT_W-1:0] trk_div_ptr,
    input logic trk_div_start,
    input logic trk_div_ready,
    input logic trk_div_done,
    input logic [SLOT_W-1:0] trk_div_slot
);

  localparam logic [1:0] KIND_REPORT = 2'd2;

  // state reads stay inside the tables
  a_issue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_issue_fire && trk_issue_kind != KIND_REPORT |-> int'(trk_issue_ctrl) < CTRL_COUNT);

  // no read of a controller whose update is still in the loop
  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_issue_fire && trk_issue_kind != KIND_REPORT |-> !trk_loop_update_mask[trk_issue_index]);

  // every issued operation gives exactly one result, in issue order
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_issue_fire |-> ##RESULT_LATENCY trk_result_valid);

  a_result_issued :
  assert property (@(posedge clk) disable iff (!rst_n) trk_result_valid |-> $past(
      trk_issue_fire, RESULT_LATENCY
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_result_valid |-> !$isunknown(
      trk_result_entry
  ));

  // slots are used in order and never twice
  a_dispatch_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dispatch_s5 |-> trk_slot_busy[trk_slot_s5] && !trk_slot_done[trk_slot_s5] &&
          !trk_slot_dividing[trk_slot_s5]);

  a_issue_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_head_done || trk_issue_free |-> trk_slot_busy[trk_issue_ptr]);

  // divisions start from a waiting slot while a divider is free
  a_pool_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_div_start |-> trk_div_ready && trk_slot_pending[trk_div_ptr] &&
          trk_slot_dividing[trk_div_ptr]);

  // every division returns once, in order, to the slot that started it
  a_pool_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_div_start |-> ##DIV_LATENCY trk_div_done && trk_div_slot == $past(
      trk_div_ptr, DIV_LATENCY
  ));

  a_pool_started :
  assert property (@(posedge clk) disable iff (!rst_n) trk_div_done |-> $past(
      trk_div_start, DIV_LATENCY
  ));

  a_pool_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_div_done |-> trk_slot_busy[trk_div_slot] && trk_slot_dividing[trk_div_slot] &&
          !trk_slot_pending[trk_div_slot]);

  a_done_not_dividing :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_slot_done & trk_slot_dividing) == '0);

  // in-flight counting
  a_write_back_counted :
  assert property (@(posedge clk) disable iff (!rst_n) trk_loop_wb_valid |-> trk_in_flight[trk_wb_index] != 0);

  for (genvar c = 0; c < CTRL_COUNT; c++) begin : g_ctrl
    a_age_idle :
    assert property (@(posedge clk) disable iff (!rst_n) trk_age_kill[c] |-> trk_in_flight[c] == 0);

    a_force_bound :
    assert property (@(posedge clk) disable iff (!rst_n) trk_force[c] <= trk_in_flight[c]);
  end

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_busy |-> trk_slot_busy == '0);

  c_interlock_wait :
  cover property (@(posedge clk) disable iff (!rst_n) trk_head_done && !trk_issue_fire && !trk_issue_free);

  c_forced_reinit :
  cover property (@(posedge clk) disable iff (!rst_n) trk_loop_wb_valid && trk_loop_wb_force);

  c_age_kill :
  cover property (@(posedge clk) disable iff (!rst_n) |trk_age_kill);

endmodule

bind sfu_trk sfu_trk_checker #(
    .CTRL_COUNT(CTRL_COUNT),
    .INDEX_W(TRK_INDEX_W),
    .SLOTS(TRK_SLOTS),
    .SLOT_W(TRK_SLOT_W),
    .COUNT_W(TRK_COUNT_W),
    .RESULT_LATENCY(TRK_STAGES + 1),
    .DIV_LATENCY(TRK_DIV_LATENCY)
) u_trk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rng_out_valid(rng_out_valid),
    .trk_in_ready(trk_in_ready),
    .trk_issue_fire(trk_issue_fire),
    .trk_issue_free(trk_issue_free),
    .trk_issue_kind(trk_issue_kind),
    .trk_issue_ctrl(trk_issue_ctrl),
    .trk_issue_index(trk_issue_index),
    .trk_head_done(trk_head_done),
    .trk_loop_update_mask(trk_loop_update_mask),
    .trk_loop_wb_valid(trk_loop_wb_valid),
    .trk_loop_wb_force(trk_loop_wb_force),
    .trk_wb_index(trk_wb_index),
    .trk_age_kill(trk_age_kill),
    .trk_in_flight(trk_in_flight),
    .trk_force(trk_force),
    .trk_dispatch_s5(trk_dispatch_s5),
    .trk_slot_s5(trk_slot_s5),
    .trk_slot_busy(trk_slot_busy),
    .trk_slot_done(trk_slot_done),
    .trk_slot_dividing(trk_slot_dividing),
    .trk_issue_ptr(trk_issue_ptr),
    .trk_result_valid(trk_result_valid),
    .trk_result_entry(trk_result_entry),
    .trk_busy(trk_busy),
    .trk_slot_pending(trk_slot_pending),
    .trk_div_ptr(trk_div_ptr),
    .trk_div_start(trk_div_start),
    .trk_div_ready(trk_div_ready),
    .trk_div_done(trk_div_done),
    .trk_div_slot(trk_div_slot)
);
