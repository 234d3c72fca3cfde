// Assertions for the first-path detector, bound into sfu_fpd

// A checker reads only some bits of the wide buses, and the reset that
// disables its properties also clears its own registers.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sfu_fpd_checker #(
    parameter int FFT_N = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic host_rx_reset,
    input logic fft_cir_done,
    input logic fpd_cir_rd_en,
    input logic fpd_busy,
    input logic fpd_done,
    input logic fpd_found,
    input logic [31:0] fpd_first_path,
    input logic [31:0] fpd_peak_index,
    input logic [31:0] fpd_search_back
);

  localparam int ACC_WIDTH = 20;
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd_interp.vh"
  /* verilator lint_on UNUSEDPARAM */

  // both passes with the widest window, the third read, the core and a margin
  localparam int MAX_RUN = FFT_N / 8 + 48 + INTERP_LATENCY;

  // the engine hands over one CIR at a time
  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fft_cir_done |-> !fpd_busy);

  // read port only while the detector owns it
  a_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_cir_rd_en |-> fpd_busy);

  // done is a pulse, and busy has fallen with it
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_done |=> !fpd_done);
  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_done |-> !fpd_busy);
  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fpd_busy
  ) |-> fpd_done || $past(
      host_rx_reset
  ));
  // run length
  int busy_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles <= 0;
    else busy_cycles <= fpd_busy ? busy_cycles + 1 : 0;
  end

  a_run_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= MAX_RUN);

  // the first path lies on the interpolation grid of an edge in the window
  logic [31:0] window;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) window <= 0;
    else if (fft_cir_done && !fpd_busy)
      window <= (fpd_search_back == 0) ? FFT_N / 8 : fpd_search_back;
  end

  a_path_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpd_done && fpd_found |->
      ((((fpd_peak_index << 6) + 3 * 64 - fpd_first_path) & (FFT_N * 64 - 1)) <= (window + 5) * 64));

  c_path_found :
  cover property (@(posedge clk) fpd_done && fpd_found);
  c_no_path :
  cover property (@(posedge clk) fpd_done && !fpd_found);
  c_reset_in_run :
  cover property (@(posedge clk) fpd_busy && host_rx_reset);

endmodule

bind sfu_fpd sfu_fpd_checker #(
    .FFT_N(FFT_N)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_rx_reset(host_rx_reset),
    .fft_cir_done(fft_cir_done),
    .fpd_cir_rd_en(fpd_cir_rd_en),
    .fpd_busy(fpd_busy),
    .fpd_done(fpd_done),
    .fpd_found(fpd_found),
    .fpd_first_path(32'(fpd_first_path)),
    .fpd_peak_index(32'(fpd_peak_index)),
    .fpd_search_back(32'(cfg_search_back))
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
