
  // angle_saturated reaches only the frame entry, which is taken only on
  // angle_push_frame. That needs angle_active, and the branch that sets
  // angle_active also writes angle_saturated.
  reg saturated_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) saturated_written <= 1'b0;
    else if (!(angle_abort || angle_push_frame) && aoa_xprod_done) saturated_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && angle_push_frame) assert (saturated_written);
  end
