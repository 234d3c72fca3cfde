// Protocol and invariant assertions of the host interface, bound to sfu_host

module sfu_host_checker #(
    parameter FIFO_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,

    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic [1:0] m_axis_tuser,

    input logic host_cmd_valid,
    input logic rng_cmd_ready,
    input logic host_cmd_type,
    input logic [39:0] host_cmd_rx1,
    input logic [39:0] host_cmd_tp,

    input logic [7:0] host_fifo_level,
    input logic host_fifo_empty,
    input logic host_fifo_full,
    input logic [127:0] host_fifo_head,
    input logic [127:0] host_fifo_stored_head,

    input logic host_readout_busy,
    input logic host_cir_rd_en,
    input logic fft_mem_request,
    input logic fft_busy,
    input logic fft_spectrum_busy,
    input logic host_rx_reset,

    input logic host_code_guard,
    input logic fpd_busy,
    input logic cfg_cir_capture,
    input logic tsu_rx_result_valid,
    input logic tsu_rx_result_cir
);

  // no transfer in reset
  // A simulation that starts every register from a random value sees no
  // edge on the synchronized reset when it starts low, so the registers
  // behind it only clear at the first clock. We check from the second
  // clock of a reset on; the hardware reset acts at once.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready)
  else $error("host: pready high in reset");

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_tvalid)
  else $error("host: tvalid high in reset");

  // APB request held through wait states
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("host: APB setup phase not followed by access");

  a_apb_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("host: APB request changed while waiting");

  a_apb_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("host: pslverr outside a completing access");

  // AXI4-Stream beat held until taken
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("host: stream beat changed while stalled");

  // command held until taken
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cmd_valid && !rng_cmd_ready |=> host_cmd_valid && $stable(
      host_cmd_type
  ) && $stable(
      host_cmd_rx1
  ) && $stable(
      host_cmd_tp
  ))
  else $error("host: command changed before it was taken");

  // command only inside its own access
  a_cmd_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) host_cmd_valid |-> psel && pwrite)
  else $error("host: command valid outside a command write");

  // FIFO level bounds
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) host_fifo_level <= FIFO_DEPTH)
  else $error("host: FIFO level above its depth");

  a_fifo_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (host_fifo_empty == (host_fifo_level == 0)) && (host_fifo_full == (host_fifo_level == FIFO_DEPTH)))
  else $error("host: FIFO flags disagree with its level");

  // The head register must match the slot under the read pointer. At depth 1
  // that slot is written a cycle late after a pop, so the check is skipped.
  a_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n || FIFO_DEPTH < 2)
      host_fifo_head == (host_fifo_empty ? 128'd0 : host_fifo_stored_head))
  else $error("host: FIFO head register differs from the stored head");

  // memory reads only while the readout holds the memory
  a_read_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) host_cir_rd_en |-> host_readout_busy)
  else $error("host: CIR read without holding the memory");

  a_no_read_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cir_rd_en |-> !fft_mem_request && !fft_busy && !fft_spectrum_busy && !host_rx_reset)
  else $error("host: CIR read while the engine requests the memory or computes the spectrum");

  a_release_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_mem_request && host_readout_busy |=> !host_readout_busy)
  else $error("host: memory held after a request");

  // code guard across the hand-overs of a frame
  // A code commit starts a spectrum run that computes in place in the CIR
  // banks, so the guard must cover every cycle in which a frame still needs
  // them: the cycle in which the engine hands the CIR to the detector, the
  // cycles from the detector's run of a captured frame to its RX result,
  // and the packet from that result to its last beat. The memory the
  // readout holds is covered in any case.
  a_guard_engine_to_detector :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_busy && !host_rx_reset ##1 !fft_busy |-> host_code_guard)
  else $error("host: code guard low as the engine hands the CIR to the detector");

  a_guard_detector_to_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      fpd_busy && cfg_cir_capture && !host_rx_reset && !(tsu_rx_result_valid && tsu_rx_result_cir)
      ##1 !fpd_busy
      |-> host_code_guard until_with
      ((tsu_rx_result_valid && tsu_rx_result_cir) || host_rx_reset || !cfg_cir_capture))
  else $error("host: code guard low between the detector's run and the RX result of a captured frame");

  a_guard_result_to_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      tsu_rx_result_valid && tsu_rx_result_cir && cfg_cir_capture
      |=> host_code_guard until_with (m_axis_tvalid && m_axis_tready && m_axis_tlast))
  else $error("host: code guard low between an RX result and the last beat of its packet");

  a_guard_covers_memory :
  assert property (@(posedge clk) disable iff (!rst_n) host_readout_busy |-> host_code_guard)
  else $error("host: code guard low while the readout holds the memory");

endmodule

bind sfu_host sfu_host_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .host_cmd_valid(host_cmd_valid),
    .rng_cmd_ready(rng_cmd_ready),
    .host_cmd_type(host_cmd_type),
    .host_cmd_rx1(host_cmd_rx1),
    .host_cmd_tp(host_cmd_tp),
    .host_fifo_level(host_fifo_level),
    .host_fifo_empty(host_fifo_empty),
    .host_fifo_full(host_fifo_full),
    .host_fifo_head(host_fifo_head),
    .host_fifo_stored_head(u_fifo.host_fifo_mem[u_fifo.host_fifo_rd_ptr]),
    .host_readout_busy(host_readout_busy),
    .host_cir_rd_en(host_cir_rd_en),
    .fft_mem_request(fft_mem_request),
    .fft_busy(fft_busy),
    .fft_spectrum_busy(fft_spectrum_busy),
    .host_rx_reset(host_rx_reset),
    .host_code_guard(u_apb.host_code_guard),
    .fpd_busy(fpd_busy),
    .cfg_cir_capture(cfg_cir_capture),
    .tsu_rx_result_valid(tsu_rx_result_valid),
    .tsu_rx_result_cir(tsu_rx_result_cir)
);
