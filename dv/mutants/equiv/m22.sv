
  // interp_edge_wait is read only together with interp_mag_valid, and every
  // interp_mag_valid follows an interp_valid_s3, which sets it
  reg edge_wait_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edge_wait_written <= 1'b0;
    else if (interp_valid_s3) edge_wait_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && interp_mag_valid) assert (edge_wait_written);
  end
