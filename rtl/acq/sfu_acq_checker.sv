// Handshake and invariant assertions of the acquisition unit, bound to sfu_acq

module sfu_acq_checker #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    host_rx_reset,
    fft_acc_rd_en,
    fft_acc_release,
    acq_frame_done,
    acq_frame_status,
    acq_b0_time,
    acq_acc_ready,
    acq_acc_sat,
    acq_busy,
    acq_nco_add,
    acq_dc_freeze,
    acq_acc_bank_rd,
    acq_acc_bank_wr,
    acq_acc_pending,
    acq_dly_running,
    acq_dly_underrun,
    acq_grid_drop,
    acq_grid_repeat,
    acq_det_hit,
    acq_det_phase
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input logic clk;
  input logic rst_n;
  input logic host_rx_reset;
  input logic fft_acc_rd_en;
  input logic fft_acc_release;
  input logic acq_frame_done;
  input logic [RES_STATUS_W-1:0] acq_frame_status;
  input logic [TIME_W-1:0] acq_b0_time;
  input logic acq_acc_ready;
  input logic acq_acc_sat;
  input logic acq_busy;
  input logic acq_nco_add;
  input logic acq_dc_freeze;
  input logic [BANKS-1:0] acq_acc_bank_rd;
  input logic [BANKS-1:0] acq_acc_bank_wr;
  input logic acq_acc_pending;
  input logic acq_dly_running;
  input logic acq_dly_underrun;
  input logic acq_grid_drop;
  input logic acq_grid_repeat;
  input logic acq_det_hit;
  input logic [ACQ_PHASE_W-1:0] acq_det_phase;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // accumulator banks
  a_read_pair :
  assert property ($countones(acq_acc_bank_rd) == 0 || $countones(acq_acc_bank_rd) == 2)
  else $error("accumulator read touches %0d banks", $countones(acq_acc_bank_rd));

  a_write_pair :
  assert property ($countones(acq_acc_bank_wr) == 0 || $countones(acq_acc_bank_wr) == 2)
  else $error("accumulator write touches %0d banks", $countones(acq_acc_bank_wr));

  a_frozen_no_write :
  assert property (acq_acc_ready |-> acq_acc_bank_wr == 16'd0)
  else $error("accumulator written while the engine owns it");

  a_frozen_no_read :
  assert property (acq_acc_ready |-> acq_acc_bank_rd == 16'd0)
  else $error("accumulator read-modify-write while the engine owns it");

  a_ready_after_drain :
  assert property ($rose(acq_acc_ready) |-> !acq_acc_pending)
  else $error("accumulator handed over with writes in flight");

  // The saturation flag moves only with accumulator work in flight, and
  // none is left when a drained frame ends, so the flag is final there.
  a_sat_with_work :
  assert property (!acq_acc_pending |=> $stable(acq_acc_sat))
  else $error("saturation flag changed with no accumulator work in flight");

  a_sat_final_at_done :
  assert property (acq_frame_done && acq_frame_status inside {ST_OK, ST_RX_SHORT_PREAMBLE}
      |-> !acq_acc_pending)
  else $error("frame_done with accumulator writes in flight");

  // ownership handshake
  a_ready_held :
  assert property (acq_acc_ready && !fft_acc_release && !host_rx_reset |=> acq_acc_ready)
  else $error("acc_ready dropped without a release");

  a_ready_with_done :
  assert property ($rose(acq_acc_ready) |-> acq_frame_done && acq_frame_status == ST_OK)
  else $error("acc_ready rose without an OK frame_done");

  a_engine_reads_owned :
  assert property (fft_acc_rd_en |-> acq_acc_ready)
  else $error("engine read of the accumulator it does not own");

  a_busy_while_ready :
  assert property (acq_acc_ready |-> acq_busy)
  else $error("acc_ready without busy");

  // frame results
  a_done_pulse :
  assert property (acq_frame_done |=> !acq_frame_done)
  else $error("frame_done longer than one cycle");

  a_done_status :
  assert property (acq_frame_done |-> acq_frame_status inside {ST_OK, ST_RX_LOST_LOCK,
      ST_RX_MARKER_TIMEOUT, ST_RX_SHORT_PREAMBLE, ST_RX_ABORTED})
  else $error("frame_done with status %0d", acq_frame_status);

  a_b0_on_cycle :
  assert property (acq_frame_done && acq_frame_status == ST_OK |-> acq_b0_time[6:0] == 7'd0)
  else $error("b0 time not on a cycle");

  a_nco_add_in_frame :
  assert property (acq_nco_add |-> acq_busy)
  else $error("NCO step outside a frame");

  a_freeze_in_frame :
  assert property (acq_dc_freeze |-> acq_busy)
  else $error("DC freeze outside a frame");

  // delay queue
  a_queue_fill :
  assert property (acq_dly_running |-> !acq_dly_underrun)
  else $error("delay queue below three samples");

  a_one_slip :
  assert property (!(acq_grid_drop && acq_grid_repeat))
  else $error("drop and repeat in one cycle");

  // chip-phase tracking
  logic [ACQ_PHASE_W-1:0] acq_phase_last;
  logic [ACQ_PHASE_W-1:0] acq_phase_step;

  always_ff @(posedge clk) acq_phase_last <= acq_det_phase;
  assign acq_phase_step = acq_det_phase - acq_phase_last;

  a_track_step :
  assert property (!acq_det_hit |-> acq_phase_step inside {'0, ACQ_PHASE_W'(1), '1})
  else
    $error(
        "tracked phase moved from %0d to %0d", $sampled(acq_phase_last), $sampled(acq_det_phase)
    );

endmodule

bind sfu_acq sfu_acq_checker #(
    .FFT_N(FFT_N),
    .ACC_WIDTH(ACC_WIDTH)
) u_acq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_rx_reset(host_rx_reset),
    .fft_acc_rd_en(fft_acc_rd_en),
    .fft_acc_release(fft_acc_release),
    .acq_frame_done(acq_frame_done),
    .acq_frame_status(acq_frame_status),
    .acq_b0_time(acq_b0_time),
    .acq_acc_ready(acq_acc_ready),
    .acq_acc_sat(acq_acc_sat),
    .acq_busy(acq_busy),
    .acq_nco_add(acq_nco_add),
    .acq_dc_freeze(acq_dc_freeze),
    .acq_acc_bank_rd(acq_acc_bank_rd),
    .acq_acc_bank_wr(acq_acc_bank_wr),
    .acq_acc_pending(acq_acc_pending),
    .acq_dly_running(acq_dly_running),
    .acq_dly_underrun(acq_dly_underrun),
    .acq_grid_drop(acq_grid_drop),
    .acq_grid_repeat(acq_grid_repeat),
    .acq_det_hit(acq_det_hit),
    .acq_det_phase(acq_det_phase)
);
