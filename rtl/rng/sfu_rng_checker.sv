// Handshake, slot and ordering checks for the ranging unit

module sfu_rng_checker #(
    parameter CTRL_COUNT = 8,
    parameter SLOTS = 8,
    parameter SLOT_W = 3,
    parameter CMD_SPACING = 10,
    parameter DIV_LATENCY = 27
) (
    input logic clk,
    input logic rst_n,
    input logic host_cmd_valid,
    input logic rng_cmd_ready,
    input logic host_cmd_type,
    input logic [2:0] host_cmd_ctrl,
    input logic [CTRL_COUNT-1:0] host_cmd_mask,
    input logic [7:0] host_cmd_reply_tag,
    input logic [39:0] host_cmd_tp,
    input logic rng_lookup_valid,
    input logic [7:0] rng_lookup_tx1_tag,
    input logic [7:0] rng_lookup_rx2_tag,
    input logic [7:0] rng_lookup_tx3_tag,
    input logic rng_out_valid,
    input logic trk_in_ready,
    input logic rng_out_type,
    input logic [3:0] rng_out_status,
    input logic [2:0] rng_out_ctrl,
    input logic [CTRL_COUNT-1:0] rng_out_mask,
    input logic [7:0] rng_out_tag,
    input logic [23:0] rng_out_tof,
    input logic [39:0] rng_out_tk,
    input logic [39:0] rng_out_tp,
    input logic rng_valid_s15,
    input logic [SLOT_W-1:0] rng_slot_s15,
    input logic [SLOTS-1:0] rng_slot_busy,
    input logic [SLOTS-1:0] rng_slot_done,
    input logic [SLOTS-1:0] rng_slot_dividing,
    input logic [SLOT_W-1:0] rng_out_ptr,
    input logic rng_divide_s15,
    input logic rng_div_ready_s15,
    input logic rng_div_done_s43,
    input logic [SLOT_W-1:0] rng_div_slot_s43
);

  localparam int ORDER_DEPTH = 16;

  logic accept;
  logic deliver;
  logic [3:0] order_write;
  logic [3:0] order_read;
  logic [4:0] outstanding;
  logic [43:0] order_fields[ORDER_DEPTH];
  logic [43:0] delivered_fields;

  assign accept = host_cmd_valid && rng_cmd_ready;
  assign deliver = rng_out_valid && trk_in_ready;
  assign delivered_fields = {rng_out_type, rng_out_ctrl, rng_out_tp};

  // commands in acceptance order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      outstanding <= '0;
    end else begin
      if (accept) begin
        order_fields[order_write] <= {host_cmd_type, host_cmd_ctrl, host_cmd_tp};
        order_write <= order_write + 1'b1;
      end
      if (deliver) order_read <= order_read + 1'b1;
      outstanding <= outstanding + accept - deliver;
    end
  end

  // the host holds a command until it is taken
  property p_host_hold;
    @(posedge clk) disable iff (!rst_n)
    host_cmd_valid && !rng_cmd_ready |=>
        host_cmd_valid && $stable(
        {host_cmd_type, host_cmd_ctrl, host_cmd_mask, host_cmd_reply_tag, host_cmd_tp}
    );
  endproperty
  a_host_hold :
  assert property (p_host_hold);

  // an offered result stays until the tracker takes it
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n) rng_out_valid && !trk_in_ready |=> rng_out_valid && $stable(
        {rng_out_type, rng_out_status, rng_out_ctrl, rng_out_mask, rng_out_tag,
                                  rng_out_tof, rng_out_tk, rng_out_tp}
    );
  endproperty
  a_out_hold :
  assert property (p_out_hold);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) rng_out_valid |-> !$isunknown(
      {rng_out_type, rng_out_status, rng_out_ctrl, rng_out_tag, rng_out_tof, rng_out_tk, rng_out_tp}
  ));

  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) rng_lookup_valid |-> !$isunknown(
      {rng_lookup_tx1_tag, rng_lookup_rx2_tag, rng_lookup_tx3_tag}
  ));

  // results leave in acceptance order, never more than the slots hold
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      deliver |-> outstanding != 0 && delivered_fields == order_fields[order_read]);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SLOTS);

  // a command reaches an idle slot and divider
  a_dispatch_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_valid_s15 |-> rng_slot_busy[rng_slot_s15] && !rng_slot_done[rng_slot_s15] &&
          !rng_slot_dividing[rng_slot_s15]);

  a_out_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rng_out_valid |-> rng_slot_busy[rng_out_ptr]);

  // The pool is never full when a division starts, because divisions come
  // at least CMD_SPACING cycles apart.
  a_pool_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rng_divide_s15 |-> rng_div_ready_s15);

  // every division returns once, in order, to the slot that started it
  a_pool_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_divide_s15 |-> ##DIV_LATENCY rng_div_done_s43 && rng_div_slot_s43 == $past(
      rng_slot_s15, DIV_LATENCY
  ));

  a_pool_started :
  assert property (@(posedge clk) disable iff (!rst_n) rng_div_done_s43 |-> $past(
      rng_divide_s15, DIV_LATENCY
  ));

  a_pool_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_div_done_s43 |-> rng_slot_busy[rng_div_slot_s43] && rng_slot_dividing[rng_div_slot_s43]);

  // commands at most one per spacing interval
  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |=> !rng_cmd_ready [* (CMD_SPACING - 1)]);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) host_cmd_valid && !rng_cmd_ready);

endmodule

bind sfu_rng sfu_rng_checker #(
    .CTRL_COUNT(CTRL_COUNT),
    .SLOTS(RNG_SLOTS),
    .SLOT_W(RNG_SLOT_W),
    .CMD_SPACING(RNG_CMD_SPACING),
    .DIV_LATENCY(RNG_DIV_LATENCY)
) u_rng_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_cmd_valid(host_cmd_valid),
    .rng_cmd_ready(rng_cmd_ready),
    .host_cmd_type(host_cmd_type),
    .host_cmd_ctrl(host_cmd_ctrl),
    .host_cmd_mask(host_cmd_mask),
    .host_cmd_reply_tag(host_cmd_reply_tag),
    .host_cmd_tp(host_cmd_tp),
    .rng_lookup_valid(rng_lookup_valid),
    .rng_lookup_tx1_tag(rng_lookup_tx1_tag),
    .rng_lookup_rx2_tag(rng_lookup_rx2_tag),
    .rng_lookup_tx3_tag(rng_lookup_tx3_tag),
    .rng_out_valid(rng_out_valid),
    .trk_in_ready(trk_in_ready),
    .rng_out_type(rng_out_type),
    .rng_out_status(rng_out_status),
    .rng_out_ctrl(rng_out_ctrl),
    .rng_out_mask(rng_out_mask),
    .rng_out_tag(rng_out_tag),
    .rng_out_tof(rng_out_tof),
    .rng_out_tk(rng_out_tk),
    .rng_out_tp(rng_out_tp),
    .rng_valid_s15(rng_valid_s15),
    .rng_slot_s15(rng_slot_s15),
    .rng_slot_busy(rng_slot_busy),
    .rng_slot_done(rng_slot_done),
    .rng_slot_dividing(rng_slot_dividing),
    .rng_out_ptr(rng_out_ptr),
    .rng_divide_s15(rng_divide_s15),
    .rng_div_ready_s15(rng_div_ready_s15),
    .rng_div_done_s43(rng_div_done_s43),
    .rng_div_slot_s43(rng_div_slot_s43)
);
