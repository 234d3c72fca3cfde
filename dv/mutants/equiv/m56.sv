
  // aoa_acq_judge_last is taken by the product unit only with aoa_acq_judge,
  // and the branch that raises aoa_acq_judge also writes it
  reg judge_last_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) judge_last_written <= 1'b0;
    else if ((aoa_fsm != AOA_ACQ_RESULT) && aoa_rx_on && (aoa_fsm != AOA_ACQ_IDLE) &&
             (aoa_fsm != AOA_ACQ_SEARCH) && !aoa_timeout && !aoa_lost && !aoa_short && aoa_judge_now)
      judge_last_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && aoa_acq_judge) assert (judge_last_written);
  end
