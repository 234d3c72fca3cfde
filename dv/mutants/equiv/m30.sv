
  // fpd_first_read is read only in FPD_SEARCH, and FPD_SEARCH is entered
  // only from the FPD_THRESH branch that sets it
  reg first_read_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_read_written <= 1'b0;
    else if (!fpd_abort && (fpd_state == FPD_THRESH) && (fpd_drain == {DRAIN_W{1'b0}}))
      first_read_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && (fpd_state == FPD_SEARCH)) assert (first_read_written);
  end
