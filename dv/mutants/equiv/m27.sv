
  // m_axis_tlast is an output only and is written in every cycle with
  // host_rdo_out_ready, the only cycles in which m_axis_tvalid can rise
  reg tlast_written;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tlast_written <= 1'b0;
    else if (host_rdo_out_ready) tlast_written <= 1'b1;
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && m_axis_tvalid) assert (tlast_written);
  end
