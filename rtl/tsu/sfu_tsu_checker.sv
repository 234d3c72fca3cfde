// Assertions for the timestamp and transmit scheduler, bound into sfu_tsu

// A checker reads only some bits of the wide buses, and the reset that
// disables its properties also clears its own registers.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sfu_tsu_checker #(
    parameter int FFT_N = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [32:0] sys_cycle,
    input logic [15:0] cfg_ant_delay_rx,
    input logic [15:0] cfg_ant_delay_tx,
    input logic host_tx_abort,
    input logic host_tx_req,
    input logic [39:0] host_tx_time,
    input logic [10:0] host_tx_symbols,
    input logic [39:0] acq_b0_time,
    input logic [10:0] acq_marker_symbol,
    input logic [10:0] acq_acc_count,
    input logic [15:0] acq_slip_sum,
    input logic fpd_done,
    input logic fpd_found,
    input logic [31:0] fpd_first_path,
    input logic tsu_tx_pending,
    input logic tsu_tx_active,
    input logic tsu_rx_suspend,
    input logic dac_pulse_valid,
    input logic dac_pulse_lane,
    input logic dac_pulse_neg,
    input logic [5:0] dac_fine_delay,
    input logic dac_tx_active,
    input logic dac_payload_start,
    input logic tsu_rx_result_valid,
    input logic tsu_rx_result_cir,
    input logic [127:0] tsu_rx_result_entry,
    input logic tsu_tx_result_valid,
    input logic [127:0] tsu_tx_result_entry,
    input logic [39:0] tsu_tx_time,
    input logic tsu_tx_accept,
    input logic tsu_tx_refuse,
    input logic tsu_tx_event,
    input logic tsu_tx_hold_valid,
    input logic tsu_rx_frame_ok,
    input logic tsu_rx_frame_error,
    input logic tsu_rx_waiting,
    input logic tsu_rx_path_seen,
    input logic tsu_rx_finish_s2,
    input logic tsu_rx_abort,
    input logic tsu_rx_hold_valid
);

  localparam int LOG2N = $clog2(FFT_N);
  localparam longint TIME_MASK = (64'd1 << 40) - 1;

  // environment
  a_tx_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) host_tx_req |=> !host_tx_req);

  // result hold registers never lose an entry
  a_tx_hold_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_tx_refuse && tsu_tx_event |-> !tsu_tx_hold_valid);
  a_rx_hold_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_rx_frame_error |-> !(tsu_rx_hold_valid && (tsu_rx_finish_s2 || tsu_rx_abort)));

  // one good frame at a time
  a_rx_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tsu_rx_frame_ok |-> !tsu_rx_waiting);

  // DAC idle outside a frame
  a_dac_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dac_tx_active |-> !dac_pulse_valid && !dac_pulse_neg && !dac_pulse_lane && (dac_fine_delay == 6'd0));
  a_dac_neg_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dac_pulse_neg |-> dac_pulse_valid);
  a_dac_chip_rate :
  assert property (@(posedge clk) disable iff (!rst_n) dac_pulse_valid |=> !dac_pulse_valid);
  a_dac_launch_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dac_tx_active
  ) |-> (sys_cycle == tsu_tx_time[39:7]));
  a_dac_frame_steady :
  assert property (@(posedge clk) disable iff (!rst_n) dac_tx_active && $past(
      dac_tx_active
  ) |-> $stable(
      dac_fine_delay
  ) && $stable(
      dac_pulse_lane
  ));
  a_dac_payload_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n) dac_payload_start |-> $past(
      dac_tx_active
  ) && !dac_tx_active);
  a_dac_payload_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dac_payload_start |=> !dac_payload_start);
  a_dac_frame_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    dac_tx_active && !host_tx_abort |=> dac_tx_active || dac_payload_start);

  // status levels
  a_pending_or_active :
  assert property (@(posedge clk) disable iff (!rst_n) !(tsu_tx_pending && tsu_tx_active));
  a_suspend_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tsu_tx_active |-> tsu_rx_suspend);
  a_suspend_only_with_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_rx_suspend |-> tsu_tx_pending || tsu_tx_active);

  // TX timestamp from the captured request
  longint tx_expected_stamp;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_expected_stamp <= 0;
    end else if (tsu_tx_accept) begin
      tx_expected_stamp <= (longint'(host_tx_time) +
          (((host_tx_symbols == 0) ? 64'd1024 : 64'(host_tx_symbols)) << (LOG2N + 6)) +
          longint'(cfg_ant_delay_tx)) & TIME_MASK;
    end
  end

  a_tx_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_tx_result_valid && (tsu_tx_result_entry[7:4] == 4'd0) |->
      (tsu_tx_result_entry[71:32] == tx_expected_stamp[39:0]));

  // RX timestamp recomputed from the captured inputs
  longint rx_b0;
  longint rx_marker;
  longint rx_count;
  longint rx_slip;
  longint rx_ant_delay;
  longint rx_path;

  function automatic longint rx_mean_slip(longint slip_sum, longint count);
    longint magnitude;
    longint quotient;
    if (count == 0) return 0;
    magnitude = (slip_sum < 0) ? -slip_sum : slip_sum;
    quotient  = (2 * magnitude * 64 + count) / (2 * count);
    return (slip_sum < 0) ? -quotient : quotient;
  endfunction

  function automatic longint rx_stamp();
    return (rx_b0 + (longint'(rx_marker) << (LOG2N + 6)) + rx_mean_slip(rx_slip, rx_count) +
            rx_path - rx_ant_delay) & TIME_MASK;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_b0 <= 0;
      rx_marker <= 0;
      rx_count <= 0;
      rx_slip <= 0;
      rx_ant_delay <= 0;
      rx_path <= 0;
    end else begin
      if (tsu_rx_frame_ok) begin
        rx_b0 <= longint'(acq_b0_time);
        rx_marker <= longint'(acq_marker_symbol);
        rx_count <= longint'(acq_acc_count);
        rx_slip <= longint'($signed(acq_slip_sum));
        rx_ant_delay <= longint'(cfg_ant_delay_rx);
      end
      if (fpd_done && tsu_rx_waiting && !tsu_rx_path_seen) rx_path <= longint'(fpd_first_path);
    end
  end

  a_rx_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_rx_result_valid && (tsu_rx_result_entry[7:4] == 4'd0) |->
      (tsu_rx_result_entry[71:32] == rx_stamp()[39:0]) &&
      (tsu_rx_result_entry[127:112] == 16'(2 * rx_marker - (rx_count - 1))) &&
      (tsu_rx_result_entry[111:96] == 16'(rx_count)));
  a_rx_cir_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_rx_result_cir |-> tsu_rx_result_valid &&
      ((tsu_rx_result_entry[7:4] == 4'd0) || (tsu_rx_result_entry[7:4] == 4'd5)));

  // result pulses carry their type
  a_rx_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_rx_result_valid |-> tsu_rx_result_entry[3:0] == 4'd1);
  a_tx_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    tsu_tx_result_valid |-> tsu_tx_result_entry[3:0] == 4'd2);

  // coverage of the main cases
  c_launch_lane1 :
  cover property (@(posedge clk) $rose(dac_tx_active) && dac_pulse_lane);
  c_tx_abort_in_flight :
  cover property (@(posedge clk) dac_tx_active && host_tx_abort);
  c_rx_no_path :
  cover property (@(posedge clk) tsu_rx_result_valid && tsu_rx_result_entry[7:4] == 4'd5);
  c_rx_reset_waiting :
  cover property (@(posedge clk) tsu_rx_abort);

endmodule

bind sfu_tsu sfu_tsu_checker #(
    .FFT_N(FFT_N)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sys_cycle(sys_time[39:7]),
    .cfg_ant_delay_rx(cfg_ant_delay_rx),
    .cfg_ant_delay_tx(cfg_ant_delay_tx),
    .host_tx_abort(host_tx_abort),
    .host_tx_req(host_tx_req),
    .host_tx_time(host_tx_time),
    .host_tx_symbols(host_tx_symbols),
    .acq_b0_time(acq_b0_time),
    .acq_marker_symbol(acq_marker_symbol),
    .acq_acc_count(acq_acc_count),
    .acq_slip_sum(acq_slip_sum),
    .fpd_done(fpd_done),
    .fpd_found(fpd_found),
    .fpd_first_path(32'(fpd_first_path)),
    .tsu_tx_pending(tsu_tx_pending),
    .tsu_tx_active(tsu_tx_active),
    .tsu_rx_suspend(tsu_rx_suspend),
    .dac_pulse_valid(dac_pulse_valid),
    .dac_pulse_lane(dac_pulse_lane),
    .dac_pulse_neg(dac_pulse_neg),
    .dac_fine_delay(dac_fine_delay),
    .dac_tx_active(dac_tx_active),
    .dac_payload_start(dac_payload_start),
    .tsu_rx_result_valid(tsu_rx_result_valid),
    .tsu_rx_result_cir(tsu_rx_result_cir),
    .tsu_rx_result_entry(tsu_rx_result_entry),
    .tsu_tx_result_valid(tsu_tx_result_valid),
    .tsu_tx_result_entry(tsu_tx_result_entry),
    .tsu_tx_time(tsu_tx_time),
    .tsu_tx_accept(tsu_tx_accept),
    .tsu_tx_refuse(tsu_tx_refuse),
    .tsu_tx_event(tsu_tx_event),
    .tsu_tx_hold_valid(tsu_tx_hold_valid),
    .tsu_rx_frame_ok(tsu_rx_frame_ok),
    .tsu_rx_frame_error(tsu_rx_frame_error),
    .tsu_rx_waiting(tsu_rx_state == 2'd1),
    .tsu_rx_path_seen(tsu_rx_path_seen),
    .tsu_rx_finish_s2(tsu_rx_finish_s2),
    .tsu_rx_abort(tsu_rx_abort),
    .tsu_rx_hold_valid(tsu_rx_hold_valid)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
