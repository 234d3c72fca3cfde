
  // The fault changes only the default of the read mux, which is seen only
  // when pool_done_ptr matches no divider
  initial assume (!rst_n);
  always @* begin
    if (rst_n) assert (pool_done_ptr <= LAST_INDEX);
  end
