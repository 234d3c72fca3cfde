// Frame control of the acquisition unit.
// We walk each frame from search through detection, the carrier estimate and
// the NCO update to the b0 boundary, then let the grid accumulate until the
// marker. Every end of a frame after detection, good or not, gives one
// frame_done, and a good frame hands the banks to the engine until release.

module sfu_acq_ctrl #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    cfg_rx_enable,
    cfg_acc_symbols,
    cfg_min_acc,
    cfg_guard,
    host_rx_reset,
    tsu_rx_suspend,
    fft_acc_release,
    ctrl_cycle,
    ctrl_time,
    det_hit,
    det_phase,
    trk_valid,
    trk_lost,
    marker_hit,
    cfo_done,
    cfo_step,
    cfo_update,
    cfo_update_step,
    grid_end,
    grid_jm,
    grid_kused,
    grid_slip_sum,
    ctrl_restart,
    ctrl_det_allow,
    ctrl_track,
    ctrl_guard,
    ctrl_b0,
    ctrl_stop,
    ctrl_step,
    ctrl_acc_target,
    acq_dc_freeze,
    acq_nco_clear,
    acq_nco_add,
    acq_nco_step,
    acq_state,
    acq_busy,
    acq_frame_done,
    acq_frame_status,
    acq_b0_time,
    acq_marker_symbol,
    acq_slip_sum,
    acq_acc_ready,
    acq_acc_count
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire cfg_rx_enable;
  input wire [SYM_COUNT_W-1:0] cfg_acc_symbols;
  input wire [SYM_COUNT_W-1:0] cfg_min_acc;
  input wire [INDEX_W-1:0] cfg_guard;
  input wire host_rx_reset;
  input wire tsu_rx_suspend;
  input wire fft_acc_release;
  input wire [ACQ_CYC_W-1:0] ctrl_cycle;
  input wire [TIME_W-1:0] ctrl_time;
  input wire det_hit;
  input wire [ACQ_PHASE_W-1:0] det_phase;
  input wire trk_valid;
  input wire trk_lost;
  input wire marker_hit;
  input wire cfo_done;
  input wire [NCO_W-1:0] cfo_step;
  input wire cfo_update;
  input wire [NCO_W-1:0] cfo_update_step;
  input wire grid_end;
  input wire [SYM_COUNT_W-1:0] grid_jm;
  input wire [SYM_COUNT_W-1:0] grid_kused;
  input wire [SLIP_SUM_W-1:0] grid_slip_sum;
  output reg ctrl_restart;
  output wire ctrl_det_allow;
  output wire ctrl_track;
  output wire [INDEX_W-1:0] ctrl_guard;
  output reg ctrl_b0;
  output reg ctrl_stop;
  output reg signed [NCO_W-1:0] ctrl_step;
  output reg [SYM_COUNT_W-1:0] ctrl_acc_target;
  output wire acq_dc_freeze;
  output reg acq_nco_clear;
  output reg acq_nco_add;
  output reg [NCO_W-1:0] acq_nco_step;
  output reg [ACQ_STATE_W-1:0] acq_state;
  output wire acq_busy;
  output reg acq_frame_done;
  output reg [RES_STATUS_W-1:0] acq_frame_status;
  output reg [TIME_W-1:0] acq_b0_time;
  output reg [SYM_COUNT_W-1:0] acq_marker_symbol;
  output reg [SLIP_SUM_W-1:0] acq_slip_sum;
  output reg acq_acc_ready;
  output reg [SYM_COUNT_W-1:0] acq_acc_count;

  localparam [2:0] FSM_IDLE = 3'd0;
  localparam [2:0] FSM_SEARCH = 3'd1;
  localparam [2:0] FSM_ESTIMATE = 3'd2;
  localparam [2:0] FSM_ACCUM = 3'd3;
  localparam [2:0] FSM_DRAIN = 3'd4;
  localparam [INDEX_W-1:0] GUARD_DEFAULT = 1 << (LOG2N - 3);
  localparam [INDEX_W-1:0] GUARD_LIMIT = 1 << (LOG2N - 2);
  localparam SETTLE_W = 6;
  localparam TIMEOUT_W = SYM_COUNT_W;

  // host settings with their defaults
  wire [INDEX_W-1:0] guard_set = (cfg_guard == {INDEX_W{1'b0}}) ? GUARD_DEFAULT : ((cfg_guard > GUARD_LIMIT) ? GUARD_LIMIT : cfg_guard);
  wire [SYM_COUNT_W-1:0] acc_set = ((cfg_acc_symbols == {SYM_COUNT_W{1'b0}}) || (cfg_acc_symbols > ACQ_ACC_MAX)) ? ACQ_ACC_MAX : cfg_acc_symbols;
  wire [SYM_COUNT_W-1:0] min_set = (cfg_min_acc == {SYM_COUNT_W{1'b0}}) ? 1 : cfg_min_acc;

  reg [2:0] fsm;
  reg [INDEX_W-1:0] guard;
  reg [SYM_COUNT_W-1:0] min_acc;
  reg [TIMEOUT_W-1:0] symbols_seen;
  reg marker_seen;
  reg nco_done;
  reg [SETTLE_W-1:0] settle;
  reg [ACQ_CYC_W-1:0] b0_cycle;
  reg [2:0] drain;

  assign ctrl_guard = guard;
  assign ctrl_track = (fsm == FSM_ACCUM) && !marker_seen;
  assign ctrl_det_allow = !acq_acc_ready;
  assign acq_dc_freeze = (fsm == FSM_ACCUM) || (fsm == FSM_DRAIN);
  assign acq_busy = (fsm == FSM_ESTIMATE) || (fsm == FSM_ACCUM) || (fsm == FSM_DRAIN) || acq_acc_ready;

  // b0 cycle: aligned boundary less the guard rounded up to even
  wire [ACQ_CYC_W-1:0] guard_half = guard[ACQ_CYC_W:1] + {{(ACQ_CYC_W - 1) {1'b0}}, guard[0]};
  wire [ACQ_CYC_W-1:0] aligned_cycle = {det_phase, 1'b0} + {{(ACQ_CYC_W - 2) {1'b0}}, 2'd2};
  wire [ACQ_CYC_W-1:0] boundary_cycle = aligned_cycle - guard_half;

  wire rx_on = cfg_rx_enable && !tsu_rx_suspend && !host_rx_reset;
  wire in_frame = (fsm == FSM_ESTIMATE) || (fsm == FSM_ACCUM) || (fsm == FSM_DRAIN);
  wire timeout = trk_valid && !marker_seen && (symbols_seen == ACQ_TIMEOUT_SYMBOLS - 1);
  wire lost = trk_lost && !marker_seen;
  wire b0_now = (fsm == FSM_ESTIMATE) && nco_done && (settle == {SETTLE_W{1'b0}}) && (ctrl_cycle == b0_cycle);

  // end a frame with an error and search again
  task end_frame;
    input [RES_STATUS_W-1:0] status;
    begin
      acq_frame_done <= 1'b1;
      acq_frame_status <= status;
      acq_marker_symbol <= {SYM_COUNT_W{1'b0}};
      acq_slip_sum <= {SLIP_SUM_W{1'b0}};
      acq_acc_count <= {SYM_COUNT_W{1'b0}};
      fsm <= FSM_SEARCH;
      ctrl_restart <= 1'b1;
      guard <= guard_set;
      acq_nco_clear <= 1'b1;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsm <= FSM_IDLE;
      guard <= GUARD_DEFAULT;
      min_acc <= {{(SYM_COUNT_W - 1) {1'b0}}, 1'b1};
      symbols_seen <= {TIMEOUT_W{1'b0}};
      marker_seen <= 1'b0;
      nco_done <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
      b0_cycle <= {ACQ_CYC_W{1'b0}};
      drain <= 3'd0;
      ctrl_restart <= 1'b0;
      ctrl_b0 <= 1'b0;
      ctrl_stop <= 1'b0;
      ctrl_step <= {NCO_W{1'b0}};
      ctrl_acc_target <= ACQ_ACC_MAX;
      acq_nco_clear <= 1'b0;
      acq_nco_add <= 1'b0;
      acq_nco_step <= {NCO_W{1'b0}};
      acq_state <= ACQ_ST_IDLE;
      acq_frame_done <= 1'b0;
      acq_frame_status <= ST_OK;
      acq_b0_time <= {TIME_W{1'b0}};
      acq_marker_symbol <= {SYM_COUNT_W{1'b0}};
      acq_slip_sum <= {SLIP_SUM_W{1'b0}};
      acq_acc_ready <= 1'b0;
      acq_acc_count <= {SYM_COUNT_W{1'b0}};
    end else begin
      ctrl_restart <= 1'b0;
      ctrl_b0 <= 1'b0;
      ctrl_stop <= 1'b0;
      acq_nco_clear <= 1'b0;
      acq_nco_add <= 1'b0;
      acq_frame_done <= 1'b0;

      if (fft_acc_release) begin
        acq_acc_ready <= 1'b0;
      end

      if (!rx_on) begin
        // disable, suspend or receive-path reset
        if (in_frame) begin
          end_frame(ST_RX_ABORTED);
        end
        if (fsm != FSM_IDLE) begin
          ctrl_restart <= 1'b1;
          guard <= guard_set;
        end
        fsm <= FSM_IDLE;
        acq_nco_clear <= 1'b0;
        if (host_rx_reset) begin
          acq_acc_ready <= 1'b0;
          acq_acc_count <= {SYM_COUNT_W{1'b0}};
          acq_b0_time <= {TIME_W{1'b0}};
          acq_marker_symbol <= {SYM_COUNT_W{1'b0}};
          acq_slip_sum <= {SLIP_SUM_W{1'b0}};
        end
      end else begin
        case (fsm)
          FSM_IDLE: begin
            fsm <= FSM_SEARCH;
            ctrl_restart <= 1'b1;
            guard <= guard_set;
            acq_nco_clear <= 1'b1;
          end

          FSM_SEARCH: begin
            if (det_hit) begin
              fsm <= FSM_ESTIMATE;
              min_acc <= min_set;
              ctrl_acc_target <= acc_set;
              symbols_seen <= {TIMEOUT_W{1'b0}};
              marker_seen <= 1'b0;
              nco_done <= 1'b0;
            end
          end

          FSM_ESTIMATE: begin
            if (trk_valid) begin
              symbols_seen <= symbols_seen + 1'b1;
            end
            if (settle != {SETTLE_W{1'b0}}) begin
              settle <= settle - 1'b1;
            end
            if (timeout) begin
              end_frame(ST_RX_MARKER_TIMEOUT);
            end else if (lost) begin
              end_frame(ST_RX_LOST_LOCK);
            end else if (marker_hit) begin
              end_frame(ST_RX_SHORT_PREAMBLE);
            end else if (cfo_done && !nco_done) begin
              nco_done <= 1'b1;
              settle <= ACQ_NCO_SETTLE;
              acq_nco_add <= 1'b1;
              acq_nco_step <= cfo_step;
              ctrl_step <= cfo_step;
              b0_cycle <= boundary_cycle;
            end else if (b0_now) begin
              fsm <= FSM_ACCUM;
              acq_b0_time <= ctrl_time;
              ctrl_b0 <= 1'b1;
            end
          end

          FSM_ACCUM: begin
            if (trk_valid) begin
              symbols_seen <= symbols_seen + 1'b1;
            end
            if (timeout) begin
              end_frame(ST_RX_MARKER_TIMEOUT);
            end else if (lost) begin
              end_frame(ST_RX_LOST_LOCK);
            end else if (grid_end) begin
              fsm <= FSM_DRAIN;
              drain <= ACQ_ACC_DRAIN - 1;
              acq_marker_symbol <= grid_jm;
              acq_slip_sum <= grid_slip_sum;
              acq_acc_count <= grid_kused;
            end else if (marker_hit && !marker_seen) begin
              marker_seen <= 1'b1;
              ctrl_stop   <= 1'b1;
            end else if (cfo_update && !marker_seen) begin
              acq_nco_add  <= 1'b1;
              acq_nco_step <= cfo_update_step;
            end
          end

          FSM_DRAIN: begin
            drain <= drain - 1'b1;
            if (drain == 3'd0) begin
              acq_frame_done <= 1'b1;
              fsm <= FSM_SEARCH;
              ctrl_restart <= 1'b1;
              guard <= guard_set;
              acq_nco_clear <= 1'b1;
              if (acq_acc_count < min_acc) begin
                acq_frame_status <= ST_RX_SHORT_PREAMBLE;
              end else begin
                acq_frame_status <= ST_OK;
                acq_acc_ready <= 1'b1;
              end
            end
          end

          default: begin
            fsm <= FSM_IDLE;
          end
        endcase
      end

      // reported state
      if (acq_acc_ready && !fft_acc_release) begin
        acq_state <= ACQ_ST_ENGINE;
      end else begin
        case (fsm)
          FSM_SEARCH: acq_state <= ACQ_ST_SEARCH;
          FSM_ESTIMATE: acq_state <= ACQ_ST_ESTIMATE;
          FSM_ACCUM: acq_state <= ACQ_ST_ACCUM;
          FSM_DRAIN: acq_state <= ACQ_ST_ACCUM;
          default: acq_state <= ACQ_ST_IDLE;
        endcase
      end
    end
  end

endmodule
