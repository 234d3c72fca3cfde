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
    acq_ctrl_cycle,
    acq_ctrl_time,
    acq_det_hit,
    acq_det_phase,
    acq_trk_valid,
    acq_trk_lost,
    acq_marker_hit,
    acq_cfo_done,
    acq_cfo_step,
    acq_cfo_update,
    acq_cfo_update_step,
    acq_grid_end,
    acq_grid_jm,
    acq_grid_kused,
    acq_grid_slip_sum,
    acq_ctrl_restart,
    acq_ctrl_det_allow,
    acq_ctrl_track,
    acq_ctrl_guard,
    acq_ctrl_b0,
    acq_ctrl_stop,
    acq_ctrl_step,
    acq_ctrl_acc_target,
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
  input wire [ACQ_CYC_W-1:0] acq_ctrl_cycle;
  input wire [TIME_W-1:0] acq_ctrl_time;
  input wire acq_det_hit;
  input wire [ACQ_PHASE_W-1:0] acq_det_phase;
  input wire acq_trk_valid;
  input wire acq_trk_lost;
  input wire acq_marker_hit;
  input wire acq_cfo_done;
  input wire [NCO_W-1:0] acq_cfo_step;
  input wire acq_cfo_update;
  input wire [NCO_W-1:0] acq_cfo_update_step;
  input wire acq_grid_end;
  input wire [SYM_COUNT_W-1:0] acq_grid_jm;
  input wire [SYM_COUNT_W-1:0] acq_grid_kused;
  input wire [SLIP_SUM_W-1:0] acq_grid_slip_sum;
  output reg acq_ctrl_restart;
  output wire acq_ctrl_det_allow;
  output wire acq_ctrl_track;
  output wire [INDEX_W-1:0] acq_ctrl_guard;
  output reg acq_ctrl_b0;
  output reg acq_ctrl_stop;
  output reg signed [NCO_W-1:0] acq_ctrl_step;
  output reg [SYM_COUNT_W-1:0] acq_ctrl_acc_target;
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
  wire [INDEX_W-1:0] acq_guard_set = (cfg_guard == {INDEX_W{1'b0}}) ? GUARD_DEFAULT : ((cfg_guard > GUARD_LIMIT) ? GUARD_LIMIT : cfg_guard);
  wire [SYM_COUNT_W-1:0] acq_acc_set = ((cfg_acc_symbols == {SYM_COUNT_W{1'b0}}) || (cfg_acc_symbols > ACQ_ACC_MAX)) ? ACQ_ACC_MAX : cfg_acc_symbols;
  wire [SYM_COUNT_W-1:0] acq_min_set = (cfg_min_acc == {SYM_COUNT_W{1'b0}}) ? 1 : cfg_min_acc;

  reg [2:0] acq_fsm;
  reg [INDEX_W-1:0] acq_guard;
  reg [SYM_COUNT_W-1:0] acq_min_acc;
  reg [TIMEOUT_W-1:0] acq_symbols_seen;
  reg acq_marker_seen;
  reg acq_nco_done;
  reg [SETTLE_W-1:0] acq_settle;
  reg [ACQ_CYC_W-1:0] acq_b0_cycle;
  reg [2:0] acq_drain;

  assign acq_ctrl_guard = acq_guard;
  assign acq_ctrl_track = (acq_fsm == FSM_ACCUM) && !acq_marker_seen;
  assign acq_ctrl_det_allow = !acq_acc_ready;
  assign acq_dc_freeze = (acq_fsm == FSM_ACCUM) || (acq_fsm == FSM_DRAIN);
  assign acq_busy = (acq_fsm == FSM_ESTIMATE) || (acq_fsm == FSM_ACCUM) || (acq_fsm == FSM_DRAIN) || acq_acc_ready;

  // b0 cycle: aligned boundary less the guard rounded up to even
  wire [ACQ_CYC_W-1:0] acq_guard_half = acq_guard[ACQ_CYC_W:1] + {{(ACQ_CYC_W - 1) {1'b0}}, acq_guard[0]};
  wire [ACQ_CYC_W-1:0] acq_aligned_cycle = {acq_det_phase, 1'b0} + {{(ACQ_CYC_W - 2) {1'b0}}, 2'd2};
  wire [ACQ_CYC_W-1:0] acq_boundary_cycle = acq_aligned_cycle - acq_guard_half;

  wire acq_rx_on = cfg_rx_enable && !tsu_rx_suspend && !host_rx_reset;
  wire acq_in_frame = (acq_fsm == FSM_ESTIMATE) || (acq_fsm == FSM_ACCUM) || (acq_fsm == FSM_DRAIN);
  wire acq_timeout = acq_trk_valid && !acq_marker_seen && (acq_symbols_seen == ACQ_TIMEOUT_SYMBOLS - 1);
  wire acq_lost = acq_trk_lost && !acq_marker_seen;
  wire acq_b0_now = (acq_fsm == FSM_ESTIMATE) && acq_nco_done && (acq_settle == {SETTLE_W{1'b0}}) && (acq_ctrl_cycle == acq_b0_cycle);

  // end a frame with an error and search again
  task end_frame;
    input [RES_STATUS_W-1:0] status;
    begin
      acq_frame_done <= 1'b1;
      acq_frame_status <= status;
      acq_marker_symbol <= {SYM_COUNT_W{1'b0}};
      acq_slip_sum <= {SLIP_SUM_W{1'b0}};
      acq_acc_count <= {SYM_COUNT_W{1'b0}};
      acq_fsm <= FSM_SEARCH;
      acq_ctrl_restart <= 1'b1;
      acq_guard <= acq_guard_set;
      acq_nco_clear <= 1'b1;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_fsm <= FSM_IDLE;
      acq_guard <= GUARD_DEFAULT;
      acq_min_acc <= {{(SYM_COUNT_W - 1) {1'b0}}, 1'b1};
      acq_symbols_seen <= {TIMEOUT_W{1'b0}};
      acq_marker_seen <= 1'b0;
      acq_nco_done <= 1'b0;
      acq_settle <= {SETTLE_W{1'b0}};
      acq_b0_cycle <= {ACQ_CYC_W{1'b0}};
      acq_drain <= 3'd0;
      acq_ctrl_restart <= 1'b0;
      acq_ctrl_b0 <= 1'b0;
      acq_ctrl_stop <= 1'b0;
      acq_ctrl_step <= {NCO_W{1'b0}};
      acq_ctrl_acc_target <= ACQ_ACC_MAX;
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
      acq_ctrl_restart <= 1'b0;
      acq_ctrl_b0 <= 1'b0;
      acq_ctrl_stop <= 1'b0;
      acq_nco_clear <= 1'b0;
      acq_nco_add <= 1'b0;
      acq_frame_done <= 1'b0;

      if (fft_acc_release) begin
        acq_acc_ready <= 1'b0;
      end

      if (!acq_rx_on) begin
        // disable, suspend or receive-path reset
        if (acq_in_frame) begin
          end_frame(ST_RX_ABORTED);
        end
        if (acq_fsm != FSM_IDLE) begin
          acq_ctrl_restart <= 1'b1;
          acq_guard <= acq_guard_set;
        end
        acq_fsm <= FSM_IDLE;
        acq_nco_clear <= 1'b0;
        if (host_rx_reset) begin
          acq_acc_ready <= 1'b0;
          acq_acc_count <= {SYM_COUNT_W{1'b0}};
          acq_b0_time <= {TIME_W{1'b0}};
          acq_marker_symbol <= {SYM_COUNT_W{1'b0}};
          acq_slip_sum <= {SLIP_SUM_W{1'b0}};
        end
      end else begin
        case (acq_fsm)
          FSM_IDLE: begin
            acq_fsm <= FSM_SEARCH;
            acq_ctrl_restart <= 1'b1;
            acq_guard <= acq_guard_set;
            acq_nco_clear <= 1'b1;
          end

          FSM_SEARCH: begin
            if (acq_det_hit) begin
              acq_fsm <= FSM_ESTIMATE;
              acq_min_acc <= acq_min_set;
              acq_ctrl_acc_target <= acq_acc_set;
              acq_symbols_seen <= {TIMEOUT_W{1'b0}};
              acq_marker_seen <= 1'b0;
              acq_nco_done <= 1'b0;
            end
          end

          FSM_ESTIMATE: begin
            if (acq_trk_valid) begin
              acq_symbols_seen <= acq_symbols_seen + 1'b1;
            end
            if (acq_settle != {SETTLE_W{1'b0}}) begin
              acq_settle <= acq_settle - 1'b1;
            end
            if (acq_timeout) begin
              end_frame(ST_RX_MARKER_TIMEOUT);
            end else if (acq_lost) begin
              end_frame(ST_RX_LOST_LOCK);
            end else if (acq_marker_hit) begin
              end_frame(ST_RX_SHORT_PREAMBLE);
            end else if (acq_cfo_done && !acq_nco_done) begin
              acq_nco_done <= 1'b1;
              acq_settle <= ACQ_NCO_SETTLE;
              acq_nco_add <= 1'b1;
              acq_nco_step <= acq_cfo_step;
              acq_ctrl_step <= acq_cfo_step;
              acq_b0_cycle <= acq_boundary_cycle;
            end else if (acq_b0_now) begin
              acq_fsm <= FSM_ACCUM;
              acq_b0_time <= acq_ctrl_time;
              acq_ctrl_b0 <= 1'b1;
            end
          end

          FSM_ACCUM: begin
            if (acq_trk_valid) begin
              acq_symbols_seen <= acq_symbols_seen + 1'b1;
            end
            if (acq_timeout) begin
              end_frame(ST_RX_MARKER_TIMEOUT);
            end else if (acq_lost) begin
              end_frame(ST_RX_LOST_LOCK);
            end else if (acq_grid_end) begin
              acq_fsm <= FSM_DRAIN;
              acq_drain <= ACQ_ACC_DRAIN - 1;
              acq_marker_symbol <= acq_grid_jm;
              acq_slip_sum <= acq_grid_slip_sum;
              acq_acc_count <= acq_grid_kused;
            end else if (acq_marker_hit && !acq_marker_seen) begin
              acq_marker_seen <= 1'b1;
              acq_ctrl_stop   <= 1'b1;
            end else if (acq_cfo_update && !acq_marker_seen) begin
              acq_nco_add  <= 1'b1;
              acq_nco_step <= acq_cfo_update_step;
            end
          end

          FSM_DRAIN: begin
            acq_drain <= acq_drain - 1'b1;
            if (acq_drain == 3'd0) begin
              acq_frame_done <= 1'b1;
              acq_fsm <= FSM_SEARCH;
              acq_ctrl_restart <= 1'b1;
              acq_guard <= acq_guard_set;
              acq_nco_clear <= 1'b1;
              if (acq_acc_count < acq_min_acc) begin
                acq_frame_status <= ST_RX_SHORT_PREAMBLE;
              end else begin
                acq_frame_status <= ST_OK;
                acq_acc_ready <= 1'b1;
              end
            end
          end

          default: begin
            acq_fsm <= FSM_IDLE;
          end
        endcase
      end

      // reported state
      if (acq_acc_ready && !fft_acc_release) begin
        acq_state <= ACQ_ST_ENGINE;
      end else begin
        case (acq_fsm)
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
