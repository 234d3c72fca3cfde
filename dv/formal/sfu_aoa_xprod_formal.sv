// Formal top of the cross-product unit with free taps, judgments and ends

module sfu_aoa_xprod_formal #(
    parameter FFT_N  = 256,
    parameter WINDOW = 16,
    parameter DONE   = 0,
    parameter DATA   = 0
) (
    input logic clk,
    input logic any_close,
    input logic [10:0] any_period,
    input logic [WINDOW*2*(8+$clog2(FFT_N))-1:0] any_hold_a,
    input logic [WINDOW*2*(8+$clog2(FFT_N))-1:0] any_hold_b,
    input logic [4*2*(8+$clog2(FFT_N))-1:0] any_noise_a,
    input logic [4*2*(8+$clog2(FFT_N))-1:0] any_noise_b,
    input logic any_judge,
    input logic [10:0] any_judge_period,
    input logic any_judge_last,
    input logic any_end,
    input logic [3:0] any_end_status,
    input logic [5:0] any_rd_tap
);

  localparam LOG2N = $clog2(FFT_N);
  localparam TAP_W = 8 + LOG2N;
  localparam PAIR_W = 2 * TAP_W;
  localparam OPND_W = 16;
  localparam OPND_SHIFT = TAP_W - OPND_W;
  localparam SUM_W = 38;
  localparam JUDGE_DELAY = 3 * WINDOW / 8 + 32;
  localparam PROD_SPAN = (FFT_N / 2 < 400) ? FFT_N / 2 : 400;
  localparam PRODUCTS = 7 * WINDOW + 16;
  localparam MULS = (PRODUCTS + PROD_SPAN - JUDGE_DELAY - 9) / (PROD_SPAN - JUDGE_DELAY - 8);
  localparam GROUPS = (WINDOW + MULS - 1) / MULS;
  localparam ROUNDS = (4 + MULS - 1) / MULS;
  localparam SCHEDULE = 7 * GROUPS + 4 * ROUNDS;
  localparam DONE_DELAY = JUDGE_DELAY + SCHEDULE + 7;
  localparam CLOSE_GAP = FFT_N / 2 - 1;
  localparam ENTRIES = GROUPS;

  // reset held for the first cycle
  logic [1:0] init_count = 2'd0;
  logic rst_n;

  always_ff @(posedge clk) if (init_count != 2'd3) init_count <= init_count + 2'd1;
  assign rst_n = (init_count != 2'd0);

  // Taps side
  // A period is N or N - 1 samples long, so closes come at least N/2 - 1
  // cycles apart. The holding bank and the period number are loaded in the
  // close cycle and held until the next close.
  logic [8:0] since_close;
  logic [10:0] period_held;
  logic [WINDOW*PAIR_W-1:0] hold_a_held;
  logic [WINDOW*PAIR_W-1:0] hold_b_held;
  logic [4*PAIR_W-1:0] noise_a_held;
  logic [4*PAIR_W-1:0] noise_b_held;
  logic [10:0] taps_period;
  logic [WINDOW*PAIR_W-1:0] hold_a;
  logic [WINDOW*PAIR_W-1:0] hold_b;
  logic [4*PAIR_W-1:0] noise_a;
  logic [4*PAIR_W-1:0] noise_b;

  // In the data task every tap of every period holds values of its own, so
  // a product that lands on the wrong tap or in the wrong period changes a
  // sum.
  logic [1:0] closes;
  logic [WINDOW*PAIR_W-1:0] pattern_a;
  logic [WINDOW*PAIR_W-1:0] pattern_b;

  always_comb begin
    for (int tap = 0; tap < WINDOW; tap++) begin
      pattern_a[PAIR_W*tap+:PAIR_W] = {
        TAP_W'(-(3 * tap + 1) - 40 * int'(closes)), TAP_W'(100 * tap + 7 + 1000 * int'(closes))
      };
      pattern_b[PAIR_W*tap+:PAIR_W] = {
        TAP_W'(5 * tap + 2 + 30 * int'(closes)), TAP_W'(-(90 * tap + 11) - 700 * int'(closes))
      };
    end
    taps_period = any_close ? any_period : period_held;
    hold_a = any_close ? (DATA != 0 ? pattern_a : any_hold_a) : hold_a_held;
    hold_b = any_close ? (DATA != 0 ? pattern_b : any_hold_b) : hold_b_held;
    noise_a = any_close ? (DATA != 0 ? '0 : any_noise_a) : noise_a_held;
    noise_b = any_close ? (DATA != 0 ? '0 : any_noise_b) : noise_b_held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closes <= '0;
    else if (any_close) closes <= closes + 2'd1;
  end

  always_ff @(posedge clk) begin
    period_held  <= taps_period;
    hold_a_held  <= hold_a;
    hold_b_held  <= hold_b;
    noise_a_held <= noise_a;
    noise_b_held <= noise_b;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_close <= '1;
    else if (any_close) since_close <= 9'd1;
    else if (since_close != '1) since_close <= since_close + 9'd1;
  end

  // The data task closes a period every N/2 - 1 cycles from cycle 1, the
  // shortest spacing, so the schedule is fixed and two summed periods fit
  // the bound.
  logic [8:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else if (cycle != '1) cycle <= cycle + 9'd1;
  end

  always_comb begin
    if (rst_n) assume (!any_close || since_close >= 9'(CLOSE_GAP));
    if (rst_n && DATA != 0) begin
      assume (any_close == (cycle % 9'(CLOSE_GAP) == 9'd0));
      assume (any_period < 11'd4 && any_judge_period < 11'd4);
    end
  end

  // One window tap, picked once by the solver, is followed through the
  // unit. The read port addresses it in the data task.
  logic [5:0] watch;

  always_ff @(posedge clk) watch <= watch;

  always_comb assume (watch < 6'(WINDOW));

  logic aoa_xprod_done;
  logic aoa_xprod_sat;
  logic [SUM_W-1:0] rd_p_re;
  logic [SUM_W-1:0] rd_p_im;
  logic [SUM_W-1:0] rd_e_a;
  logic [SUM_W-1:0] rd_e_b;

  sfu_aoa_xprod #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_xprod (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_taps_close(any_close),
      .aoa_taps_period(taps_period),
      .aoa_taps_hold_a(hold_a),
      .aoa_taps_hold_b(hold_b),
      .aoa_taps_noise_a(noise_a),
      .aoa_taps_noise_b(noise_b),
      .aoa_acq_judge(any_judge),
      .aoa_acq_judge_period(any_judge_period),
      .aoa_acq_judge_last(any_judge_last),
      .aoa_acq_end(any_end),
      .aoa_acq_end_status(any_end_status),
      .aoa_angle_rd_tap(DATA != 0 ? watch : any_rd_tap),
      .aoa_xprod_done(aoa_xprod_done),
      .aoa_xprod_sat(aoa_xprod_sat),
      .aoa_xprod_rd_p_re(rd_p_re),
      .aoa_xprod_rd_p_im(rd_p_im),
      .aoa_xprod_rd_e_a(rd_e_a),
      .aoa_xprod_rd_e_b(rd_e_b),
      .aoa_xprod_noise()
  );

  // Judgments and frames
  // A period counts as judged when its judgment comes from its close up to
  // JD - 1 cycles later. A frame runs from the close of period 0 to an end
  // with an error or to its done, and the error wins in a shared cycle.
  logic judged;
  logic judged_last;
  logic frame;
  logic first;
  logic [10:0] closed_period;
  logic error_end;
  logic judge_hit;
  logic start_due;

  always_comb begin
    error_end = any_end && any_end_status != 4'd0;
    judge_hit = any_judge && (any_close || since_close <= 9'(JUDGE_DELAY - 1)) &&
        any_judge_period == (any_close ? any_period : closed_period);
    start_due = since_close == 9'(JUDGE_DELAY) && judged && frame && !error_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged <= 1'b0;
      judged_last <= 1'b0;
      frame <= 1'b0;
      first <= 1'b0;
      closed_period <= '0;
    end else begin
      if (any_close) begin
        closed_period <= any_period;
        judged <= judge_hit;
        judged_last <= judge_hit && any_judge_last;
      end else if (judge_hit) begin
        judged <= 1'b1;
        judged_last <= any_judge_last;
      end
      if (error_end) frame <= 1'b0;
      else if (any_close && any_period == '0) frame <= 1'b1;
      else if (aoa_xprod_done) frame <= 1'b0;
      if (any_close && any_period == '0) first <= 1'b1;
      else if (start_due) first <= 1'b0;
    end
  end

  // Close to done
  // The marker period's products are in the sums exactly JD + T + 7 cycles
  // after its close, unless an error ends the frame first.
  logic done_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_due <= 1'b0;
    else done_due <= since_close == 9'(DONE_DELAY - 1) && judged_last && frame && !error_end;
  end

  always_ff @(posedge clk) begin
    if (rst_n && DONE != 0) begin
      a_done_time : assert (aoa_xprod_done == done_due);
      if (aoa_xprod_done) a_done_bound : assert (since_close == 9'(DONE_DELAY));
    end
  end

  // Ring of the watched tap
  // Each multiplier keeps its taps' sums in a ring, whose slot 0 is the next
  // tap to be updated. We follow the slot of the watched tap. Only an update
  // of that tap may rewrite it, and the ring is back in tap order when the
  // bank changes and when the frame is done.
  localparam LANE_W = (MULS > 1) ? $clog2(MULS) : 1;

  logic [LANE_W-1:0] watch_lane;
  logic [5:0] watch_entry;
  logic [MULS-1:0] lane_update;
  logic update;
  logic [5:0] slot;

  assign watch_lane  = LANE_W'(watch % MULS);
  assign watch_entry = watch / MULS;

  for (genvar lane = 0; lane < MULS; lane++) begin : g_lane
    assign lane_update[lane] = u_xprod.g_lane[lane].xprod_window_update;
  end

  assign update = lane_update[watch_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= watch_entry;
    else if (update) slot <= (slot == '0) ? 6'(ENTRIES - 1) : slot - 6'd1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && DATA == 0) begin
      if (update) a_ring_owner : assert ((slot == '0) == (u_xprod.xprod_group_s7 == watch_entry));
      if (any_close || aoa_xprod_done) a_ring_order : assert (slot == watch_entry);
    end
  end

  // Sums of the watched tap
  // The reference adds the tap's own products of each summed period,
  // saturating, and the read port must show them whenever the unit is idle.
  if (DATA != 0) begin : g_data
    function automatic logic [SUM_W-1:0] add_signed(logic [SUM_W-1:0] old, logic signed [35:0] value);
      logic signed [SUM_W+1:0] sum = SUM_W'(signed'(old)) + value;
      if (sum > (SUM_W + 2)'(2 ** (SUM_W - 1) - 1)) return {1'b0, {(SUM_W - 1) {1'b1}}};
      if (sum < -(SUM_W + 2)'(2 ** (SUM_W - 1))) return {1'b1, {(SUM_W - 1) {1'b0}}};
      return sum[SUM_W-1:0];
    endfunction

    function automatic logic [SUM_W-1:0] add_unsigned(logic [SUM_W-1:0] old, logic signed [35:0] value);
      logic [SUM_W:0] sum = {1'b0, old} + (SUM_W + 1)'(value);
      return sum[SUM_W] ? '1 : sum[SUM_W-1:0];
    endfunction

    logic signed [15:0] a_i, a_q, b_i, b_q;
    logic signed [35:0] p_re, p_im, e_a, e_b;
    logic [SUM_W-1:0] ref_p_re, ref_p_im, ref_e_a, ref_e_b;
    logic ref_valid;
    logic check_due;

    // a loop rather than a variable part-select keeps the model free of x
    always_comb begin
      {a_i, a_q, b_i, b_q} = '0;
      for (int tap = 0; tap < WINDOW; tap++) begin
        if (watch == 6'(tap)) begin
          a_i = hold_a[PAIR_W*tap+OPND_SHIFT+:OPND_W];
          a_q = hold_a[PAIR_W*tap+TAP_W+OPND_SHIFT+:OPND_W];
          b_i = hold_b[PAIR_W*tap+OPND_SHIFT+:OPND_W];
          b_q = hold_b[PAIR_W*tap+TAP_W+OPND_SHIFT+:OPND_W];
        end
      end
      p_re = 36'(a_i) * 36'(b_i) + 36'(a_q) * 36'(b_q);
      p_im = 36'(a_i) * 36'(b_q) - 36'(a_q) * 36'(b_i);
      e_a  = 36'(a_i) * 36'(a_i) + 36'(a_q) * 36'(a_q);
      e_b  = 36'(b_i) * 36'(b_i) + 36'(b_q) * 36'(b_q);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_valid <= 1'b0;
        check_due <= 1'b0;
      end else begin
        if (start_due) ref_valid <= 1'b1;
        check_due <= ref_valid && (any_close || aoa_xprod_done);
      end
    end

    always_ff @(posedge clk) begin
      if (start_due) begin
        ref_p_re <= add_signed(first ? '0 : ref_p_re, p_re);
        ref_p_im <= add_signed(first ? '0 : ref_p_im, p_im);
        ref_e_a  <= add_unsigned(first ? '0 : ref_e_a, e_a);
        ref_e_b  <= add_unsigned(first ? '0 : ref_e_b, e_b);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && check_due) begin
        a_sums : assert (rd_p_re == ref_p_re && rd_p_im == ref_p_im && rd_e_a == ref_e_a &&
            rd_e_b == ref_e_b);
      end
    end
  end

endmodule
