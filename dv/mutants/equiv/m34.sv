
  // fft_seq_spec is read only while fft_seq_run is set and, through the write
  // delay, in fft_wr_frame_s9, which sfu_fft and its checker take only with
  // fft_wr_en_s9. Every start that sets fft_seq_run also writes it.
  reg spec_written;
  reg [WR_DELAY:0] spec_written_delay;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) spec_written <= 1'b0;
    else if (!fft_abort && (fft_frame_start || fft_spec_start)) spec_written <= 1'b1;
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) spec_written_delay <= {(WR_DELAY + 1) {1'b0}};
    else if (!fft_abort) spec_written_delay <= {spec_written_delay[WR_DELAY-1:0], spec_written};
  end
  initial assume (!rst_n);
  always @* begin
    if (rst_n && fft_seq_run) assert (spec_written);
    if (rst_n && (|fft_wr_en_s9)) assert (spec_written_delay[WR_DELAY]);
  end
