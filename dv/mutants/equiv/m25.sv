
  // acq_marker_seen is read only in FSM_ESTIMATE and FSM_ACCUM (acq_ctrl_track,
  // acq_timeout, acq_lost and the marker branch), and the only way into
  // FSM_ESTIMATE is the acq_det_hit branch of FSM_SEARCH, which clears it
  reg acq_marker_seen_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acq_marker_seen_written <= 1'b0;
    else if (acq_rx_on && (acq_fsm == FSM_SEARCH) && acq_det_hit) acq_marker_seen_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && ((acq_fsm == FSM_ESTIMATE) || (acq_fsm == FSM_ACCUM))) assert (acq_marker_seen_written);
  end
