
  // angle_active is read only in angle_ready, where it counts only with
  // angle_searched. A search runs only after aoa_xprod_done, and every
  // aoa_xprod_done writes angle_active, as does every abort and push.
  reg active_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_written <= 1'b0;
    else if (angle_abort || angle_push_frame || aoa_xprod_done) active_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && angle_searched) assert (active_written);
  end
