// Timestamp and transmit scheduler.
// We accept a delayed transmit request after a short check of its lead,
// launch the ternary preamble and the negated marker when the system time
// equals the launch cycle, and time-stamp the frame at completion. On the
// receive side we turn the marker symbol, the mean slip and the detector's
// first path into an RX timestamp, and we keep both kinds of timestamp in
// small tag-indexed buffers that the ranging unit reads.

module sfu_tsu #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    sys_time,

    cfg_rx_enable,
    cfg_ant_delay_rx,
    cfg_ant_delay_tx,
    cfg_turnaround,

    host_code,
    host_rx_reset,
    host_tx_abort,
    host_rx_tag_load,
    host_rx_tag_value,
    host_tx_req,
    host_tx_time,
    host_tx_symbols,
    host_tx_tag,

    acq_frame_done,
    acq_frame_status,
    acq_b0_time,
    acq_marker_symbol,
    acq_acc_count,
    acq_acc_sat,
    acq_slip_sum,

    fpd_done,
    fpd_found,
    fpd_first_path,
    fpd_peak_mag,

    tsu_rx_suspend,
    tsu_tx_pending,
    tsu_tx_active,

    dac_pulse_valid,
    dac_pulse_lane,
    dac_pulse_neg,
    dac_fine_delay,
    dac_tx_active,
    dac_payload_start,

    tsu_rx_result_valid,
    tsu_rx_result_cir,
    tsu_rx_result_entry,
    tsu_tx_result_valid,
    tsu_tx_result_entry,

    rng_lookup_valid,
    rng_lookup_tx1_tag,
    rng_lookup_rx2_tag,
    rng_lookup_tx3_tag,
    tsu_lookup_tx1_time,
    tsu_lookup_tx1_hit,
    tsu_lookup_rx2_time,
    tsu_lookup_rx2_drift2,
    tsu_lookup_rx2_hit,
    tsu_lookup_tx3_time,
    tsu_lookup_tx3_hit
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_tsu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [TIME_W-1:0] sys_time;

  input wire cfg_rx_enable;
  input wire [ANT_DELAY_W-1:0] cfg_ant_delay_rx;
  input wire [ANT_DELAY_W-1:0] cfg_ant_delay_tx;
  input wire [TURNAROUND_W-1:0] cfg_turnaround;

  input wire [CODE_W-1:0] host_code;
  input wire host_rx_reset;
  input wire host_tx_abort;
  input wire host_rx_tag_load;
  input wire [TAG_W-1:0] host_rx_tag_value;
  input wire host_tx_req;
  input wire [TIME_W-1:0] host_tx_time;
  input wire [SYM_COUNT_W-1:0] host_tx_symbols;
  input wire [TAG_W-1:0] host_tx_tag;

  input wire acq_frame_done;
  input wire [RES_STATUS_W-1:0] acq_frame_status;
  input wire [TIME_W-1:0] acq_b0_time;
  input wire [SYM_COUNT_W-1:0] acq_marker_symbol;
  input wire [SYM_COUNT_W-1:0] acq_acc_count;
  input wire acq_acc_sat;
  input wire [SLIP_SUM_W-1:0] acq_slip_sum;

  input wire fpd_done;
  input wire fpd_found;
  input wire [POS_W-1:0] fpd_first_path;
  input wire [PEAK_W-1:0] fpd_peak_mag;

  output wire tsu_rx_suspend;
  output wire tsu_tx_pending;
  output wire tsu_tx_active;

  output wire dac_pulse_valid;
  output wire dac_pulse_lane;
  output wire dac_pulse_neg;
  output wire [FINE_DELAY_W-1:0] dac_fine_delay;
  output wire dac_tx_active;
  output wire dac_payload_start;

  output reg tsu_rx_result_valid;
  output reg tsu_rx_result_cir;
  output reg [ENTRY_W-1:0] tsu_rx_result_entry;
  output reg tsu_tx_result_valid;
  output reg [ENTRY_W-1:0] tsu_tx_result_entry;

  input wire rng_lookup_valid;
  input wire [TAG_W-1:0] rng_lookup_tx1_tag;
  input wire [TAG_W-1:0] rng_lookup_rx2_tag;
  input wire [TAG_W-1:0] rng_lookup_tx3_tag;
  output wire [TIME_W-1:0] tsu_lookup_tx1_time;
  output wire tsu_lookup_tx1_hit;
  output wire [TIME_W-1:0] tsu_lookup_rx2_time;
  output wire [DRIFT2_W-1:0] tsu_lookup_rx2_drift2;
  output wire tsu_lookup_rx2_hit;
  output wire [TIME_W-1:0] tsu_lookup_tx3_time;
  output wire tsu_lookup_tx3_hit;

  // Result entry with the controller field left at zero.
  function [ENTRY_W-1:0] tsu_entry;
    input [RES_TYPE_W-1:0] entry_type;
    input [RES_STATUS_W-1:0] entry_status;
    input [TAG_W-1:0] entry_tag;
    input [TIME_W-1:0] entry_time;
    input [ENTRY_VALUE24_W-1:0] entry_value24;
    input [ENTRY_VALUE32_W-1:0] entry_value32;
    begin
      tsu_entry = {ENTRY_W{1'b0}};
      tsu_entry[ENTRY_TYPE_LSB+:RES_TYPE_W] = entry_type;
      tsu_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] = entry_status;
      tsu_entry[ENTRY_TAG_LSB+:TAG_W] = entry_tag;
      tsu_entry[ENTRY_TIME_LSB+:TIME_W] = entry_time;
      tsu_entry[ENTRY_VALUE24_LSB+:ENTRY_VALUE24_W] = entry_value24;
      tsu_entry[ENTRY_VALUE32_LSB+:ENTRY_VALUE32_W] = entry_value32;
    end
  endfunction

  // The receiver enable and the peak magnitude are not needed here, because
  // acquisition and the host already act on them. Time bits 6:0 are zero.
  wire tsu_unused_inputs;
  assign tsu_unused_inputs = cfg_rx_enable ^ (^fpd_peak_mag) ^ (^sys_time[TIME_CYCLE_LSB-1:0]);

  wire [TIME_CYCLE_W-1:0] tsu_now_cycle;
  assign tsu_now_cycle = sys_time[TIME_W-1:TIME_CYCLE_LSB];

  // Transmit request and frame registers

  reg [TX_STATE_W-1:0] tsu_tx_state;
  reg [1:0] tsu_tx_check_count;
  reg [TIME_W-1:0] tsu_tx_time;
  reg [SYM_COUNT_W-1:0] tsu_tx_symbols;
  reg [TAG_W-1:0] tsu_tx_tag;
  reg [TIME_CYCLE_W-1:0] tsu_tx_req_cycle;
  reg [TURNAROUND_W-1:0] tsu_tx_turnaround;
  reg [ANT_DELAY_W-1:0] tsu_tx_ant_delay;

  wire [TIME_CYCLE_W-1:0] tsu_tx_launch_cycle;
  assign tsu_tx_launch_cycle = tsu_tx_time[TIME_W-1:TIME_CYCLE_LSB];

  wire tsu_tx_busy;
  wire tsu_tx_accept;
  wire tsu_tx_refuse;
  assign tsu_tx_busy   = (tsu_tx_state != TX_IDLE);
  assign tsu_tx_accept = host_tx_req && !tsu_tx_busy;
  assign tsu_tx_refuse = host_tx_req && tsu_tx_busy;

  // 0 symbols means the longest preamble
  wire [SYM_COUNT_W-1:0] tsu_tx_symbols_req;
  assign tsu_tx_symbols_req = (host_tx_symbols == {SYM_COUNT_W{1'b0}}) ?
      TX_SYMBOLS_MAX[SYM_COUNT_W-1:0] : host_tx_symbols;

  // Acceptance check, split adds over two stages

  // lead D = launch cycle - request cycle
  reg [CYCLE_LO_W:0] tsu_chk_lead_lo_s1;
  reg [TIME_CYCLE_W-1:0] tsu_chk_lead_s2;

  // suspend compare cycle = launch cycle - turnaround - 1
  reg [CYCLE_LO_W:0] tsu_chk_susp_lo_s1;
  reg [TIME_CYCLE_W-1:0] tsu_tx_susp_cycle;

  // TX timestamp = T + P*N*64 + antenna delay
  reg [TIME_LO_W+1:0] tsu_chk_stamp_lo_s1;
  reg [TIME_W-1:0] tsu_tx_stamp;

  wire [TIME_W-1:0] tsu_tx_preamble_time;
  assign tsu_tx_preamble_time = {{(TIME_W - SYM_COUNT_W) {1'b0}}, tsu_tx_symbols} << (LOG2N + TIME_FRAC_W);

  wire [CYCLE_HI_W-1:0] tsu_chk_lead_hi;
  wire [CYCLE_HI_W-1:0] tsu_chk_susp_hi;
  wire [ TIME_HI_W-1:0] tsu_chk_stamp_hi;
  assign tsu_chk_lead_hi = tsu_tx_launch_cycle[TIME_CYCLE_W-1:CYCLE_LO_W] -
      tsu_tx_req_cycle[TIME_CYCLE_W-1:CYCLE_LO_W] - {{(CYCLE_HI_W - 1) {1'b0}}, tsu_chk_lead_lo_s1[CYCLE_LO_W]};
  assign tsu_chk_susp_hi = tsu_tx_launch_cycle[TIME_CYCLE_W-1:CYCLE_LO_W] -
      {{(CYCLE_HI_W - 1) {1'b0}}, tsu_chk_susp_lo_s1[CYCLE_LO_W]};
  assign tsu_chk_stamp_hi = tsu_tx_time[TIME_W-1:TIME_LO_W] +
      tsu_tx_preamble_time[TIME_W-1:TIME_LO_W] +
      {{(TIME_HI_W - 2) {1'b0}}, tsu_chk_stamp_lo_s1[TIME_LO_W+1:TIME_LO_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_chk_lead_lo_s1 <= {(CYCLE_LO_W + 1) {1'b0}};
      tsu_chk_susp_lo_s1 <= {(CYCLE_LO_W + 1) {1'b0}};
      tsu_chk_stamp_lo_s1 <= {(TIME_LO_W + 2) {1'b0}};
      tsu_chk_lead_s2 <= {TIME_CYCLE_W{1'b0}};
      tsu_tx_susp_cycle <= {TIME_CYCLE_W{1'b0}};
      tsu_tx_stamp <= {TIME_W{1'b0}};
    end else if (tsu_tx_state == TX_CHECK) begin
      // low halves, the top bit keeps the borrow or carry
      tsu_chk_lead_lo_s1 <= {1'b0, tsu_tx_launch_cycle[CYCLE_LO_W-1:0]} -
          {1'b0, tsu_tx_req_cycle[CYCLE_LO_W-1:0]};
      tsu_chk_susp_lo_s1 <= {1'b0, tsu_tx_launch_cycle[CYCLE_LO_W-1:0]} -
          {{(CYCLE_LO_W + 1 - TURNAROUND_W) {1'b0}}, tsu_tx_turnaround} - 1'b1;
      tsu_chk_stamp_lo_s1 <= {2'b00, tsu_tx_time[TIME_LO_W-1:0]} +
          {2'b00, tsu_tx_preamble_time[TIME_LO_W-1:0]} +
          {{(TIME_LO_W + 2 - ANT_DELAY_W) {1'b0}}, tsu_tx_ant_delay};

      // high halves
      tsu_chk_lead_s2 <= {tsu_chk_lead_hi, tsu_chk_lead_lo_s1[CYCLE_LO_W-1:0]};
      tsu_tx_susp_cycle <= {tsu_chk_susp_hi, tsu_chk_susp_lo_s1[CYCLE_LO_W-1:0]};
      tsu_tx_stamp <= {tsu_chk_stamp_hi, tsu_chk_stamp_lo_s1[TIME_LO_W-1:0]};
    end
  end

  // Decision in the last check cycle. The lead is a signed cycle count, and
  // suspension starts at once when the turnaround point is reached before
  // the first pending cycle.
  localparam [TIME_CYCLE_W-1:0] TX_MIN_LEAD_CYCLES_C = TX_MIN_LEAD_CYCLES;

  wire tsu_chk_decide;
  wire tsu_chk_late;
  wire tsu_chk_suspend_now;
  wire [CYCLE_LO_W:0] tsu_chk_susp_margin;
  assign tsu_chk_decide = (tsu_tx_state == TX_CHECK) &&
      (tsu_tx_check_count == TX_CHECK_CYCLES[1:0] - 2'd1);
  assign tsu_chk_late = tsu_chk_lead_s2[TIME_CYCLE_W-1] || (tsu_chk_lead_s2 < TX_MIN_LEAD_CYCLES_C);
  assign tsu_chk_susp_margin = {1'b0, tsu_tx_turnaround} + TX_CHECK_CYCLES[CYCLE_LO_W:0] + 1'b1;
  assign tsu_chk_suspend_now = (tsu_chk_lead_s2[TIME_CYCLE_W-1:CYCLE_LO_W+1] == {(CYCLE_HI_W - 1) {1'b0}})
      && (tsu_chk_lead_s2[CYCLE_LO_W:0] <= tsu_chk_susp_margin);

  // Late watch while pending

  // A timebase load can move time past the launch cycle without ever
  // matching it, so we also watch the sign of launch - now.
  reg tsu_watch_valid_s1;
  reg [CYCLE_LO_W:0] tsu_watch_lo_s1;
  reg [CYCLE_HI_W-1:0] tsu_watch_now_hi_s1;
  reg tsu_watch_late_s2;

  wire [CYCLE_HI_W-1:0] tsu_watch_hi;
  assign tsu_watch_hi = tsu_tx_launch_cycle[TIME_CYCLE_W-1:CYCLE_LO_W] - tsu_watch_now_hi_s1 -
      {{(CYCLE_HI_W - 1) {1'b0}}, tsu_watch_lo_s1[CYCLE_LO_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_watch_valid_s1 <= 1'b0;
      tsu_watch_lo_s1 <= {(CYCLE_LO_W + 1) {1'b0}};
      tsu_watch_now_hi_s1 <= {CYCLE_HI_W{1'b0}};
      tsu_watch_late_s2 <= 1'b0;
    end else begin
      tsu_watch_valid_s1 <= (tsu_tx_state == TX_PENDING);
      tsu_watch_lo_s1 <= {1'b0, tsu_tx_launch_cycle[CYCLE_LO_W-1:0]} -
          {1'b0, tsu_now_cycle[CYCLE_LO_W-1:0]};
      tsu_watch_now_hi_s1 <= tsu_now_cycle[TIME_CYCLE_W-1:CYCLE_LO_W];
      tsu_watch_late_s2 <= tsu_watch_valid_s1 && tsu_watch_hi[CYCLE_HI_W-1];
    end
  end

  // Launch and frame sequencing

  // The launch compare is on the current system time, so chip 0 leaves in
  // exactly the launch cycle even if the timebase was loaded one cycle
  // before. It is a 33-bit equality into the DAC outputs.
  wire tsu_tx_launch;
  assign tsu_tx_launch = (tsu_tx_state == TX_PENDING) && (tsu_now_cycle == tsu_tx_launch_cycle);

  reg  [FRAME_COUNT_W-1:0] tsu_tx_count;
  wire [FRAME_COUNT_W-1:0] tsu_tx_last_count;
  assign tsu_tx_last_count = {tsu_tx_symbols, {(LOG2N - 1) {1'b1}}};

  wire tsu_tx_abort_now;
  wire tsu_tx_late_now;
  wire tsu_tx_frame_end;
  assign tsu_tx_abort_now = host_tx_abort && tsu_tx_busy && (tsu_tx_state != TX_PAYLOAD);
  assign tsu_tx_late_now = !tsu_tx_abort_now && ((tsu_chk_decide && tsu_chk_late) ||
      ((tsu_tx_state == TX_PENDING) && tsu_watch_late_s2 && !tsu_tx_launch));
  assign tsu_tx_frame_end = (tsu_tx_state == TX_ACTIVE) && (tsu_tx_count == tsu_tx_last_count) &&
      !tsu_tx_abort_now;

  reg tsu_tx_suspend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_tx_state <= TX_IDLE;
      tsu_tx_check_count <= 2'd0;
      tsu_tx_time <= {TIME_W{1'b0}};
      tsu_tx_symbols <= {SYM_COUNT_W{1'b0}};
      tsu_tx_tag <= {TAG_W{1'b0}};
      tsu_tx_req_cycle <= {TIME_CYCLE_W{1'b0}};
      tsu_tx_turnaround <= {TURNAROUND_W{1'b0}};
      tsu_tx_ant_delay <= {ANT_DELAY_W{1'b0}};
      tsu_tx_count <= {FRAME_COUNT_W{1'b0}};
      tsu_tx_suspend <= 1'b0;
    end else begin
      case (tsu_tx_state)
        TX_IDLE: begin
          if (tsu_tx_accept) begin
            tsu_tx_state <= TX_CHECK;
            tsu_tx_check_count <= 2'd0;
            tsu_tx_time <= host_tx_time;
            tsu_tx_symbols <= tsu_tx_symbols_req;
            tsu_tx_tag <= host_tx_tag;
            tsu_tx_req_cycle <= tsu_now_cycle;
            tsu_tx_turnaround <= cfg_turnaround;
            tsu_tx_ant_delay <= cfg_ant_delay_tx;
          end
        end

        TX_CHECK: begin
          tsu_tx_check_count <= tsu_tx_check_count + 2'd1;
          if (tsu_tx_abort_now || tsu_tx_late_now) begin
            tsu_tx_state <= TX_IDLE;
          end else if (tsu_chk_decide) begin
            tsu_tx_state   <= TX_PENDING;
            tsu_tx_suspend <= tsu_chk_suspend_now;
          end
        end

        TX_PENDING: begin
          if (tsu_tx_abort_now || tsu_tx_late_now) begin
            tsu_tx_state   <= TX_IDLE;
            tsu_tx_suspend <= 1'b0;
          end else if (tsu_tx_launch) begin
            tsu_tx_state   <= TX_ACTIVE;
            tsu_tx_count   <= {{(FRAME_COUNT_W - 1) {1'b0}}, 1'b1};
            tsu_tx_suspend <= 1'b1;
          end else if (tsu_now_cycle == tsu_tx_susp_cycle) begin
            tsu_tx_suspend <= 1'b1;
          end
        end

        TX_ACTIVE: begin
          tsu_tx_count <= tsu_tx_count + 1'b1;
          if (tsu_tx_abort_now) begin
            tsu_tx_state   <= TX_IDLE;
            tsu_tx_suspend <= 1'b0;
          end else if (tsu_tx_frame_end) begin
            tsu_tx_state <= TX_PAYLOAD;
          end
        end

        TX_PAYLOAD: begin
          tsu_tx_state   <= TX_IDLE;
          tsu_tx_suspend <= 1'b0;
        end

        default: begin
          tsu_tx_state   <= TX_IDLE;
          tsu_tx_suspend <= 1'b0;
        end
      endcase
    end
  end

  // Chip fetch, two stages ahead of the DAC

  // Chip 0 comes straight from the code, and the fetch pointer waits on
  // chip 1 until the frame runs, then moves on every odd frame cycle.
  reg [CHIP_GLOBAL_W-1:0] tsu_tx_fetch;
  reg [2*CHIP_GROUP-1:0] tsu_tx_group_s1;
  reg [CHIP_GROUP_W-1:0] tsu_tx_group_pos_s1;
  reg tsu_tx_group_marker_s1;
  reg tsu_tx_chip_nonzero_s2;
  reg tsu_tx_chip_neg_s2;

  wire [CHIP_INDEX_W-CHIP_GROUP_W-1:0] tsu_tx_fetch_group;
  wire [CHIP_GROUP_W-1:0] tsu_tx_fetch_pos;
  wire [SYM_COUNT_W-1:0] tsu_tx_fetch_symbol;
  wire [CHIP_CODE_W-1:0] tsu_tx_chip_s1;
  assign tsu_tx_fetch_group = tsu_tx_fetch[CHIP_INDEX_W-1:CHIP_GROUP_W];
  assign tsu_tx_fetch_pos = tsu_tx_fetch[CHIP_GROUP_W-1:0];
  assign tsu_tx_fetch_symbol = tsu_tx_fetch[CHIP_GLOBAL_W-1:CHIP_INDEX_W];
  assign tsu_tx_chip_s1 = tsu_tx_group_s1[tsu_tx_group_pos_s1*CHIP_CODE_W+:CHIP_CODE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_tx_fetch <= {CHIP_GLOBAL_W{1'b0}};
      tsu_tx_group_s1 <= {(2 * CHIP_GROUP) {1'b0}};
      tsu_tx_group_pos_s1 <= {CHIP_GROUP_W{1'b0}};
      tsu_tx_group_marker_s1 <= 1'b0;
      tsu_tx_chip_nonzero_s2 <= 1'b0;
      tsu_tx_chip_neg_s2 <= 1'b0;
    end else begin
      if (tsu_tx_accept) begin
        tsu_tx_fetch <= {{(CHIP_GLOBAL_W - 1) {1'b0}}, 1'b1};
      end else if ((tsu_tx_state == TX_ACTIVE) && tsu_tx_count[0]) begin
        tsu_tx_fetch <= tsu_tx_fetch + 1'b1;
      end

      // group select
      tsu_tx_group_s1 <= host_code[tsu_tx_fetch_group*2*CHIP_GROUP+:2*CHIP_GROUP];
      tsu_tx_group_pos_s1 <= tsu_tx_fetch_pos;
      tsu_tx_group_marker_s1 <= (tsu_tx_fetch_symbol == tsu_tx_symbols);

      // chip select and marker negation
      tsu_tx_chip_nonzero_s2 <= tsu_tx_chip_s1[0];
      tsu_tx_chip_neg_s2 <= tsu_tx_chip_s1[0] && (tsu_tx_chip_s1[1] ^ tsu_tx_group_marker_s1);
    end
  end

  // DAC outputs

  wire tsu_tx_running;
  wire tsu_tx_chip_slot;
  assign tsu_tx_running = (tsu_tx_state == TX_ACTIVE);
  assign tsu_tx_chip_slot = tsu_tx_running && !tsu_tx_count[0];

  assign dac_tx_active = tsu_tx_launch || tsu_tx_running;
  assign dac_pulse_valid = tsu_tx_launch ? host_code[0] : (tsu_tx_chip_slot && tsu_tx_chip_nonzero_s2);
  assign dac_pulse_neg = tsu_tx_launch ? (host_code[0] && host_code[1]) :
      (tsu_tx_chip_slot && tsu_tx_chip_neg_s2);
  assign dac_pulse_lane = dac_tx_active && tsu_tx_time[TIME_LANE_BIT];
  assign dac_fine_delay = dac_tx_active ? tsu_tx_time[FINE_DELAY_W-1:0] : {FINE_DELAY_W{1'b0}};
  assign dac_payload_start = (tsu_tx_state == TX_PAYLOAD);

  assign tsu_tx_pending = (tsu_tx_state == TX_CHECK) || ((tsu_tx_state == TX_PENDING) && !tsu_tx_launch);
  assign tsu_tx_active = dac_tx_active || dac_payload_start;
  assign tsu_rx_suspend = tsu_tx_suspend || tsu_tx_launch;

  // TX results

  // Frame outcomes win the result register. A busy refusal in the same
  // cycle waits one cycle in the hold register, which is enough because
  // requests are at least two cycles apart.
  reg tsu_tx_hold_valid;
  reg [ENTRY_W-1:0] tsu_tx_hold_entry;

  wire tsu_tx_event;
  wire [RES_STATUS_W-1:0] tsu_tx_event_status;
  wire [TIME_W-1:0] tsu_tx_event_time;
  wire [ENTRY_W-1:0] tsu_tx_event_entry;
  wire [ENTRY_W-1:0] tsu_tx_refuse_entry;
  assign tsu_tx_event = tsu_tx_abort_now || tsu_tx_late_now || dac_payload_start;
  assign tsu_tx_event_status = tsu_tx_abort_now ? ST_TX_ABORTED : tsu_tx_late_now ? ST_TX_LATE : ST_OK;
  assign tsu_tx_event_time = dac_payload_start ? tsu_tx_stamp : tsu_tx_time;
  assign tsu_tx_event_entry = tsu_entry(
      RES_TYPE_TX,
      tsu_tx_event_status,
      tsu_tx_tag,
      tsu_tx_event_time,
      {ENTRY_VALUE24_W{1'b0}},
      {ENTRY_VALUE32_W{1'b0}}
  );
  assign tsu_tx_refuse_entry = tsu_entry(
      RES_TYPE_TX,
      ST_TX_BUSY,
      host_tx_tag,
      host_tx_time,
      {ENTRY_VALUE24_W{1'b0}},
      {ENTRY_VALUE32_W{1'b0}}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_tx_result_valid <= 1'b0;
      tsu_tx_result_entry <= {ENTRY_W{1'b0}};
      tsu_tx_hold_valid   <= 1'b0;
      tsu_tx_hold_entry   <= {ENTRY_W{1'b0}};
    end else begin
      tsu_tx_result_valid <= tsu_tx_event || tsu_tx_hold_valid || tsu_tx_refuse;
      if (tsu_tx_event) begin
        tsu_tx_result_entry <= tsu_tx_event_entry;
      end else if (tsu_tx_hold_valid) begin
        tsu_tx_result_entry <= tsu_tx_hold_entry;
      end else if (tsu_tx_refuse) begin
        tsu_tx_result_entry <= tsu_tx_refuse_entry;
      end

      if (tsu_tx_refuse && (tsu_tx_event || tsu_tx_hold_valid)) begin
        tsu_tx_hold_valid <= 1'b1;
        tsu_tx_hold_entry <= tsu_tx_refuse_entry;
      end else if (!tsu_tx_event) begin
        tsu_tx_hold_valid <= 1'b0;
      end
    end
  end

  // Receive frame capture and mean slip

  reg [RX_STATE_W-1:0] tsu_rx_state;
  reg [TAG_W-1:0] tsu_rx_tag;
  reg [TAG_W-1:0] tsu_rx_frame_tag;
  reg [TIME_W-1:0] tsu_rx_b0_time;
  reg [SYM_COUNT_W-1:0] tsu_rx_marker;
  reg [SYM_COUNT_W-1:0] tsu_rx_count;
  reg [ANT_DELAY_W-1:0] tsu_rx_ant_delay;
  reg tsu_rx_base_ready;
  reg [TIME_LO_W+1:0] tsu_rx_base_lo;
  reg [TIME_W-1:0] tsu_rx_base;
  reg tsu_rx_base_step;
  reg tsu_rx_path_seen;
  reg tsu_rx_path_found;
  reg [POS_W-1:0] tsu_rx_path;
  reg [DRIFT2_W-1:0] tsu_rx_drift2;
  reg tsu_rx_acc_sat;

  wire tsu_rx_frame_ok;
  wire tsu_rx_frame_error;
  wire tsu_rx_abort;
  assign tsu_rx_frame_ok = acq_frame_done && (acq_frame_status == ST_OK) && !host_rx_reset;
  assign tsu_rx_frame_error = acq_frame_done && !tsu_rx_frame_ok;
  assign tsu_rx_abort = host_rx_reset && (tsu_rx_state == RX_WAIT) && !tsu_rx_path_seen;

  wire tsu_div_done;
  wire [SLIP_SCALED_W:0] tsu_div_mean;

  sfu_tsu_div #(
      .FFT_N(FFT_N)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .tsu_div_start(tsu_rx_frame_ok),
      .tsu_div_slip_sum(acq_slip_sum),
      .tsu_div_count(acq_acc_count),
      .tsu_div_done(tsu_div_done),
      .tsu_div_mean(tsu_div_mean)
  );

  // base = b0 + jm*N*64 + mean slip - antenna delay, in two halves
  wire [TIME_W-1:0] tsu_rx_marker_time;
  wire [TIME_W-1:0] tsu_rx_slip_time;
  wire [TIME_W-1:0] tsu_rx_ant_inv;
  wire [TIME_HI_W-1:0] tsu_rx_base_hi;
  assign tsu_rx_marker_time = {{(TIME_W - SYM_COUNT_W) {1'b0}}, tsu_rx_marker} << (LOG2N + TIME_FRAC_W);
  assign tsu_rx_slip_time = {
    {(TIME_W - SLIP_SCALED_W - 1) {tsu_div_mean[SLIP_SCALED_W]}}, tsu_div_mean
  };
  assign tsu_rx_ant_inv = ~{{(TIME_W - ANT_DELAY_W) {1'b0}}, tsu_rx_ant_delay};
  assign tsu_rx_base_hi = tsu_rx_b0_time[TIME_W-1:TIME_LO_W] + tsu_rx_marker_time[TIME_W-1:TIME_LO_W] +
      tsu_rx_slip_time[TIME_W-1:TIME_LO_W] + tsu_rx_ant_inv[TIME_W-1:TIME_LO_W] +
      {{(TIME_HI_W - 2) {1'b0}}, tsu_rx_base_lo[TIME_LO_W+1:TIME_LO_W]};

  // 2D = 2 jm - (Kused - 1)
  wire [DRIFT2_W-1:0] tsu_rx_drift2_next;
  assign tsu_rx_drift2_next = {{(DRIFT2_W - SYM_COUNT_W - 1) {1'b0}}, acq_marker_symbol, 1'b0} -
      {{(DRIFT2_W - SYM_COUNT_W) {1'b0}}, acq_acc_count} + 1'b1;

  // timestamp = base + first path, in two halves
  reg tsu_rx_finish_s1;
  reg [TIME_LO_W:0] tsu_rx_stamp_lo_s1;
  reg tsu_rx_finish_s2;
  reg [TIME_W-1:0] tsu_rx_stamp_s2;

  wire tsu_rx_finish;
  assign tsu_rx_finish = (tsu_rx_state == RX_WAIT) && tsu_rx_path_seen && tsu_rx_base_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_rx_state <= RX_IDLE;
      tsu_rx_tag <= {TAG_W{1'b0}};
      tsu_rx_frame_tag <= {TAG_W{1'b0}};
      tsu_rx_b0_time <= {TIME_W{1'b0}};
      tsu_rx_marker <= {SYM_COUNT_W{1'b0}};
      tsu_rx_count <= {SYM_COUNT_W{1'b0}};
      tsu_rx_acc_sat <= 1'b0;
      tsu_rx_ant_delay <= {ANT_DELAY_W{1'b0}};
      tsu_rx_drift2 <= {DRIFT2_W{1'b0}};
      tsu_rx_base_ready <= 1'b0;
      tsu_rx_base_step <= 1'b0;
      tsu_rx_base_lo <= {(TIME_LO_W + 2) {1'b0}};
      tsu_rx_base <= {TIME_W{1'b0}};
      tsu_rx_path_seen <= 1'b0;
      tsu_rx_path_found <= 1'b0;
      tsu_rx_path <= {POS_W{1'b0}};
      tsu_rx_finish_s1 <= 1'b0;
      tsu_rx_stamp_lo_s1 <= {(TIME_LO_W + 1) {1'b0}};
      tsu_rx_finish_s2 <= 1'b0;
      tsu_rx_stamp_s2 <= {TIME_W{1'b0}};
    end else begin
      // tag counter, a load wins over the increment of the same cycle
      if (host_rx_tag_load) begin
        tsu_rx_tag <= host_rx_tag_value;
      end else if (acq_frame_done) begin
        tsu_rx_tag <= tsu_rx_tag + 1'b1;
      end

      // frame capture
      if (tsu_rx_frame_ok) begin
        tsu_rx_state <= RX_WAIT;
        tsu_rx_frame_tag <= tsu_rx_tag;
        tsu_rx_b0_time <= acq_b0_time;
        tsu_rx_marker <= acq_marker_symbol;
        tsu_rx_count <= acq_acc_count;
        tsu_rx_acc_sat <= acq_acc_sat;
        tsu_rx_ant_delay <= cfg_ant_delay_rx;
        tsu_rx_drift2 <= tsu_rx_drift2_next;
        tsu_rx_base_ready <= 1'b0;
        tsu_rx_base_step <= 1'b0;
        tsu_rx_path_seen <= 1'b0;
      end else if (tsu_rx_abort || tsu_rx_finish) begin
        tsu_rx_state <= RX_IDLE;
      end

      // base sum after the divider
      if (tsu_div_done && (tsu_rx_state == RX_WAIT)) begin
        tsu_rx_base_step <= 1'b1;
        tsu_rx_base_lo <= {2'b00, tsu_rx_b0_time[TIME_LO_W-1:0]} +
            {2'b00, tsu_rx_marker_time[TIME_LO_W-1:0]} + {2'b00, tsu_rx_slip_time[TIME_LO_W-1:0]} +
            {2'b00, tsu_rx_ant_inv[TIME_LO_W-1:0]} + 1'b1;
      end else if (tsu_rx_base_step) begin
        tsu_rx_base_step <= 1'b0;
        tsu_rx_base_ready <= 1'b1;
        tsu_rx_base <= {tsu_rx_base_hi, tsu_rx_base_lo[TIME_LO_W-1:0]};
      end

      // detector outcome
      if (fpd_done && (tsu_rx_state == RX_WAIT) && !tsu_rx_frame_ok) begin
        tsu_rx_path_seen <= 1'b1;
        tsu_rx_path_found <= fpd_found;
        tsu_rx_path <= fpd_first_path;
      end

      // add the first path
      tsu_rx_finish_s1 <= tsu_rx_finish;
      tsu_rx_stamp_lo_s1 <= {1'b0, tsu_rx_base[TIME_LO_W-1:0]} +
          {{(TIME_LO_W + 1 - POS_W) {1'b0}}, tsu_rx_path};
      tsu_rx_finish_s2 <= tsu_rx_finish_s1;
      tsu_rx_stamp_s2 <= {
        tsu_rx_base[TIME_W-1:TIME_LO_W] + {{(TIME_HI_W - 1) {1'b0}}, tsu_rx_stamp_lo_s1[TIME_LO_W]},
        tsu_rx_stamp_lo_s1[TIME_LO_W-1:0]
      };
    end
  end

  // RX results

  reg tsu_rx_hold_valid;
  reg [RES_STATUS_W-1:0] tsu_rx_hold_status;
  reg [TAG_W-1:0] tsu_rx_hold_tag;

  wire tsu_rx_good;
  wire [RES_STATUS_W-1:0] tsu_rx_hold_status_next;
  wire [ENTRY_W-1:0] tsu_rx_good_entry;
  wire [ENTRY_W-1:0] tsu_rx_no_path_entry;
  wire [ENTRY_W-1:0] tsu_rx_abort_entry;
  wire [ENTRY_W-1:0] tsu_rx_hold_entry;
  wire [ENTRY_W-1:0] tsu_rx_acc_sat_field;
  assign tsu_rx_good = tsu_rx_finish_s2 && tsu_rx_path_found;
  assign tsu_rx_hold_status_next = (acq_frame_status == ST_OK) ? ST_RX_ABORTED : acq_frame_status;
  assign tsu_rx_acc_sat_field = {{(ENTRY_W - 1) {1'b0}}, tsu_rx_acc_sat} << ENTRY_ACC_SAT_BIT;
  assign tsu_rx_good_entry = tsu_rx_acc_sat_field | tsu_entry(
      RES_TYPE_RX,
      ST_OK,
      tsu_rx_frame_tag,
      tsu_rx_stamp_s2,
      {{(ENTRY_VALUE24_W - POS_W) {1'b0}}, tsu_rx_path},
      {tsu_rx_drift2, {(ENTRY_COUNT_W - SYM_COUNT_W) {1'b0}}, tsu_rx_count}
  );
  assign tsu_rx_no_path_entry = tsu_rx_acc_sat_field | tsu_entry(
      RES_TYPE_RX,
      ST_RX_NO_PATH,
      tsu_rx_frame_tag,
      {TIME_W{1'b0}},
      {ENTRY_VALUE24_W{1'b0}},
      {ENTRY_VALUE32_W{1'b0}}
  );
  assign tsu_rx_abort_entry = tsu_entry(
      RES_TYPE_RX,
      ST_RX_ABORTED,
      tsu_rx_frame_tag,
      {TIME_W{1'b0}},
      {ENTRY_VALUE24_W{1'b0}},
      {ENTRY_VALUE32_W{1'b0}}
  );
  assign tsu_rx_hold_entry = tsu_entry(
      RES_TYPE_RX,
      tsu_rx_hold_status,
      tsu_rx_hold_tag,
      {TIME_W{1'b0}},
      {ENTRY_VALUE24_W{1'b0}},
      {ENTRY_VALUE32_W{1'b0}}
  );

  // Error frames from acquisition go through the hold register so that
  // they never meet a detector result in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_rx_result_valid <= 1'b0;
      tsu_rx_result_cir <= 1'b0;
      tsu_rx_result_entry <= {ENTRY_W{1'b0}};
      tsu_rx_hold_valid <= 1'b0;
      tsu_rx_hold_status <= {RES_STATUS_W{1'b0}};
      tsu_rx_hold_tag <= {TAG_W{1'b0}};
    end else begin
      tsu_rx_result_valid <= tsu_rx_finish_s2 || tsu_rx_abort || tsu_rx_hold_valid;
      tsu_rx_result_cir   <= tsu_rx_finish_s2;
      if (tsu_rx_finish_s2) begin
        tsu_rx_result_entry <= tsu_rx_good ? tsu_rx_good_entry : tsu_rx_no_path_entry;
      end else if (tsu_rx_abort) begin
        tsu_rx_result_entry <= tsu_rx_abort_entry;
      end else if (tsu_rx_hold_valid) begin
        tsu_rx_result_entry <= tsu_rx_hold_entry;
      end

      if (tsu_rx_frame_error) begin
        tsu_rx_hold_valid <= 1'b1;
        tsu_rx_hold_status <= tsu_rx_hold_status_next;
        tsu_rx_hold_tag <= tsu_rx_tag;
      end else if (!tsu_rx_finish_s2 && !tsu_rx_abort) begin
        tsu_rx_hold_valid <= 1'b0;
      end
    end
  end

  // Timestamp buffers

  sfu_tsu_buffers #(
      .FFT_N(FFT_N)
  ) u_buffers (
      .clk(clk),
      .rst_n(rst_n),
      .tsu_tx_result_valid(tsu_tx_result_valid),
      .tsu_tx_result_entry(tsu_tx_result_entry),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_entry(tsu_rx_result_entry),
      .rng_lookup_valid(rng_lookup_valid),
      .rng_lookup_tx1_tag(rng_lookup_tx1_tag),
      .rng_lookup_rx2_tag(rng_lookup_rx2_tag),
      .rng_lookup_tx3_tag(rng_lookup_tx3_tag),
      .tsu_lookup_tx1_time(tsu_lookup_tx1_time),
      .tsu_lookup_tx1_hit(tsu_lookup_tx1_hit),
      .tsu_lookup_rx2_time(tsu_lookup_rx2_time),
      .tsu_lookup_rx2_drift2(tsu_lookup_rx2_drift2),
      .tsu_lookup_rx2_hit(tsu_lookup_rx2_hit),
      .tsu_lookup_tx3_time(tsu_lookup_tx3_time),
      .tsu_lookup_tx3_hit(tsu_lookup_tx3_hit)
  );

endmodule
