
  // xprod_valid_s7 is read only together with xprod_window_update_s7 or
  // xprod_noise_update_s7, and both come from xprod_tag_s7, which is still
  // at its reset value of zero in the first cycle after reset
  reg valid_s7_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s7_written <= 1'b0;
    else valid_s7_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && (xprod_window_update_s7 || xprod_noise_update_s7)) assert (valid_s7_written);
  end
