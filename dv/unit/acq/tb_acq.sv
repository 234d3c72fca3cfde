// Unit testbench of the acquisition unit

module tb_acq;
  parameter FFT_N = 256;
  parameter ACC_WIDTH = 20;

  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "acq_stim.svh"

  localparam longint TIME_START = 64'h00FF_FFF0_0000;
  localparam int MAX_CYCLES = 1 << 21;

  bit clk;
  bit rst_n;
  always #1 clk = !clk;

  // stimulus side
  logic fe_valid;
  logic [SAMPLE_W-1:0] fe_i0;
  logic [SAMPLE_W-1:0] fe_q0;
  logic [SAMPLE_W-1:0] fe_i1;
  logic [SAMPLE_W-1:0] fe_q1;
  logic [TIME_W-1:0] fe_time;
  logic cfg_rx_enable;
  logic [FACTOR_W-1:0] cfg_det_factor;
  logic [3:0] cfg_det_symbols;
  logic [3:0] cfg_cfo_symbols;
  logic [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  logic [SYM_COUNT_W-1:0] cfg_acc_symbols;
  logic [SYM_COUNT_W-1:0] cfg_min_acc;
  logic [FACTOR_W-1:0] cfg_marker_frac;
  logic [INDEX_W-1:0] cfg_guard;
  logic [CODE_W-1:0] host_code;
  logic host_rx_reset;
  logic tsu_rx_suspend;
  logic fft_acc_rd_en;
  logic [BANKS*BANK_AW-1:0] fft_acc_rd_addr;
  logic fft_acc_release;

  // unit outputs
  wire acq_dc_freeze;
  wire acq_nco_clear;
  wire acq_nco_add;
  wire [NCO_W-1:0] acq_nco_step;
  wire [ACQ_STATE_W-1:0] acq_state;
  wire acq_busy;
  wire acq_frame_done;
  wire [RES_STATUS_W-1:0] acq_frame_status;
  wire [TIME_W-1:0] acq_b0_time;
  wire [SYM_COUNT_W-1:0] acq_marker_symbol;
  wire [SLIP_SUM_W-1:0] acq_slip_sum;
  wire acq_acc_ready;
  wire [SYM_COUNT_W-1:0] acq_acc_count;
  wire acq_acc_sat;
  wire [BANKS*ACC_WORD_W-1:0] acq_acc_rd_data;

  sfu_acq #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_i0(fe_i0),
      .fe_q0(fe_q0),
      .fe_i1(fe_i1),
      .fe_q1(fe_q1),
      .fe_time(fe_time),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acc_symbols(cfg_acc_symbols),
      .cfg_min_acc(cfg_min_acc),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_guard(cfg_guard),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .tsu_rx_suspend(tsu_rx_suspend),
      .acq_dc_freeze(acq_dc_freeze),
      .acq_nco_clear(acq_nco_clear),
      .acq_nco_add(acq_nco_add),
      .acq_nco_step(acq_nco_step),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .acq_frame_done(acq_frame_done),
      .acq_frame_status(acq_frame_status),
      .acq_b0_time(acq_b0_time),
      .acq_marker_symbol(acq_marker_symbol),
      .acq_slip_sum(acq_slip_sum),
      .acq_acc_ready(acq_acc_ready),
      .acq_acc_count(acq_acc_count),
      .acq_acc_sat(acq_acc_sat),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .fft_acc_release(fft_acc_release)
  );

  // stimulus state
  acq_frame frame;
  acq_front_end front_end;
  int code_chips[];
  longint cycle;
  int record_i[];
  int record_q[];
  int nco_pending_step[$];
  longint nco_pending_cycle[$];
  int last_step;
  real amplitude;
  real echo_gain;
  real echo_delay;
  real echo_phase;
  bit first_step_seen;
  int loop_steps;
  int nco_clears;
  int sat_frames;
  int clean_frames;
  int errors;

  // drive one pair a cycle through the front-end stand-in
  always @(posedge clk) begin
    real re;
    real im;
    int  qi;
    int  qq;
    if (acq_nco_clear) begin
      nco_clears++;
      front_end.clear();
      first_step_seen = 0;
      nco_pending_step.delete();
      nco_pending_cycle.delete();
    end
    if (acq_nco_add) begin
      nco_pending_step.push_back(int'($signed(acq_nco_step)));
      nco_pending_cycle.push_back(cycle + 8);
      // the first step of a frame is the estimate that sets the slips
      if (!first_step_seen) last_step = int'($signed(acq_nco_step));
      first_step_seen = 1;
      loop_steps++;
    end
    if (nco_pending_cycle.size() > 0 && nco_pending_cycle[0] <= cycle) begin
      front_end.add(nco_pending_step.pop_front());
      void'(nco_pending_cycle.pop_front());
    end
    for (int lane = 0; lane < 2; lane++) begin
      automatic longint s = 2 * cycle + lane;
      re = 0.0;
      im = 0.0;
      if (frame != null) frame.sample(s, re, im);
      front_end.process(re, im, qi, qq);
      record_i[s] = qi;
      record_q[s] = qq;
      if (lane == 0) begin
        fe_i0 <= qi[SAMPLE_W-1:0];
        fe_q0 <= qq[SAMPLE_W-1:0];
      end else begin
        fe_i1 <= qi[SAMPLE_W-1:0];
        fe_q1 <= qq[SAMPLE_W-1:0];
      end
    end
    fe_valid <= 1'b1;
    fe_time <= TIME_START + 128 * cycle;
    cycle <= cycle + 1;
  end

  // checks that need every cycle
  always @(posedge clk) begin
    if (rst_n && acq_frame_done && acq_frame_status == ST_OK && acq_b0_time[6:0] != 0) begin
      $error("b0 time %0h is not on a cycle", acq_b0_time);
      errors++;
    end
  end

  function automatic int bank_of(int index);
    return (index & 15) ^ ((index >> 4) & 15) ^ ((index >> 8) & 15);
  endfunction

  function automatic int saturate(longint value);
    longint top = (longint'(1) << (ACC_WIDTH - 1)) - 1;
    if (value > top) return int'(top);
    if (value < -top - 1) return int'(-top - 1);
    return int'(value);
  endfunction

  // slips predicted from the NCO step as the specification states them
  function automatic void predict_slips(int step, int count, ref int slips[]);
    longint drift;
    longint residual;
    longint step20;
    step20 = (longint'(step) << 44) >>> 44;
    drift = (step20 * longint'(cfg_drift_ratio)) >>> (20 - $clog2(FFT_N));
    residual = 0;
    slips = new[count + 1];
    slips[0] = 0;
    for (int j = 1; j <= count; j++) begin
      residual -= drift;
      slips[j] = slips[j-1];
      if (residual > (1 << 23)) begin
        slips[j]++;
        residual -= (1 << 24);
      end else if (residual < -(1 << 23)) begin
        slips[j]--;
        residual += (1 << 24);
      end
    end
  endfunction

  // A random ternary code of N/4 chips can have poor periodic sidelobes, so we
  // keep the best of a few draws by peak over mean sidelobe.
  function automatic void pick_code(ref int chosen[]);
    int  trial[];
    real best;
    best  = 0.0;
    trial = new[FFT_N / 4];
    for (int draw = 0; draw < 64; draw++) begin
      real sidelobes;
      int  peak;
      peak = 0;
      sidelobes = 0.0;
      foreach (trial[k]) begin
        int r = $urandom_range(0, 3);
        trial[k] = (r == 0) ? 0 : ((r == 1) ? -1 : 1);
        peak += trial[k] * trial[k];
      end
      for (int lag = 1; lag < FFT_N / 4; lag++) begin
        int sum = 0;
        foreach (trial[k]) sum += trial[k] * trial[(k+lag)%(FFT_N/4)];
        sidelobes += (sum < 0) ? -sum : sum;
      end
      sidelobes = sidelobes / (FFT_N / 4 - 1);
      if (real'(peak) / (sidelobes + 1.0) > best) begin
        best   = real'(peak) / (sidelobes + 1.0);
        chosen = trial;
      end
    end
  endfunction

  task automatic wait_done(longint limit, output bit seen);
    seen = 0;
    for (longint i = 0; i < limit; i++) begin
      @(posedge clk);
      if (acq_frame_done) begin
        seen = 1;
        return;
      end
    end
  endtask

  // read the banks through the engine port and compare with our own sum
  task automatic check_accumulator(longint b0, int used, bit sat_flag, ref int slips[]);
    int expect_i[];
    int expect_q[];
    bit expect_sat;
    real magnitude_sum[];
    int mismatches;
    expect_i = new[FFT_N];
    expect_q = new[FFT_N];
    magnitude_sum = new[FFT_N];
    expect_sat = 0;
    for (int j = 0; j < used; j++) begin
      for (int n = 0; n < FFT_N; n++) begin
        longint s = b0 + longint'(j) * FFT_N + slips[j] + n;
        magnitude_sum[n] += $sqrt(
            real'(record_i[s]) * record_i[s] + real'(record_q[s]) * record_q[s]
        );
        if (j == 0) begin
          expect_i[n] = record_i[s];
          expect_q[n] = record_q[s];
        end else begin
          longint sum_i = longint'(expect_i[n]) + record_i[s];
          longint sum_q = longint'(expect_q[n]) + record_q[s];
          if (saturate(sum_i) != sum_i || saturate(sum_q) != sum_q) expect_sat = 1;
          expect_i[n] = saturate(sum_i);
          expect_q[n] = saturate(sum_q);
        end
      end
    end
    mismatches = 0;
    for (int address = 0; address < BANK_DEPTH; address++) begin
      @(posedge clk);
      fft_acc_rd_en <= 1'b1;
      for (int b = 0; b < BANKS; b++) fft_acc_rd_addr[b*BANK_AW+:BANK_AW] <= address[BANK_AW-1:0];
      @(posedge clk);
      fft_acc_rd_en <= 1'b0;
      @(posedge clk);
      for (int low = 0; low < 16; low++) begin
        int n = address * 16 + low;
        int b = bank_of(n);
        logic [ACC_WORD_W-1:0] word = acq_acc_rd_data[b*ACC_WORD_W+:ACC_WORD_W];
        int got_i = int'($signed(word[ACC_WIDTH-1:0]));
        int got_q = int'($signed(word[ACC_WORD_W-1:ACC_WIDTH]));
        if (got_i != expect_i[n] || got_q != expect_q[n]) begin
          if (mismatches < 8) begin
            $display("  index %0d: got (%0d, %0d) expected (%0d, %0d)", n, got_i, got_q,
                     expect_i[n], expect_q[n]);
          end
          mismatches++;
        end
      end
    end
    begin
      int saturated = 0;
      for (int n = 0; n < FFT_N; n++) begin
        if (expect_i[n] == saturate(
                longint'(1) << 40
            ) || expect_i[n] == saturate(
                -(longint'(1) << 40)
            ))
          saturated++;
        if (expect_q[n] == saturate(
                longint'(1) << 40
            ) || expect_q[n] == saturate(
                -(longint'(1) << 40)
            ))
          saturated++;
      end
      if (saturated != 0) $display("  %0d saturated components", saturated);
    end

    // phase coherence: magnitude of the sum over the sum of magnitudes
    if (used > 0) begin
      real coherent;
      real incoherent;
      coherent   = 0.0;
      incoherent = 0.0;
      for (int n = 0; n < FFT_N; n++) begin
        real ref_i;
        real ref_q;
        frame.sample(b0 + n, ref_i, ref_q);
        if (ref_i * ref_i + ref_q * ref_q > 0.25 * frame.amplitude * frame.amplitude) begin
          coherent += $sqrt(real'(expect_i[n]) * expect_i[n] + real'(expect_q[n]) * expect_q[n]);
          incoherent += magnitude_sum[n];
        end
      end
      $display("  phase coherence %0.3f over %0d symbols", coherent / incoherent, used);
    end
    if (mismatches != 0) begin
      $error("accumulator: %0d of %0d indices differ", mismatches, FFT_N);
      errors++;
    end

    // sticky saturation flag as sampled with frame_done
    if (sat_flag != expect_sat) begin
      $error("accumulator: saturation flag %0d, expected %0d", sat_flag, expect_sat);
      errors++;
    end
    if (expect_sat) sat_frames++;
    else clean_frames++;
  endtask

  task automatic release_banks();
    @(posedge clk);
    fft_acc_release <= 1'b1;
    @(posedge clk);
    fft_acc_release <= 1'b0;
  endtask

  // run one frame and check its outcome against the truth
  task automatic run_frame(string name, real ppm, int offset, int preamble, bit marker,
                           int acc_symbols, int min_acc, int expect_status, int abort_after = -1,
                           int abort_kind = 0, bit hold = 0);
    bit seen;
    bit sat_flag;
    int clears;
    longint b0;
    int guard;
    int jm;
    int used;
    int slip_sum;
    int slips[];
    real error;
    longint begin_cycle;
    cfg_acc_symbols = acc_symbols[SYM_COUNT_W-1:0];
    cfg_min_acc = min_acc[SYM_COUNT_W-1:0];
    frame = new(FFT_N, code_chips);
    frame.amplitude = amplitude;
    frame.echo_gain = echo_gain;
    frame.echo_delay = echo_delay;
    frame.echo_phase = echo_phase;
    frame.set_ppm(ppm);
    frame.preamble = preamble;
    frame.marker = marker;
    frame.start = real'(2 * cycle + 2 * FFT_N + offset);
    begin_cycle = cycle;
    if (abort_after >= 0) begin
      repeat (abort_after) @(posedge clk);
      clears = nco_clears;
      case (abort_kind)
        0: host_rx_reset <= 1'b1;
        1: tsu_rx_suspend <= 1'b1;
        default: cfg_rx_enable <= 1'b0;
      endcase
      @(posedge clk);
      host_rx_reset <= 1'b0;
      wait_done(4, seen);
      repeat (16) @(posedge clk);
      tsu_rx_suspend <= 1'b0;
      cfg_rx_enable  <= 1'b1;
      // the new search starts from a cleared NCO
      repeat (4) @(posedge clk);
      if (nco_clears == clears) begin
        $error("%s: no acq_nco_clear when the search restarts", name);
        errors++;
      end
    end else begin
      wait_done(longint'(preamble + 1100) * FFT_N / 2, seen);
    end
    sat_flag = acq_acc_sat;
    if (!seen) begin
      $error("%s: no frame_done", name);
      errors++;
      frame = null;
      return;
    end
    if (acq_frame_status != expect_status[RES_STATUS_W-1:0]) begin
      $error("%s: status %0d, expected %0d", name, acq_frame_status, expect_status);
      errors++;
    end
    jm = acq_marker_symbol;
    used = acq_acc_count;
    slip_sum = int'($signed(acq_slip_sum));
    $display("%s: status %0d jm %0d used %0d slip sum %0d step %0d after %0d cycles", name,
             acq_frame_status, jm, used, slip_sum, last_step, cycle - begin_cycle);
    if (acq_frame_status == ST_OK) begin
      b0 = longint'((acq_b0_time - TIME_START) & ((64'd1 << TIME_W) - 1)) / 64;
      guard = (cfg_guard == 0) ? FFT_N / 8 : int'(cfg_guard);
      guard += guard % 2;
      predict_slips(last_step, jm + 1, slips);
      error = real'(b0 + guard + longint'(jm) * FFT_N + slips[jm]) - frame.marker_time();
      $display(
          "  b0 sample %0d, marker at %0.2f, placement error %0.2f samples, done %0.1f cycles after the marker",
          b0, frame.marker_time(), error, real'(cycle) - frame.marker_time() / 2.0);
      // The aligned boundary is the chip start at or before the true start,
      // or at or before the echo when that is the stronger path.
      if (error > 1.0 + echo_delay || error < -4.5) begin
        $error("%s: marker placement off by %0.2f samples", name, error);
        errors++;
      end
      if (used != ((jm < acc_symbols || acc_symbols == 0) ? jm : acc_symbols)) begin
        $error("%s: used %0d for jm %0d and %0d requested", name, used, jm, acc_symbols);
        errors++;
      end
      begin
        int total = 0;
        for (int j = 0; j < used; j++) total += slips[j];
        if (total != slip_sum) begin
          $error("%s: slip sum %0d, expected %0d", name, slip_sum, total);
          errors++;
        end
      end
      if (!acq_acc_ready) begin
        $error("%s: acc_ready low after an OK frame", name);
        errors++;
      end
      check_accumulator(b0, used, sat_flag, slips);
      if (!hold) release_banks();
    end
    frame = null;
    repeat (4 * FFT_N) @(posedge clk);
  endtask

  // Two paths half a chip apart at 10 dB SNR land in neighbouring chip
  // sums, so the tracked phase moves between them from symbol to symbol.
  // Every frame must still end on its marker.
  task automatic two_path_frames();
    real saved_noise;
    saved_noise = front_end.noise;
    echo_delay = 2.0;

    // equal paths 135 degrees apart
    echo_gain = 1.0;
    echo_phase = 0.375;
    front_end.noise = 14.0;
    for (int place = 0; place < 4; place++) begin
      run_frame($sformatf("two_path_equal_%0d", place), (place % 2 == 0) ? 20.0 : -20.0,
                chip_offset(place), 90, 1, 64, 0, ST_OK);
    end

    // first path 6 dB below the echo, as in the accuracy channel
    echo_gain = 2.0;
    echo_phase = 0.35;
    front_end.noise = 21.0;
    for (int place = 0; place < 4; place++) begin
      run_frame($sformatf("two_path_echo_%0d", place), (place % 2 == 0) ? 20.0 : -20.0, chip_offset(
                place), 90, 1, 64, 0, ST_OK);
    end

    echo_gain = 0.0;
    echo_delay = 0.0;
    echo_phase = 0.0;
    front_end.noise = saved_noise;
  endtask

  // start offset that puts the first chip at sample place modulo 4
  function automatic int chip_offset(int place);
    return (place - 2 * int'(cycle % 2)) & 3;
  endfunction

  initial begin
    bit long_run;
    int seed;
    long_run = $test$plusargs("LONG");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    front_end = new(seed);
    if (!$value$plusargs("NOISE=%f", front_end.noise)) front_end.noise = 1.5;
    if (!$value$plusargs("AMP=%f", amplitude)) amplitude = 100.0;
    echo_gain  = 0.0;
    echo_delay = 0.0;
    echo_phase = 0.0;
    record_i   = new[MAX_CYCLES * 2];
    record_q   = new[MAX_CYCLES * 2];
    code_chips = new[FFT_N / 4];
    pick_code(code_chips);
    for (int k = 0; k < FFT_N / 4; k++) begin
      host_code[2*k+:2] = (code_chips[k] == 0) ? CHIP_ZERO : ((code_chips[k] > 0) ? CHIP_PLUS : CHIP_MINUS);
    end
    cycle = 0;
    errors = 0;
    nco_clears = 0;
    sat_frames = 0;
    clean_frames = 0;
    last_step = 0;
    fe_valid = 1'b0;
    fe_i0 = '0;
    fe_q0 = '0;
    fe_i1 = '0;
    fe_q1 = '0;
    fe_time = '0;
    cfg_rx_enable = 1'b0;
    cfg_det_factor = 8'h40;
    cfg_det_symbols = 4'd0;
    cfg_cfo_symbols = 4'd0;
    cfg_drift_ratio = 16'd10082;
    cfg_acc_symbols = '0;
    cfg_min_acc = '0;
    cfg_marker_frac = 8'd128;
    cfg_guard = '0;
    host_rx_reset = 1'b0;
    tsu_rx_suspend = 1'b0;
    fft_acc_rd_en = 1'b0;
    fft_acc_rd_addr = '0;
    fft_acc_release = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4 * FFT_N) @(posedge clk);
    cfg_rx_enable <= 1'b1;
    repeat (2 * FFT_N) @(posedge clk);

    if (long_run) begin
      run_frame("long_fast", 20.0, 1, 1024, 1, 0, 0, ST_OK);
      run_frame("long_slow", -20.0, 2, 1024, 1, 0, 0, ST_OK);
    end else begin
      run_frame("clean", 0.0, 0, 60, 1, 16, 0, ST_OK);
      run_frame("marker_ends", 0.0, 3, 50, 1, 0, 0, ST_OK);
      run_frame("fast_20ppm", 20.0, 1, 90, 1, 0, 0, ST_OK);
      run_frame("slow_20ppm", -20.0, 2, 90, 1, 0, 0, ST_OK);
      run_frame("short_estimate", 0.0, 0, 8, 1, 0, 0, ST_RX_SHORT_PREAMBLE);
      run_frame("short_minimum", 0.0, 0, 40, 1, 0, 200, ST_RX_SHORT_PREAMBLE);
      run_frame("lost_lock", 0.0, 0, 40, 0, 0, 0, ST_RX_LOST_LOCK);
      run_frame("rx_reset", 0.0, 0, 60, 1, 0, 0, ST_RX_ABORTED, 30 * FFT_N / 2);
      if (acq_acc_ready || acq_busy) begin
        $error("rx_reset: unit still busy after the reset");
        errors++;
      end
      repeat (4 * FFT_N) @(posedge clk);
      run_frame("after_reset", 10.0, 1, 60, 1, 32, 0, ST_OK);
      run_frame("suspend", 0.0, 1, 60, 1, 0, 0, ST_RX_ABORTED, 25 * FFT_N / 2, 1);
      run_frame("disable", 0.0, 2, 60, 1, 0, 0, ST_RX_ABORTED, 25 * FFT_N / 2, 2);
      run_frame("one_symbol", 0.0, 0, 14, 1, 0, 0, ST_OK);

      // a frame arriving while the engine owns the banks waits in search
      run_frame("held_first", 0.0, 0, 30, 1, 8, 0, ST_OK, -1, 0, 1);
      frame = new(FFT_N, code_chips);
      frame.set_ppm(-5.0);
      frame.preamble = 70;
      frame.start = real'(2 * cycle + 2 * FFT_N);
      repeat (20 * FFT_N / 2) @(posedge clk);
      if (acq_state != 3'd4 || !acq_acc_ready || acq_frame_done) begin
        $error("held: state %0d ready %0d while the engine owns the banks", acq_state,
               acq_acc_ready);
        errors++;
      end
      frame = null;
      release_banks();
      repeat (4 * FFT_N) @(posedge clk);
      run_frame("held_second", 5.0, 3, 60, 1, 0, 0, ST_OK);
      // block reset in mid-accumulation, then a frame right away
      frame = new(FFT_N, code_chips);
      frame.preamble = 60;
      frame.start = real'(2 * cycle + 2 * FFT_N);
      repeat (30 * FFT_N / 2) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (acq_acc_ready || acq_busy || acq_frame_done || acq_state != 3'd0) begin
        $error("block reset: state %0d busy %0d ready %0d after reset", acq_state, acq_busy,
               acq_acc_ready);
        errors++;
      end
      frame = null;
      begin
        bit seen;
        wait_done(4 * FFT_N, seen);
        if (seen) begin
          $error("block reset: frame_done after the reset");
          errors++;
        end
      end
      run_frame("after_block_reset", -10.0, 2, 50, 1, 0, 0, ST_OK);
      run_frame("timeout", 0.0, 0, 1100, 0, 16, 0, ST_RX_MARKER_TIMEOUT);
      two_path_frames();
    end

    // A pulse this strong against a 14-bit word must saturate some frames,
    // and the short frames of the run must stay clean.
    $display("saturation flag set in %0d OK frames, clear in %0d", sat_frames, clean_frames);
    if (ACC_WIDTH <= 14 && amplitude >= 400.0 && (sat_frames == 0 || clean_frames == 0)) begin
      $error("saturation: %0d saturated and %0d clean frames", sat_frames, clean_frames);
      errors++;
    end

    if (errors == 0) $display("PASS tb_acq FFT_N=%0d", FFT_N);
    else $display("FAIL tb_acq FFT_N=%0d with %0d errors", FFT_N, errors);
    $finish;
  end

endmodule
