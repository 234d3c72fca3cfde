// Formal top of the tap correlators against reference period bases

module sfu_aoa_taps_formal #(
    parameter FFT_N  = 256,
    parameter WINDOW = 16,
    parameter TERMS = 0,
    parameter RUNS = 0
) (
    input logic clk,
    input logic [9:0] any_a_i0,
    input logic [9:0] any_a_q0,
    input logic [9:0] any_a_i1,
    input logic [9:0] any_a_q1,
    input logic [9:0] any_b_i0,
    input logic [9:0] any_b_q0,
    input logic [9:0] any_b_i1,
    input logic [9:0] any_b_q1,
    input logic any_start,
    input logic any_lane,
    input logic [1:0] any_slip,
    input logic any_stop
);

  localparam LOG2N = $clog2(FFT_N);
  localparam CHIPS = FFT_N / 4;
  localparam CODE_W = 2 * CHIPS;
  localparam TAP_W = 10 + LOG2N - 2;
  localparam PAIR_W = 2 * TAP_W;
  localparam TAPS = WINDOW + 4;
  localparam NOISE_LAG = WINDOW / 2 + FFT_N / 2;
  localparam SAMPLES_W = 40;
  localparam OFF_W = LOG2N + 3;
  localparam signed [OFF_W-1:0] N = FFT_N;
  localparam [1:0] SLIP_NONE = 2'b00;
  localparam [1:0] SLIP_LATER = 2'b01;
  localparam [1:0] SLIP_EARLIER = 2'b11;

  // reset held for the first cycle
  logic [1:0] init_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) if (init_count != 2'd3) init_count <= init_count + 2'd1;
  assign rst_n = (init_count != 2'd0);

  // The code is picked once, because the guard keeps it during a frame.
  logic [CODE_W-1:0] code;

  always_ff @(posedge clk) code <= code;

  logic [SAMPLES_W-1:0] lane0_samples;
  logic [SAMPLES_W-1:0] lane1_samples;

  assign lane0_samples = {any_b_q0, any_b_i0, any_a_q0, any_a_i0};
  assign lane1_samples = {any_b_q1, any_b_i1, any_a_q1, any_a_i1};

  // Reference bases
  // off is the offset of this cycle's lane-0 sample from the base of the
  // running period. A sample at offset N + slip is the next base, so a slip
  // of +1 leaves offset N in no period and a slip of -1 ends the period at
  // N - 2.
  logic running;
  logic signed [OFF_W-1:0] off;
  logic [10:0] period;
  logic [1:0] slip_held;

  logic run_now;
  logic restart;
  logic signed [OFF_W-1:0] slip_value;
  logic signed [OFF_W-1:0] last_offset;
  logic signed [OFF_W-1:0] offset0;
  logic signed [OFF_W-1:0] offset1;
  logic signed [OFF_W-1:0] off_next;
  logic [10:0] period0;
  logic [10:0] period1;
  logic in0;
  logic in1;
  logic last0;
  logic last1;

  always_comb begin
    restart = any_start && !any_stop;
    run_now = (running || any_start) && !any_stop;
    slip_value = (any_slip == SLIP_LATER) ? OFF_W'(1) :
        (any_slip == SLIP_EARLIER) ? -OFF_W'(1) : OFF_W'(0);
    last_offset = N - 1 + ((slip_value < 0) ? slip_value : OFF_W'(0));

    offset0 = restart ? (any_lane ? -OFF_W'(1) : OFF_W'(0)) : off;
    period0 = restart ? 11'd0 : period;
    if (!restart && offset0 == N + slip_value) begin
      offset0 = '0;
      period0 = period0 + 11'd1;
    end
    in0 = run_now && offset0 >= 0 && offset0 < N;
    last0 = in0 && offset0 == last_offset;

    offset1 = offset0 + OFF_W'(1);
    period1 = period0;
    if (offset1 == N + slip_value) begin
      offset1 = '0;
      period1 = period1 + 11'd1;
    end
    in1 = run_now && offset1 >= 0 && offset1 < N;
    last1 = in1 && offset1 == last_offset;

    off_next = offset1 + OFF_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      off <= '0;
      period <= '0;
      slip_held <= SLIP_NONE;
    end else begin
      running <= run_now;
      off <= run_now ? off_next : '0;
      period <= period1;
      slip_held <= any_slip;
    end
  end

  // Slip contract: a legal code, held in the last eight cycles before the
  // boundary and in the boundary's own cycle.
  always_comb begin
    assume (any_slip != 2'b10);
    assume (!(any_start && any_stop));
    if (!rst_n) assume (!any_start);
    if (rst_n && RUNS != 0) assume (any_start == (init_count == 2'd1) && !any_stop);
    if (rst_n && running && !restart && off >= N - 16) assume (any_slip == slip_held);
  end

  // Reference adder inputs
  // Every sample reaches the adders of its lag class in the next cycle,
  // except a lane-1 sample at a multiple of four, which waits one cycle
  // more. A restart drops a waiting sample, whose period is never closed.
  logic deferred;
  logic [SAMPLES_W-1:0] deferred_samples;
  logic [LOG2N-1:0] deferred_offset;
  logic [10:0] deferred_period;

  logic [3:0] bus_valid;
  logic [SAMPLES_W-1:0] bus_samples[4];
  logic [LOG2N-1:0] bus_offset[4];
  logic [10:0] bus_period[4];
  logic [3:0] next_valid;
  logic [SAMPLES_W-1:0] next_samples[4];
  logic [LOG2N-1:0] next_offset[4];
  logic [10:0] next_period[4];
  logic [3:0] sources[4];

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      sources[c] = {
        c == 0 && deferred && !restart,
        1'b0,
        in1 && offset1[1:0] == 2'(c) && c != 0,
        in0 && offset0[1:0] == 2'(c)
      };
      next_valid[c] = |sources[c];
      next_samples[c] = sources[c][0] ? lane0_samples : sources[c][1] ? lane1_samples : deferred_samples;
      next_offset[c] = sources[c][0] ? offset0[LOG2N-1:0] :
          sources[c][1] ? offset1[LOG2N-1:0] : deferred_offset;
      next_period[c] = sources[c][0] ? period0 : sources[c][1] ? period1 : deferred_period;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred  <= 1'b0;
      bus_valid <= '0;
    end else begin
      deferred  <= in1 && offset1[1:0] == 2'd0;
      bus_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    deferred_samples <= lane1_samples;
    deferred_offset  <= offset1[LOG2N-1:0];
    deferred_period  <= period1;
    for (int c = 0; c < 4; c++) begin
      bus_samples[c] <= next_samples[c];
      bus_offset[c]  <= next_offset[c];
      bus_period[c]  <= next_period[c];
    end
  end

  // closes three cycles after the cycle that holds a period's last sample
  logic [2:0] close_due;
  logic [10:0] close_period_s1;
  logic [10:0] close_period_s2;
  logic [10:0] close_period_s3;
  logic [LOG2N:0] close_length_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_due <= '0;
    end else begin
      close_due <= {close_due[1:0], last0 || last1};
    end
  end

  always_ff @(posedge clk) begin
    close_period_s1 <= last0 ? period0 : period1;
    close_period_s2 <= close_period_s1;
    close_period_s3 <= close_period_s2;
    close_length_s1 <= (LOG2N + 1)'(last_offset + 1);
  end

  // Code copy
  // In the cycle that adds offsets 4m to 4m + 3, entry j of the unit's copy
  // holds chip m - j. We follow m from the class-0 inputs, starting one
  // chip before chip 0.
  logic [LOG2N-3:0] chip_now;
  logic [LOG2N-3:0] chip_next;
  logic [CODE_W-1:0] code_reversed;
  logic [CODE_W-1:0] code_expected;
  logic [LOG2N-2:0] turn;

  always_comb begin
    chip_next = next_valid[0] ? next_offset[0][LOG2N-1:2] : restart ? '1 : chip_now;
    for (int chip = 0; chip < CHIPS; chip++) begin
      code_reversed[2*chip+:2] = code[2*(CHIPS-1-chip)+:2];
    end
    turn = 2 * ((LOG2N - 1)'(chip_now) + 1'b1);
    code_expected = (code_reversed << turn) | (code_reversed >> ((LOG2N - 1)'(CODE_W) - turn));
  end

  logic started;
  logic signed [OFF_W-1:0] chip_taken;

  // last chip taken, from the reference offset
  assign chip_taken = ((off > N ? N : off) - OFF_W'(1) - (deferred ? OFF_W'(4) : OFF_W'(0))) >>> 2;

  always_ff @(posedge clk) chip_now <= chip_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (restart) started <= 1'b1;
  end

  // the unit under proof
  logic aoa_taps_close;
  logic [10:0] aoa_taps_period;
  logic [WINDOW*PAIR_W-1:0] hold_a;
  logic [WINDOW*PAIR_W-1:0] hold_b;
  logic [4*PAIR_W-1:0] noise_a;
  logic [4*PAIR_W-1:0] noise_b;

  sfu_aoa_taps #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_fe_a_i0(any_a_i0),
      .aoa_fe_a_q0(any_a_q0),
      .aoa_fe_a_i1(any_a_i1),
      .aoa_fe_a_q1(any_a_q1),
      .aoa_fe_b_i0(any_b_i0),
      .aoa_fe_b_q0(any_b_q0),
      .aoa_fe_b_i1(any_b_i1),
      .aoa_fe_b_q1(any_b_q1),
      .host_code(code),
      .aoa_acq_period_start(any_start),
      .aoa_acq_period_lane(any_lane),
      .aoa_acq_slip(any_slip),
      .aoa_acq_stop(any_stop),
      .aoa_taps_close(aoa_taps_close),
      .aoa_taps_period(aoa_taps_period),
      .aoa_taps_hold_a(hold_a),
      .aoa_taps_hold_b(hold_b),
      .aoa_taps_noise_a(noise_a),
      .aoa_taps_noise_b(noise_b)
  );

  // Periods
  // The unit takes exactly the samples of the reference periods, at their
  // offsets, and closes each period three cycles after its last sample. The
  // adders restart in the cycle after a close or a restart.
  logic fresh_due;
  logic fresh_due_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_due <= 1'b0;
      fresh_due_s2 <= 1'b0;
    end else begin
      fresh_due <= restart || close_due[0];
      fresh_due_s2 <= fresh_due;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_fresh : assert (u_taps.taps_fresh_s1 == fresh_due);
      a_take : assert (u_taps.taps_use0 == in0 && u_taps.taps_use1 == in1);
      if (in0) a_offset0 : assert (u_taps.taps_offset0 == offset0[LOG2N-1:0]);
      if (in1) a_offset1 : assert (u_taps.taps_offset1 == offset1[LOG2N-1:0]);
      a_close_time : assert (aoa_taps_close == close_due[2]);
      if (aoa_taps_close) a_close_period : assert (aoa_taps_period == close_period_s3);
    end
  end

  // Sum runs
  // A run of the adders, from a restart to a close, holds the samples of
  // one period and all of them. The count needs an invariant across a whole
  // period, so these checks run bounded, from one start in the first cycle
  // after the reset, which is where the bound reaches two periods.
  if (RUNS != 0) begin : g_runs
    logic acc_known;
    logic [10:0] acc_period;
    logic [LOG2N:0] acc_count;
    logic [2:0] bus_count;
    logic bus_same;
    logic [10:0] bus_first;
    logic [10:0] run_period;
    logic [LOG2N:0] run_count;
    logic run_known;

    always_comb begin
      bus_count = '0;
      bus_same  = 1'b1;
      bus_first = '0;
      for (int c = 3; c >= 0; c--) if (bus_valid[c]) bus_first = bus_period[c];
      for (int c = 0; c < 4; c++) begin
        bus_count = bus_count + 3'(bus_valid[c]);
        if (bus_valid[c] && bus_period[c] != bus_first) bus_same = 1'b0;
      end
      if (u_taps.taps_fresh_s1) begin
        run_known  = |bus_valid;
        run_period = bus_first;
        run_count  = (LOG2N + 1)'(bus_count);
      end else begin
        run_known  = acc_known || (|bus_valid);
        run_period = acc_known ? acc_period : bus_first;
        run_count  = acc_count + (LOG2N + 1)'(bus_count);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_known <= 1'b0;
        acc_period <= '0;
        acc_count <= '0;
      end else begin
        acc_known <= run_known;
        acc_period <= run_period;
        acc_count <= run_count;
      end
    end

    logic fresh_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) fresh_seen <= 1'b0;
      else if (u_taps.taps_fresh_s1) fresh_seen <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_one_period : assert (bus_same && (!(|bus_valid) || !acc_known || u_taps.taps_fresh_s1 ||
            bus_first == acc_period));
        if (u_taps.taps_close_s1) begin
          a_close_whole : assert ((fresh_seen || u_taps.taps_fresh_s1) && run_known &&
              run_period == close_period_s1 && run_count == close_length_s1);
        end
      end
    end
  end

  // Adder inputs
  // Every adder takes the reference sample of its class with the chip of
  // that sample's distance from the base. The per-cycle check of the terms
  // holds without a bound, and the data stays out of the other tasks.
  if (TERMS != 0) begin : g_data
    function automatic logic [TAP_W-1:0] term(logic [9:0] sample, logic [1:0] chip);
      logic [TAP_W-1:0] wide = TAP_W'(signed'(sample));
      if (chip == 2'b01) return wide;
      if (chip == 2'b11) return -wide;
      return '0;
    endfunction

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      localparam LAG = (tap < WINDOW) ? tap : NOISE_LAG + tap - WINDOW;
      localparam CLASS = LAG % 4;
      localparam ENTRY = LAG / 4;

      logic [LOG2N-3:0] distance;
      logic [1:0] chip;
      logic [4*TAP_W-1:0] terms;
      logic [4*TAP_W-1:0] terms_s2;
      logic [4*TAP_W-1:0] sums;
      logic [4*TAP_W-1:0] nexts;
      logic [4*TAP_W-1:0] expected;

      always_comb begin
        distance = bus_offset[CLASS][LOG2N-1:2] - (LOG2N - 2)'(ENTRY);
        chip = code[2*distance+:2];
        sums = {
          u_taps.g_tap[tap].u_cell_b.taps_sum_q,
          u_taps.g_tap[tap].u_cell_b.taps_sum_i,
          u_taps.g_tap[tap].u_cell_a.taps_sum_q,
          u_taps.g_tap[tap].u_cell_a.taps_sum_i
        };
        nexts = {
          u_taps.g_tap[tap].u_cell_b.taps_next_q,
          u_taps.g_tap[tap].u_cell_b.taps_next_i,
          u_taps.g_tap[tap].u_cell_a.taps_next_q,
          u_taps.g_tap[tap].u_cell_a.taps_next_i
        };
        for (int part = 0; part < 4; part++) begin
          terms[TAP_W*part+:TAP_W] = bus_valid[CLASS] ? term(bus_samples[CLASS][10*part+:10], chip) : '0;
          expected[TAP_W*part+:TAP_W] = (u_taps.taps_fresh_s2 ? '0 : sums[TAP_W*part+:TAP_W]) +
              terms_s2[TAP_W*part+:TAP_W];
        end
      end

      // signed with the chip of the sorting cycle, added in the next
      always_ff @(posedge clk) terms_s2 <= terms;

      always_ff @(posedge clk) begin
        if (rst_n && init_count == 2'd3) a_term : assert (nexts == expected);
      end
    end

    for (genvar c = 0; c < 4; c++) begin : g_class
      always_ff @(posedge clk) begin
        if (rst_n) begin
          h_bus : assert (u_taps.taps_classes_s1[SAMPLES_W*c+:SAMPLES_W] ==
              (bus_valid[c] ? bus_samples[c] : '0));
          if (bus_valid[c]) h_bus_chip : assert (bus_offset[c][1:0] == 2'(c) &&
              bus_offset[c][LOG2N-1:2] == chip_now);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        h_pending : assert (u_taps.taps_pending == deferred);
        if (deferred) h_pending_samples : assert (u_taps.taps_pending_samples == deferred_samples);
        if (started) h_code : assert (u_taps.taps_code == code_expected);
        if (running) h_chip : assert (chip_now == chip_taken[LOG2N-3:0]);
        if (deferred) h_deferred : assert (deferred_offset[1:0] == 2'd0 &&
            deferred_offset[LOG2N-1:2] == chip_now + 1'b1);
        if (running && deferred) h_deferred_offset : assert (
            deferred_offset == LOG2N'(off - OFF_W'(1)));
      end
    end
  end

  // Helper invariants for the induction
  // They tie the unit's state to the reference. Past the slip's take the
  // unit holds the slip of the coming boundary, and after a period's last
  // sample its counter is one ahead until the reference meets the boundary.
  logic signed [OFF_W-1:0] held_value;
  logic past_take;
  logic past_last;

  always_comb begin
    held_value = (slip_held == SLIP_LATER) ? OFF_W'(1) :
        (slip_held == SLIP_EARLIER) ? -OFF_W'(1) : OFF_W'(0);
    past_take = off >= N - 8;
    past_last = off >= N + ((held_value < 0) ? held_value : OFF_W'(0));
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_active : assert (u_taps.taps_active == running);
      if (!started) h_idle : assert (!running && !deferred && bus_valid == '0);
      h_range : assert (off >= 0 && off <= N + 1);
      if (running && past_take) begin
        h_slip : assert (u_taps.taps_slip == slip_held);
        h_slip_range : assert (off <= N + held_value);
      end
      if (running && !past_last) begin
        h_offset : assert (u_taps.taps_next_offset == off[LOG2N-1:0] && !u_taps.taps_skip_next);
        h_count : assert (u_taps.taps_count == period);
      end
      if (running && past_take && past_last) begin
        h_boundary : assert (u_taps.taps_next_offset == '0 &&
            u_taps.taps_skip_next == (slip_held == SLIP_LATER && off == N));
        h_count_ahead : assert (u_taps.taps_count == period + 11'd1);
      end
      h_close_s1 : assert (u_taps.taps_close_s1 == close_due[0]);
      h_close_s2 : assert (u_taps.taps_close_s2 == close_due[1]);
      if (close_due[0]) h_period_s1 : assert (u_taps.taps_period_s1 == close_period_s1);
      if (close_due[1]) h_period_s2 : assert (u_taps.taps_period_s2 == close_period_s2);
      h_fresh_s2 : assert (u_taps.taps_fresh_s2 == fresh_due_s2);
    end
  end

endmodule
