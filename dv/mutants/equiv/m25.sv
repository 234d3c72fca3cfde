
  // marker_seen is read only in FSM_ESTIMATE and FSM_ACCUM (ctrl_track,
  // timeout, lost and the marker branch), and the only way into
  // FSM_ESTIMATE is the det_hit branch of FSM_SEARCH, which clears it
  reg marker_seen_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_seen_written <= 1'b0;
    else if (rx_on && (fsm == FSM_SEARCH) && det_hit) marker_seen_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && ((fsm == FSM_ESTIMATE) || (fsm == FSM_ACCUM))) assert (marker_seen_written);
  end
