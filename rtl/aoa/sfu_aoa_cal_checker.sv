// Assertions for the calibration sequence, bound into sfu_aoa_cal

// A checker reads only some bits of the wide buses, and the reset that
// disables its properties also clears its own registers.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sfu_aoa_cal_checker (
    input logic clk,
    input logic rst_n,
    input logic host_cal_start,
    input logic host_cal_abort,
    input logic cal_frame_push,
    input logic [3:0] cal_frame_status,
    input logic [8:0] cal_frames,
    input logic cal_cordic_request,
    input logic cal_cordic_grant,
    input logic [1:0] aoa_cal_state,
    input logic [8:0] aoa_cal_count,
    input logic aoa_cal_done
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] RUNNING = 2'd1;
  localparam logic [1:0] DONE = 2'd2;
  localparam logic [1:0] ABORTED = 2'd3;

  wire usable = cal_frame_status == 4'd0 || cal_frame_status == 4'd2 || cal_frame_status == 4'd3;
  wire starting = host_cal_start && !host_cal_abort;

  // K is 1 to 256, and the count never passes it
  a_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    aoa_cal_state == RUNNING |-> cal_frames >= 9'd1 && cal_frames <= 9'd256);
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    aoa_cal_state != IDLE |-> aoa_cal_count <= cal_frames);

  // the count moves by one, on a usable push of a running sequence
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cal_count != $past(
      aoa_cal_count
  ) |-> aoa_cal_count == 9'd0 && $past(
      starting
  ) || aoa_cal_count == $past(
      aoa_cal_count
  ) + 9'd1 && $past(
      cal_frame_push && usable && aoa_cal_state == RUNNING && !host_cal_start && !host_cal_abort
  ));

  // start restarts from zero, abort stops only a running sequence
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    starting |=> aoa_cal_state == RUNNING && aoa_cal_count == 9'd0 && !aoa_cal_done);
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_cal_abort && aoa_cal_state == RUNNING |=> aoa_cal_state == ABORTED && !aoa_cal_done);
  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_cal_abort && aoa_cal_state != RUNNING |=> $stable(
      aoa_cal_state
  ));

  // done is a pulse that ends a running sequence after K frames
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cal_done |=> !aoa_cal_done);
  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    aoa_cal_done |-> aoa_cal_state == DONE && $past(
      aoa_cal_state
  ) == RUNNING && aoa_cal_count == cal_frames);
  a_done_only_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cal_state == DONE && $past(
      aoa_cal_state
  ) != DONE |-> aoa_cal_done);

  // the CORDIC request waits only while the state runs
  a_request_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_cordic_request |-> aoa_cal_state == RUNNING && aoa_cal_count == cal_frames);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_cordic_request && !cal_cordic_grant && !host_cal_start && !host_cal_abort |=>
      cal_cordic_request);

  c_done :
  cover property (@(posedge clk) aoa_cal_done);
  c_abort_running :
  cover property (@(posedge clk) host_cal_abort && aoa_cal_state == RUNNING);
  c_restart :
  cover property (@(posedge clk) starting && aoa_cal_state == RUNNING && aoa_cal_count != 0);
  c_start_with_push :
  cover property (@(posedge clk) starting && cal_frame_push && usable);
  c_unusable_frame :
  cover property (@(posedge clk) aoa_cal_state == RUNNING && cal_frame_push && !usable);
  c_many_frames :
  cover property (@(posedge clk) aoa_cal_done && cal_frames == 9'd256);

endmodule

bind sfu_aoa_cal sfu_aoa_cal_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_cal_start(host_cal_start),
    .host_cal_abort(host_cal_abort),
    .cal_frame_push(cal_frame_push),
    .cal_frame_status(cal_frame_status),
    .cal_frames(cal_frames),
    .cal_cordic_request(cal_cordic_request),
    .cal_cordic_grant(cal_cordic_grant),
    .aoa_cal_state(aoa_cal_state),
    .aoa_cal_count(aoa_cal_count),
    .aoa_cal_done(aoa_cal_done)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
