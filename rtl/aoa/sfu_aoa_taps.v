// Tap correlators of both antennas.
// We count the samples of each period at the front end's output, apply the
// slip at its end and hand every sample to the taps of its lag modulo four,
// so a tap adds at most one sample a cycle. The cycle that adds the last
// sample of a period copies all 2W + 8 taps into the holding bank, and the
// adders start the next period in the cycle after. Each sample is signed by
// its chip in the cycle after it is sorted and added in the cycle after that.

module sfu_aoa_taps #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,
    aoa_fe_a_i0,
    aoa_fe_a_q0,
    aoa_fe_a_i1,
    aoa_fe_a_q1,
    aoa_fe_b_i0,
    aoa_fe_b_q0,
    aoa_fe_b_i1,
    aoa_fe_b_q1,
    host_code,
    aoa_acq_period_start,
    aoa_acq_period_lane,
    aoa_acq_slip,
    aoa_acq_stop,
    aoa_taps_close,
    aoa_taps_period,
    aoa_taps_hold_a,
    aoa_taps_hold_b,
    aoa_taps_noise_a,
    aoa_taps_noise_b
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q0;
  input wire [SAMPLE_W-1:0] aoa_fe_a_i1;
  input wire [SAMPLE_W-1:0] aoa_fe_a_q1;
  input wire [SAMPLE_W-1:0] aoa_fe_b_i0;
  input wire [SAMPLE_W-1:0] aoa_fe_b_q0;
  input wire [SAMPLE_W-1:0] aoa_fe_b_i1;
  input wire [SAMPLE_W-1:0] aoa_fe_b_q1;
  input wire [CODE_W-1:0] host_code;
  input wire aoa_acq_period_start;
  input wire aoa_acq_period_lane;
  input wire [1:0] aoa_acq_slip;
  input wire aoa_acq_stop;
  output reg aoa_taps_close;
  output reg [SYM_COUNT_W-1:0] aoa_taps_period;
  output wire [AOA_HOLD_W-1:0] aoa_taps_hold_a;
  output wire [AOA_HOLD_W-1:0] aoa_taps_hold_b;
  output wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_a;
  output wire [AOA_NOISE_HOLD_W-1:0] aoa_taps_noise_b;

  localparam TAPS = WINDOW + AOA_NOISE_TAPS;
  localparam [LOG2N-1:0] LAST_FULL = {LOG2N{1'b1}};
  localparam [LOG2N-1:0] LAST_SHORT = {{(LOG2N - 1) {1'b1}}, 1'b0};
  localparam [LOG2N-1:0] SLIP_TAKE = {{(LOG2N - 4) {1'b1}}, 4'b0111};
  localparam SAMPLES_W = 4 * SAMPLE_W;

  // period state
  reg taps_active;
  reg [LOG2N-1:0] taps_next_offset;
  reg taps_skip_next;
  reg [1:0] taps_slip;
  reg [SYM_COUNT_W-1:0] taps_count;
  reg taps_pending;
  reg [SAMPLES_W-1:0] taps_pending_samples;

  // lanes of this pair
  // We walk the two lanes in order. A skipped sample is the one a slip of
  // +1 leaves out, or lane 0 when period 0 starts on lane 1.
  reg taps_run;
  reg [LOG2N-1:0] taps_offset;
  reg taps_skip;
  reg taps_use0;
  reg taps_use1;
  reg taps_last0;
  reg taps_last1;
  reg [LOG2N-1:0] taps_offset0;
  reg [LOG2N-1:0] taps_offset1;
  wire [LOG2N-1:0] taps_last_offset = (taps_slip == AOA_SLIP_EARLIER) ? LAST_SHORT : LAST_FULL;
  wire taps_restart = aoa_acq_period_start && !aoa_acq_stop;

  always @(*) begin
    taps_run = (taps_active || aoa_acq_period_start) && !aoa_acq_stop;
    taps_offset = taps_restart ? {LOG2N{1'b0}} : taps_next_offset;
    taps_skip = taps_restart ? aoa_acq_period_lane : taps_skip_next;

    taps_use0 = taps_run && !taps_skip;
    taps_offset0 = taps_offset;
    taps_last0 = taps_use0 && (taps_offset == taps_last_offset);
    if (taps_skip) begin
      taps_skip   = 1'b0;
      taps_offset = {LOG2N{1'b0}};
    end else if (taps_offset == taps_last_offset) begin
      taps_skip   = taps_slip == AOA_SLIP_LATER;
      taps_offset = {LOG2N{1'b0}};
    end else begin
      taps_offset = taps_offset + 1'b1;
    end

    taps_use1 = taps_run && !taps_skip;
    taps_offset1 = taps_offset;
    taps_last1 = taps_use1 && (taps_offset == taps_last_offset);
    if (taps_skip) begin
      taps_skip   = 1'b0;
      taps_offset = {LOG2N{1'b0}};
    end else if (taps_offset == taps_last_offset) begin
      taps_skip   = taps_slip == AOA_SLIP_LATER;
      taps_offset = {LOG2N{1'b0}};
    end else begin
      taps_offset = taps_offset + 1'b1;
    end
  end

  // The slip is taken four or five cycles before the cycle of the next
  // base, well inside the eight cycles in which acquisition holds it.
  wire taps_take_slip = (taps_use0 && (taps_offset0 == SLIP_TAKE)) ||
      (taps_use1 && (taps_offset1 == SLIP_TAKE));
  wire taps_end = taps_last0 || taps_last1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_active <= 1'b0;
      taps_next_offset <= {LOG2N{1'b0}};
      taps_skip_next <= 1'b0;
      taps_slip <= AOA_SLIP_NONE;
      taps_count <= {SYM_COUNT_W{1'b0}};
    end else begin
      taps_active <= taps_run;
      taps_next_offset <= taps_offset;
      taps_skip_next <= taps_skip;
      if (taps_take_slip) taps_slip <= aoa_acq_slip;
      if (taps_restart) taps_count <= {SYM_COUNT_W{1'b0}};
      else if (taps_end) taps_count <= taps_count + 1'b1;
    end
  end

  // samples to the four lag classes
  // A lane-1 sample whose offset is a multiple of four waits one cycle, so
  // every sample added in one cycle uses the same chip and the first sample
  // of a period never meets the last one of the period before. Class 0 is
  // free then, because the next pair holds offsets 1 and 2.
  wire [SAMPLES_W-1:0] taps_lane0 = {aoa_fe_b_q0, aoa_fe_b_i0, aoa_fe_a_q0, aoa_fe_a_i0};
  wire [SAMPLES_W-1:0] taps_lane1 = {aoa_fe_b_q1, aoa_fe_b_i1, aoa_fe_a_q1, aoa_fe_a_i1};
  wire taps_defer = taps_use1 && (taps_offset1[1:0] == 2'd0);
  wire taps_pending_used = taps_pending && !taps_restart;
  reg [4*SAMPLES_W-1:0] taps_classes;
  reg [4*SAMPLES_W-1:0] taps_classes_s1;
  integer lag_class;

  always @(*) begin
    taps_classes = {(4 * SAMPLES_W) {1'b0}};
    for (lag_class = 0; lag_class < 4; lag_class = lag_class + 1) begin
      if (taps_use0 && (taps_offset0[1:0] == lag_class[1:0])) begin
        taps_classes[SAMPLES_W*lag_class+:SAMPLES_W] = taps_lane0;
      end else if (taps_use1 && (taps_offset1[1:0] == lag_class[1:0]) && (lag_class != 0)) begin
        taps_classes[SAMPLES_W*lag_class+:SAMPLES_W] = taps_lane1;
      end else if ((lag_class == 0) && taps_pending_used) begin
        taps_classes[SAMPLES_W*lag_class+:SAMPLES_W] = taps_pending_samples;
      end
    end
  end

  always @(posedge clk) begin
    taps_classes_s1 <= taps_classes;
    if (taps_defer) taps_pending_samples <= taps_lane1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_pending <= 1'b0;
    end else begin
      taps_pending <= taps_defer;
    end
  end

  // local copy of the code
  // The copy turns by one chip whenever a sample of class 0 enters, so in
  // the cycle that adds offsets 4m to 4m + 3 entry j holds chip m - j and
  // every tap reads one fixed entry. We chose this over selecting each
  // tap's chip from host_code, because at N/4 = 256 and W = 64 that takes
  // 18 selects of 256 chips, some 9,000 two-input muxes, with eight levels
  // and the fan-out of their selects in front of the adders. Here a tap
  // reads a flop, and the copy costs N/2 flops. It starts one chip before
  // chip 0 and makes exactly one turn per period, whatever the slips.
  reg [CODE_W-1:0] taps_code;
  reg [CODE_W-1:0] taps_code_start;
  integer chip;

  always @(*) begin
    for (chip = 0; chip < CHIPS; chip = chip + 1) begin
      taps_code_start[2*chip+:2] = host_code[2*(CHIPS-1-chip)+:2];
    end
  end

  wire [CODE_W-1:0] taps_code_base = taps_restart ? taps_code_start : taps_code;
  wire taps_turn = (taps_use0 && (taps_offset0[1:0] == 2'd0)) || taps_pending_used;

  always @(posedge clk) begin
    if (taps_turn) taps_code <= {taps_code_base[CODE_W-3:0], taps_code_base[CODE_W-1:CODE_W-2]};
    else taps_code <= taps_code_base;
  end

  // period boundaries into the adders
  // The cells sign their samples in s1 and add them in s2.
  reg taps_fresh_s1;
  reg taps_close_s1;
  reg [SYM_COUNT_W-1:0] taps_period_s1;
  reg taps_fresh_s2;
  reg taps_close_s2;
  reg [SYM_COUNT_W-1:0] taps_period_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_fresh_s1   <= 1'b0;
      taps_close_s1   <= 1'b0;
      taps_period_s1  <= {SYM_COUNT_W{1'b0}};
      taps_fresh_s2   <= 1'b0;
      taps_close_s2   <= 1'b0;
      taps_period_s2  <= {SYM_COUNT_W{1'b0}};
      aoa_taps_close  <= 1'b0;
      aoa_taps_period <= {SYM_COUNT_W{1'b0}};
    end else begin
      taps_fresh_s1  <= taps_restart || taps_close_s1;
      taps_close_s1  <= taps_end;
      taps_period_s1 <= taps_count;
      taps_fresh_s2  <= taps_fresh_s1;
      taps_close_s2  <= taps_close_s1;
      taps_period_s2 <= taps_period_s1;
      aoa_taps_close <= taps_close_s2;
      if (taps_close_s2) aoa_taps_period <= taps_period_s2;
    end
  end

  // tap cells, window taps first, then the noise taps
  wire [TAPS*AOA_TAP_PAIR_W-1:0] taps_hold_a;
  wire [TAPS*AOA_TAP_PAIR_W-1:0] taps_hold_b;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam LAG = (tap < WINDOW) ? tap : AOA_NOISE_LAG + tap - WINDOW;
      localparam CLASS = LAG % 4;
      localparam ENTRY = LAG / 4;
      wire [SAMPLES_W-1:0] taps_class = taps_classes_s1[SAMPLES_W*CLASS+:SAMPLES_W];

      sfu_aoa_taps_cell #(
          .FFT_N (FFT_N),
          .WINDOW(WINDOW)
      ) u_cell_a (
          .clk(clk),
          .taps_cell_i(taps_class[0+:SAMPLE_W]),
          .taps_cell_q(taps_class[SAMPLE_W+:SAMPLE_W]),
          .taps_cell_chip(taps_code[2*ENTRY+:2]),
          .taps_cell_fresh(taps_fresh_s2),
          .taps_cell_close(taps_close_s2),
          .taps_cell_hold(taps_hold_a[AOA_TAP_PAIR_W*tap+:AOA_TAP_PAIR_W])
      );

      sfu_aoa_taps_cell #(
          .FFT_N (FFT_N),
          .WINDOW(WINDOW)
      ) u_cell_b (
          .clk(clk),
          .taps_cell_i(taps_class[2*SAMPLE_W+:SAMPLE_W]),
          .taps_cell_q(taps_class[3*SAMPLE_W+:SAMPLE_W]),
          .taps_cell_chip(taps_code[2*ENTRY+:2]),
          .taps_cell_fresh(taps_fresh_s2),
          .taps_cell_close(taps_close_s2),
          .taps_cell_hold(taps_hold_b[AOA_TAP_PAIR_W*tap+:AOA_TAP_PAIR_W])
      );
    end
  endgenerate

  assign aoa_taps_hold_a  = taps_hold_a[0+:AOA_HOLD_W];
  assign aoa_taps_hold_b  = taps_hold_b[0+:AOA_HOLD_W];
  assign aoa_taps_noise_a = taps_hold_a[AOA_HOLD_W+:AOA_NOISE_HOLD_W];
  assign aoa_taps_noise_b = taps_hold_b[AOA_HOLD_W+:AOA_NOISE_HOLD_W];

endmodule
