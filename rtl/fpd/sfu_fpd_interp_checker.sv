// Assertions for the first-path interpolation core, bound into sfu_fpd_interp_core

module sfu_fpd_interp_checker #(
    parameter int FFT_N = 1024,
    parameter int MAG_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic fpd_interp_start,
    input logic [$clog2(FFT_N)-1:0] fpd_interp_edge_index,
    input logic fpd_interp_busy,
    input logic fpd_interp_done,
    input logic [$clog2(FFT_N)+5:0] fpd_interp_first_path,
    input logic fpd_interp_mag_valid,
    input logic fpd_interp_replay,
    input logic fpd_interp_found,
    input logic [MAG_W-1:0] fpd_interp_edge_mag,
    input logic [MAG_W-1:0] fpd_interp_pick_mid,
    input logic [MAG_W-1:0] fpd_interp_best_mag
);

  localparam int ACC_WIDTH = 20;
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd_interp.vh"
  /* verilator lint_on UNUSEDPARAM */

  // window of legal results after the edge sample e-1, in 1/64 sample
  localparam int LOW_OFFSET = (INTERP_FIRST << INTERP_STEP_BITS) - 4;
  localparam int HIGH_OFFSET = (INTERP_LAST << INTERP_STEP_BITS) + 4;

  logic pending;
  logic [POS_W-1:0] base_units;
  logic [POS_W-1:0] offset_units;

  // one operation in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      base_units <= '0;
    end else begin
      if (fpd_interp_start) begin
        pending <= 1'b1;
        base_units <= {fpd_interp_edge_index - 1'b1, {TIME_FRAC_W{1'b0}}};
      end else if (fpd_interp_done) begin
        pending <= 1'b0;
      end
    end
  end

  assign offset_units = fpd_interp_first_path - base_units;

  // handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_start |-> !fpd_interp_busy);
  a_busy_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_busy == pending);
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_done |-> pending);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_done |=> !fpd_interp_done);
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpd_interp_start |-> ##INTERP_LATENCY fpd_interp_done);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fpd_interp_busy, fpd_interp_done}));

  // result inside the searched span
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpd_interp_done |-> (offset_units >= POS_W'(LOW_OFFSET)) && (offset_units <= POS_W'(HIGH_OFFSET)));
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_done |-> !$isunknown(
      fpd_interp_first_path
  ));

  // The replayed edge point needs the free cycle between two points.
  a_replay_free :
  assert property (@(posedge clk) disable iff (!rst_n) fpd_interp_replay |-> !fpd_interp_mag_valid);

  // taken maximum never below the edge
  a_pick_above_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpd_interp_done && fpd_interp_found |-> fpd_interp_pick_mid >= fpd_interp_edge_mag);
  a_best_above_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpd_interp_done |-> fpd_interp_best_mag >= fpd_interp_edge_mag);

  c_done :
  cover property (@(posedge clk) fpd_interp_done);
  c_no_peak :
  cover property (@(posedge clk) fpd_interp_done && !fpd_interp_found);
  c_back_to_back :
  cover property (@(posedge clk) fpd_interp_done ##1 fpd_interp_start);

endmodule

bind sfu_fpd_interp_core sfu_fpd_interp_checker #(
    .FFT_N(FFT_N),
    .MAG_W(INTERP_MAG_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fpd_interp_start(fpd_interp_start),
    .fpd_interp_edge_index(fpd_interp_edge_index),
    .fpd_interp_busy(fpd_interp_busy),
    .fpd_interp_done(fpd_interp_done),
    .fpd_interp_first_path(fpd_interp_first_path),
    .fpd_interp_mag_valid(fpd_interp_mag_valid),
    .fpd_interp_replay(fpd_interp_replay),
    .fpd_interp_found(fpd_interp_found),
    .fpd_interp_edge_mag(fpd_interp_edge_mag),
    .fpd_interp_pick_mid(fpd_interp_pick_mid),
    .fpd_interp_best_mag(fpd_interp_best_mag)
);
