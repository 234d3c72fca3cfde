// Assertions for the angle unit, bound into sfu_aoa_angle

// A checker reads only some bits of the wide buses, and the reset that
// disables its properties also clears its own registers.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sfu_aoa_angle_checker #(
    parameter int WINDOW = 32,
    parameter int LATENCY_MAX = 150
) (
    input logic clk,
    input logic rst_n,
    input logic host_rx_reset,
    input logic aoa_acq_end,
    input logic [3:0] aoa_acq_end_status,
    input logic aoa_xprod_done,
    input logic [5:0] aoa_angle_rd_tap,
    input logic aoa_result_push,
    input logic [319:0] aoa_result_entry,
    input logic cal_cordic_request,
    input logic cal_cordic_grant
);

  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_NO_PATH = 4'd1;
  localparam logic [3:0] ST_SATURATED = 4'd4;

  // a frame is owed a push from its end, and its products are in from done
  logic owed;
  logic products_in;
  logic ok_end_in;
  int waited;

  wire error_end = aoa_acq_end && aoa_acq_end_status != ST_OK;
  wire ok_end = aoa_acq_end && aoa_acq_end_status == ST_OK;
  wire [3:0] pushed_status = aoa_result_entry[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 1'b0;
      products_in <= 1'b0;
      ok_end_in <= 1'b0;
      waited <= 0;
    end else begin
      if (aoa_result_push || host_rx_reset || error_end) begin
        products_in <= 1'b0;
        ok_end_in   <= 1'b0;
      end else begin
        if (aoa_xprod_done) products_in <= 1'b1;
        if (ok_end) ok_end_in <= 1'b1;
      end
      if (aoa_acq_end) owed <= 1'b1;
      else if (aoa_result_push) owed <= 1'b0;
      waited <= (products_in && ok_end_in && !aoa_result_push) ? waited + 1 : 0;
    end
  end

  // read addresses are window taps
  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(aoa_angle_rd_tap) < WINDOW);

  // one push for every frame end, and none without one
  a_push_owed :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_result_push |-> owed);
  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_result_push |=> !aoa_result_push);
  a_ok_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) ok_end |-> !owed);

  // an error end pushes its status and tag alone, in the next cycle
  a_error_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_end |=> aoa_result_push && pushed_status == $past(
      aoa_acq_end_status
  ) && aoa_result_entry[319:16] == '0 && aoa_result_entry[7:4] == '0);

  // a frame's push within its bound once products and end are both in
  a_push_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= LATENCY_MAX);

  // With the OK end in before done, the push comes W + 63 cycles after done
  // for a frame with a path and W + 11 for one without.
  logic timed;
  int since_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed <= 1'b0;
      since_done <= 0;
    end else begin
      if (aoa_result_push || host_rx_reset || error_end) timed <= 1'b0;
      else if (aoa_xprod_done && ok_end_in) timed <= 1'b1;
      since_done <= aoa_xprod_done ? 1 : since_done + 1;
    end
  end

  a_push_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    aoa_result_push && timed |-> since_done == WINDOW + 63 || since_done == WINDOW + 11);
  a_push_time_bound :
  assert property (@(posedge clk) disable iff (!rst_n) timed |-> since_done <= WINDOW + 63);

  // the product unit hands over one frame at a time
  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_xprod_done |-> !products_in);

  // a frame without a path carries no path fields
  a_no_path_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    aoa_result_push && pushed_status == ST_NO_PATH |->
      aoa_result_entry[32+:160] == '0 && aoa_result_entry[224+:8] == '0);

  // frame entries carry the frame codes only
  a_frame_status :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_result_push && !$past(
      error_end
  ) |-> pushed_status <= ST_SATURATED);

  // the calibration's CORDIC request is taken within a cycle
  a_cal_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    cal_cordic_request && !cal_cordic_grant |=> cal_cordic_grant || !cal_cordic_request);

  c_status_ok :
  cover property (@(posedge clk) aoa_result_push && pushed_status == 4'd0);
  c_status_no_path :
  cover property (@(posedge clk) aoa_result_push && pushed_status == 4'd1);
  c_status_first_tap :
  cover property (@(posedge clk) aoa_result_push && pushed_status == 4'd2);
  c_status_outside :
  cover property (@(posedge clk) aoa_result_push && pushed_status == 4'd3);
  c_status_saturated :
  cover property (@(posedge clk) aoa_result_push && pushed_status == 4'd4);
  c_error_in_run :
  cover property (@(posedge clk) error_end && products_in);
  c_reset_in_run :
  cover property (@(posedge clk) host_rx_reset && products_in);
  c_late_end :
  cover property (@(posedge clk) ok_end && products_in);
  c_cal_waits :
  cover property (@(posedge clk) cal_cordic_request && !cal_cordic_grant);

endmodule

bind sfu_aoa_angle sfu_aoa_angle_checker #(
    .WINDOW(WINDOW),
    .LATENCY_MAX(AOA_ANGLE_LATENCY_MAX)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_rx_reset(host_rx_reset),
    .aoa_acq_end(aoa_acq_end),
    .aoa_acq_end_status(aoa_acq_end_status),
    .aoa_xprod_done(aoa_xprod_done),
    .aoa_angle_rd_tap(aoa_angle_rd_tap),
    .aoa_result_push(aoa_result_push),
    .aoa_result_entry(aoa_result_entry),
    .cal_cordic_request(cal_cordic_request),
    .cal_cordic_grant(cal_cordic_grant)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
