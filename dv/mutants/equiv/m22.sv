
  // fpd_interp_edge_wait is read only together with fpd_interp_mag_valid, and every
  // fpd_interp_mag_valid follows an fpd_interp_valid_s3, which sets it
  reg edge_wait_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edge_wait_written <= 1'b0;
    else if (fpd_interp_valid_s3) edge_wait_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && fpd_interp_mag_valid) assert (edge_wait_written);
  end
