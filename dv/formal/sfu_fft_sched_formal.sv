// Formal top of the engine after one reset cycle

module sfu_fft_sched_formal #(
    parameter FFT_N = 64,
    parameter SCRIPTED = 0,
    parameter ABORT_CYCLE = 0,
    parameter CHECK_CYCLE = 0
) (
    input logic clk,
    input logic [FFT_N/2-1:0] host_code,
    input logic any_code_commit,
    input logic any_rx_reset,
    input logic any_acc_ready,
    input logic [10:0] acq_acc_count,
    input logic [32*20-1:0] acq_acc_rd_data,
    input logic any_fpd_busy,
    input logic any_readout_busy,
    input logic any_cir_rd_en,
    input logic [$clog2(FFT_N)-5:0] cir_rd_group
);

  localparam CYCLE_W = 12;

  // reset held for the first cycle
  logic [CYCLE_W-1:0] cycle = '0;
  logic rst_n;

  always_ff @(posedge clk) if (cycle != '1) cycle <= cycle + 1'b1;
  assign rst_n = (cycle != '0);

  logic host_code_commit;
  logic host_rx_reset;
  logic acq_acc_ready;
  logic fpd_busy;
  logic host_readout_busy;
  logic cir_rd_en;
  logic fft_cir_done;
  logic fft_busy;

  // Scripted runs commit a code once and then offer frames back to back, with
  // one receive reset that aborts the first frame with writes in flight. With
  // the inputs fixed, a bounded check reaches the spectrum run and three
  // frame slots at every size in seconds.
  generate
    if (SCRIPTED) begin : g_scripted
      logic [1:0] frames_done;

      always_ff @(posedge clk) begin
        if (!rst_n) frames_done <= 2'd0;
        else if (fft_cir_done && frames_done != 2'd3) frames_done <= frames_done + 2'd1;
      end

      assign host_code_commit = (cycle == CYCLE_W'(1));
      assign host_rx_reset = (cycle == CYCLE_W'(ABORT_CYCLE));
      assign acq_acc_ready = (cycle >= CYCLE_W'(3));
      assign fpd_busy = 1'b0;
      assign host_readout_busy = 1'b0;
      assign cir_rd_en = 1'b0;

      // the abort hits a running frame, and two whole frames follow
      always_ff @(posedge clk) begin
        if (cycle == CYCLE_W'(ABORT_CYCLE)) a_script_abort : assert (fft_busy);
        if (cycle == CYCLE_W'(CHECK_CYCLE)) a_script_progress : assert (frames_done >= 2'd2);
      end
    end else begin : g_free
      assign host_code_commit = any_code_commit;
      assign host_rx_reset = any_rx_reset;
      assign acq_acc_ready = any_acc_ready;
      assign fpd_busy = any_fpd_busy;
      assign host_readout_busy = any_readout_busy;
      assign cir_rd_en = any_cir_rd_en;
    end
  endgenerate

  // unused outputs left open, so the datapath drops out of the model
  sfu_fft #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(20)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .host_code(host_code),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .acq_acc_ready(acq_acc_ready),
      .acq_acc_count(acq_acc_count),
      .fft_acc_rd_en(),
      .fft_acc_rd_addr(),
      .acq_acc_rd_data(acq_acc_rd_data),
      .fft_acc_release(),
      .fpd_busy(fpd_busy),
      .host_readout_busy(host_readout_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(),
      .fft_mem_request(),
      .fft_cir_done(fft_cir_done),
      .fft_cir_scale(),
      .fft_cir_sat(),
      .cir_rd_en(cir_rd_en),
      .cir_rd_group(cir_rd_group),
      .cir_rd_data()
  );

endmodule
