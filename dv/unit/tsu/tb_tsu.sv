// Unit testbench of the timestamp and transmit scheduler
`timescale 1ns / 1ps

module tb_tsu;

  parameter int FFT_N = 256;

  localparam int ACC_WIDTH = 20;
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"

  localparam longint TIME_MOD = 64'd1 << TIME_W;
  localparam longint MIN_LEAD = 1024;
  localparam int SUSPEND_LATENCY = 4;

  // ------------------------------------------------------------------
  // Reference model, written from the unit's rules
  // ------------------------------------------------------------------

  class tsu_model;
    static function automatic longint wrap(longint value);
      return value & (TIME_MOD - 1);
    endfunction

    // interval as a signed 40-bit difference
    static function automatic longint interval(longint later, longint earlier);
      longint diff;
      diff = wrap(later - earlier);
      if (diff >= (TIME_MOD >> 1)) diff -= TIME_MOD;
      return diff;
    endfunction

    static function automatic int symbols(int requested);
      return (requested == 0) ? 1024 : requested;
    endfunction

    static function automatic longint tx_stamp(longint launch, int requested, int ant_delay);
      return wrap(launch + longint'(symbols(requested)) * FFT_N * 64 + ant_delay);
    endfunction

    static function automatic longint mean_slip(int slip_sum, int count);
      longint magnitude;
      longint quotient;
      if (count == 0) return 0;
      magnitude = (slip_sum < 0) ? -slip_sum : slip_sum;
      quotient  = (2 * magnitude * 64 + count) / (2 * count);
      return (slip_sum < 0) ? -quotient : quotient;
    endfunction

    static function automatic longint rx_stamp(longint b0, int marker, int count, int slip_sum,
                                               int first_path, int ant_delay);
      return wrap(
          b0 + longint'(marker) * FFT_N * 64 + mean_slip(slip_sum, count) + first_path - ant_delay);
    endfunction

    static function automatic logic [15:0] drift2(int marker, int count);
      return 16'(2 * marker - (count - 1));
    endfunction

    // chip k of a frame as -1, 0 or +1
    static function automatic int chip(logic [CODE_W-1:0] code, int symbols_eff, int k);
      logic [1:0] bits;
      int value;
      bits  = code[2*(k%CHIPS)+:2];
      value = (bits == 2'b01) ? 1 : (bits == 2'b11) ? -1 : 0;
      if (k >= symbols_eff * CHIPS) value = -value;
      return value;
    endfunction
  endclass

  class tsu_result;
    logic [3:0] kind;
    logic [3:0] status;
    logic [7:0] tag;
    longint stamp;
    logic [23:0] value24;
    logic [31:0] value32;
    logic cir;

    function new(logic [3:0] kind, logic [3:0] status, logic [7:0] tag, longint stamp,
                 logic [23:0] value24 = 0, logic [31:0] value32 = 0, logic cir = 0);
      this.kind = kind;
      this.status = status;
      this.tag = tag;
      this.stamp = stamp;
      this.value24 = value24;
      this.value32 = value32;
      this.cir = cir;
    endfunction

    function logic [ENTRY_W-1:0] entry();
      entry = '0;
      entry[ENTRY_TYPE_LSB+:4] = kind;
      entry[ENTRY_STATUS_LSB+:4] = status;
      entry[ENTRY_TAG_LSB+:8] = tag;
      entry[ENTRY_TIME_LSB+:TIME_W] = stamp[TIME_W-1:0];
      entry[ENTRY_VALUE24_LSB+:24] = value24;
      entry[ENTRY_VALUE32_LSB+:32] = value32;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Design and stimulus
  // ------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [TIME_W-1:0] sys_time;
  logic time_load = 1'b0;
  logic [TIME_W-1:0] time_load_value;

  logic [ANT_DELAY_W-1:0] cfg_ant_delay_rx = '0;
  logic [ANT_DELAY_W-1:0] cfg_ant_delay_tx = '0;
  logic [TURNAROUND_W-1:0] cfg_turnaround = '0;
  logic [CODE_W-1:0] host_code;
  logic host_rx_reset = 1'b0;
  logic host_tx_abort = 1'b0;
  logic host_rx_tag_load = 1'b0;
  logic [TAG_W-1:0] host_rx_tag_value = '0;
  logic host_tx_req = 1'b0;
  logic [TIME_W-1:0] host_tx_time = '0;
  logic [SYM_COUNT_W-1:0] host_tx_symbols = '0;
  logic [TAG_W-1:0] host_tx_tag = '0;
  logic acq_frame_done = 1'b0;
  logic [RES_STATUS_W-1:0] acq_frame_status = '0;
  logic [TIME_W-1:0] acq_b0_time = '0;
  logic [SYM_COUNT_W-1:0] acq_marker_symbol = '0;
  logic [SYM_COUNT_W-1:0] acq_acc_count = '0;
  logic acq_acc_sat = 1'b0;
  logic [SLIP_SUM_W-1:0] acq_slip_sum = '0;
  logic fpd_done = 1'b0;
  logic fpd_found = 1'b0;
  logic [POS_W-1:0] fpd_first_path = '0;
  logic rng_lookup_valid = 1'b0;
  logic [TAG_W-1:0] rng_lookup_tx1_tag = '0;
  logic [TAG_W-1:0] rng_lookup_rx2_tag = '0;
  logic [TAG_W-1:0] rng_lookup_tx3_tag = '0;

  wire tsu_rx_suspend;
  wire tsu_tx_pending;
  wire tsu_tx_active;
  wire dac_pulse_valid;
  wire dac_pulse_lane;
  wire dac_pulse_neg;
  wire [FINE_DELAY_W-1:0] dac_fine_delay;
  wire dac_tx_active;
  wire dac_payload_start;
  wire tsu_rx_result_valid;
  wire tsu_rx_result_cir;
  wire [ENTRY_W-1:0] tsu_rx_result_entry;
  wire tsu_tx_result_valid;
  wire [ENTRY_W-1:0] tsu_tx_result_entry;
  wire [TIME_W-1:0] tsu_lookup_tx1_time;
  wire tsu_lookup_tx1_hit;
  wire [TIME_W-1:0] tsu_lookup_rx2_time;
  wire [DRIFT2_W-1:0] tsu_lookup_rx2_drift2;
  wire tsu_lookup_rx2_hit;
  wire [TIME_W-1:0] tsu_lookup_tx3_time;
  wire tsu_lookup_tx3_hit;

  sfu_tsu #(
      .FFT_N(FFT_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sys_time(sys_time),
      .cfg_rx_enable(1'b1),
      .cfg_ant_delay_rx(cfg_ant_delay_rx),
      .cfg_ant_delay_tx(cfg_ant_delay_tx),
      .cfg_turnaround(cfg_turnaround),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .host_tx_abort(host_tx_abort),
      .host_rx_tag_load(host_rx_tag_load),
      .host_rx_tag_value(host_rx_tag_value),
      .host_tx_req(host_tx_req),
      .host_tx_time(host_tx_time),
      .host_tx_symbols(host_tx_symbols),
      .host_tx_tag(host_tx_tag),
      .acq_frame_done(acq_frame_done),
      .acq_frame_status(acq_frame_status),
      .acq_b0_time(acq_b0_time),
      .acq_marker_symbol(acq_marker_symbol),
      .acq_acc_count(acq_acc_count),
      .acq_acc_sat(acq_acc_sat),
      .acq_slip_sum(acq_slip_sum),
      .fpd_done(fpd_done),
      .fpd_found(fpd_found),
      .fpd_first_path(fpd_first_path),
      .fpd_peak_mag(16'd0),
      .tsu_rx_suspend(tsu_rx_suspend),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .dac_pulse_valid(dac_pulse_valid),
      .dac_pulse_lane(dac_pulse_lane),
      .dac_pulse_neg(dac_pulse_neg),
      .dac_fine_delay(dac_fine_delay),
      .dac_tx_active(dac_tx_active),
      .dac_payload_start(dac_payload_start),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_cir(tsu_rx_result_cir),
      .tsu_rx_result_entry(tsu_rx_result_entry),
      .tsu_tx_result_valid(tsu_tx_result_valid),
      .tsu_tx_result_entry(tsu_tx_result_entry),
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

  // timebase with loads of bits 39:7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sys_time <= '0;
    else if (time_load) sys_time <= {time_load_value[TIME_W-1:7], 7'd0};
    else sys_time <= sys_time + TIME_CYCLE_STEP;
  end

  // ------------------------------------------------------------------
  // Scoreboard
  // ------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  int launches = 0;
  longint cycle = 0;
  bit check_suspend = 1'b1;

  tsu_result tx_expected[$];
  tsu_result rx_expected[$];

  function automatic void expect_tx(logic [3:0] kind, logic [3:0] status, logic [7:0] tag,
                                    longint stamp);
    tsu_result result = new(kind, status, tag, stamp);
    tx_expected.push_back(result);
  endfunction

  function automatic void expect_rx(logic [3:0] kind, logic [3:0] status, logic [7:0] tag,
                                    longint stamp, logic [23:0] value24 = 0,
                                    logic [31:0] value32 = 0, logic cir = 0);
    tsu_result result = new(kind, status, tag, stamp, value24, value32, cir);
    rx_expected.push_back(result);
  endfunction

  // model of the transmit side
  typedef enum {
    M_IDLE,
    M_PENDING,
    M_ACTIVE,
    M_PAYLOAD
  } model_state_e;
  model_state_e m_state = M_IDLE;
  longint m_launch;
  int m_symbols;
  logic [7:0] m_tag;
  longint m_stamp;
  longint m_req_cycle;
  longint m_suspend_cycle;
  bit m_suspend;
  int m_frame_cycle;

  // model of the buffers
  bit m_txbuf_valid[16];
  logic [7:0] m_txbuf_tag[16];
  longint m_txbuf_time[16];
  bit m_rxbuf_valid[16];
  logic [7:0] m_rxbuf_tag[16];
  longint m_rxbuf_time[16];
  logic [15:0] m_rxbuf_drift2[16];

  bit lookup_due = 1'b0;
  bit exp_tx1_hit;
  bit exp_rx2_hit;
  bit exp_tx3_hit;
  longint exp_tx1_time;
  longint exp_rx2_time;
  logic [15:0] exp_rx2_drift2;
  longint exp_tx3_time;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // accumulator saturation of the frame that the detector works on
  bit m_frame_acc_sat;
  int acc_sat_checks[2];

  task automatic compare_result(string side, logic [ENTRY_W-1:0] got, bit got_cir,
                                ref tsu_result queue[$]);
    tsu_result want;
    logic [ENTRY_W-1:0] want_entry;
    checks++;
    if (queue.size() == 0) begin
      fail($sformatf("%s result %h with none expected", side, got));
      return;
    end
    want = queue.pop_front();
    want_entry = want.entry();

    // only entries whose CIR was computed carry the flag
    if ((side == "RX") && want.cir) begin
      want_entry[ENTRY_ACC_SAT_BIT] = m_frame_acc_sat;
      acc_sat_checks[m_frame_acc_sat]++;
    end

    if (got !== want_entry) fail($sformatf("%s result %h, expected %h", side, got, want_entry));
    if ((side == "RX") && (got_cir !== want.cir)) fail("RX result CIR flag");
  endtask

  always @(posedge clk) begin
    int expect_valid;
    int expect_neg;
    bit expect_active;
    bit expect_payload;
    bit launch_now;
    bit expect_suspend;
    bit busy_before;
    int value;
    longint now;
    cycle++;
    now = sys_time;

    if (rst_n) begin
      // a good frame end takes the flag, a receive reset in that cycle drops the frame
      if (acq_frame_done && (acq_frame_status == ST_OK) && !host_rx_reset) begin
        m_frame_acc_sat = acq_acc_sat;
      end

      // lookup outputs one cycle after the request
      if (lookup_due) begin
        checks++;
        if (tsu_lookup_tx1_hit !== exp_tx1_hit) fail("tx1 hit");
        if (exp_tx1_hit && (tsu_lookup_tx1_time !== exp_tx1_time[TIME_W-1:0])) fail("tx1 time");
        if (tsu_lookup_rx2_hit !== exp_rx2_hit) fail("rx2 hit");
        if (exp_rx2_hit && (tsu_lookup_rx2_time !== exp_rx2_time[TIME_W-1:0])) fail("rx2 time");
        if (exp_rx2_hit && (tsu_lookup_rx2_drift2 !== exp_rx2_drift2)) fail("rx2 drift2");
        if (tsu_lookup_tx3_hit !== exp_tx3_hit) fail("tx3 hit");
        if (exp_tx3_hit && (tsu_lookup_tx3_time !== exp_tx3_time[TIME_W-1:0])) fail("tx3 time");
      end
      lookup_due = rng_lookup_valid;
      if (rng_lookup_valid) begin
        int i1 = rng_lookup_tx1_tag[3:0];
        int i2 = rng_lookup_rx2_tag[3:0];
        int i3 = rng_lookup_tx3_tag[3:0];
        exp_tx1_hit = m_txbuf_valid[i1] && (m_txbuf_tag[i1] == rng_lookup_tx1_tag);
        exp_tx1_time = m_txbuf_time[i1];
        exp_rx2_hit = m_rxbuf_valid[i2] && (m_rxbuf_tag[i2] == rng_lookup_rx2_tag);
        exp_rx2_time = m_rxbuf_time[i2];
        exp_rx2_drift2 = m_rxbuf_drift2[i2];
        exp_tx3_hit = m_txbuf_valid[i3] && (m_txbuf_tag[i3] == rng_lookup_tx3_tag);
        exp_tx3_time = m_txbuf_time[i3];
      end

      // results, and the buffer writes they carry
      if (tsu_tx_result_valid) begin
        compare_result("TX", tsu_tx_result_entry, 1'b0, tx_expected);
        if (tsu_tx_result_entry[ENTRY_STATUS_LSB+:4] == ST_OK) begin
          int i = tsu_tx_result_entry[ENTRY_TAG_LSB+:4];
          m_txbuf_valid[i] = 1'b1;
          m_txbuf_tag[i]   = tsu_tx_result_entry[ENTRY_TAG_LSB+:8];
          m_txbuf_time[i]  = tsu_tx_result_entry[ENTRY_TIME_LSB+:TIME_W];
        end
      end
      if (tsu_rx_result_valid) begin
        compare_result("RX", tsu_rx_result_entry, tsu_rx_result_cir, rx_expected);
        if (tsu_rx_result_entry[ENTRY_STATUS_LSB+:4] == ST_OK) begin
          int i = tsu_rx_result_entry[ENTRY_TAG_LSB+:4];
          m_rxbuf_valid[i] = 1'b1;
          m_rxbuf_tag[i] = tsu_rx_result_entry[ENTRY_TAG_LSB+:8];
          m_rxbuf_time[i] = tsu_rx_result_entry[ENTRY_TIME_LSB+:TIME_W];
          m_rxbuf_drift2[i] = tsu_rx_result_entry[ENTRY_VALUE32_LSB+16+:16];
        end
      end

      // expected DAC outputs of this cycle
      launch_now = (m_state == M_PENDING) && ((now >> 7) == (m_launch >> 7));
      if (launch_now) begin
        m_state = M_ACTIVE;
        m_frame_cycle = 0;
        launches++;
      end
      expect_active = 1'b0;
      expect_valid = 0;
      expect_neg = 0;
      expect_payload = 1'b0;
      if (m_state == M_ACTIVE) begin
        expect_active = 1'b1;
        if (m_frame_cycle % 2 == 0) begin
          value = tsu_model::chip(host_code, m_symbols, m_frame_cycle / 2);
          expect_valid = (value != 0);
          expect_neg = (value < 0);
        end
      end else if (m_state == M_PAYLOAD) begin
        expect_payload = 1'b1;
      end
      checks++;
      if (dac_tx_active !== expect_active) fail($sformatf("dac_tx_active %b", dac_tx_active));
      if (dac_pulse_valid !== expect_valid[0])
        fail($sformatf("dac_pulse_valid %b", dac_pulse_valid));
      if (dac_pulse_neg !== expect_neg[0]) fail("dac_pulse_neg");
      if (dac_pulse_lane !== (expect_active && m_launch[6])) fail("dac_pulse_lane");
      if (dac_fine_delay !== (expect_active ? m_launch[5:0] : 6'd0)) fail("dac_fine_delay");
      if (dac_payload_start !== expect_payload) fail("dac_payload_start");
      if (tsu_tx_active !== (expect_active || expect_payload)) fail("tsu_tx_active");

      // expected suspension
      if ((m_state == M_PENDING) && (cycle >= m_req_cycle + SUSPEND_LATENCY) &&
          (tsu_model::interval(
              now, m_suspend_cycle << 7
          ) >= 0))
        m_suspend = 1'b1;
      expect_suspend = m_suspend || (m_state != M_IDLE && m_state != M_PENDING);
      if (check_suspend && (tsu_rx_suspend !== expect_suspend))
        fail($sformatf("tsu_rx_suspend %b", tsu_rx_suspend));

      // A request meets the state at the start of its cycle, so one in the
      // cycle of an abort, a late end or the payload strobe is refused as busy.
      busy_before = (m_state != M_IDLE);

      // frame progress, abort, late watch
      if (host_tx_abort && (m_state == M_PENDING || m_state == M_ACTIVE)) begin
        expect_tx(RES_TYPE_TX, ST_TX_ABORTED, m_tag, m_launch);
        m_state   = M_IDLE;
        m_suspend = 1'b0;
      end else if (m_state == M_PAYLOAD) begin
        expect_tx(RES_TYPE_TX, ST_OK, m_tag, m_stamp);
        m_state   = M_IDLE;
        m_suspend = 1'b0;
      end else if (m_state == M_ACTIVE) begin
        m_frame_cycle++;
        if (m_frame_cycle == m_symbols * FFT_N / 2 + FFT_N / 2) m_state = M_PAYLOAD;
      end else if ((m_state == M_PENDING) && (tsu_model::interval(
              m_launch >> 7 << 7, now
          ) < 0)) begin
        expect_tx(RES_TYPE_TX, ST_TX_LATE, m_tag, m_launch);
        m_state   = M_IDLE;
        m_suspend = 1'b0;
      end

      // requests see the state of their own cycle
      if (host_tx_req) begin
        if (busy_before) begin
          expect_tx(RES_TYPE_TX, ST_TX_BUSY, host_tx_tag, host_tx_time);
        end else if (tsu_model::interval(host_tx_time, now) < MIN_LEAD) begin
          expect_tx(RES_TYPE_TX, ST_TX_LATE, host_tx_tag, host_tx_time);
        end else begin
          m_state = M_PENDING;
          m_launch = host_tx_time;
          m_symbols = tsu_model::symbols(host_tx_symbols);
          m_tag = host_tx_tag;
          m_stamp = tsu_model::tx_stamp(host_tx_time, host_tx_symbols, cfg_ant_delay_tx);
          m_req_cycle = cycle;
          m_suspend_cycle =
              tsu_model::wrap((host_tx_time >> 7 << 7) - (longint'(cfg_turnaround) << 7)) >> 7;
          m_suspend = 1'b0;
        end
      end
    end
  end

  // cycle watchdog
  longint max_cycles = 2_000_000;

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
    $display("FAIL tb_tsu FFT_N=%0d: %0d errors", FFT_N, errors);
    $finish;
  end

  // the host refuses a second request within the check window, so the
  // model is given room between requests
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic tx_request(longint launch, int symbols, logic [7:0] tag);
    host_tx_req <= 1'b1;
    host_tx_time <= launch[TIME_W-1:0];
    host_tx_symbols <= symbols[SYM_COUNT_W-1:0];
    host_tx_tag <= tag;
    @(posedge clk);
    host_tx_req <= 1'b0;
  endtask

  task automatic tx_abort();
    host_tx_abort <= 1'b1;
    @(posedge clk);
    host_tx_abort <= 1'b0;
  endtask

  task automatic load_time(longint value);
    time_load <= 1'b1;
    time_load_value <= value[TIME_W-1:0];
    @(posedge clk);
    time_load <= 1'b0;
  endtask

  task automatic lookup(logic [7:0] tx1, logic [7:0] rx2, logic [7:0] tx3);
    rng_lookup_valid   <= 1'b1;
    rng_lookup_tx1_tag <= tx1;
    rng_lookup_rx2_tag <= rx2;
    rng_lookup_tx3_tag <= tx3;
    @(posedge clk);
    rng_lookup_valid <= 1'b0;
  endtask

  task automatic wait_tx_idle();
    int guard = 0;
    wait_cycles(2);
    while ((m_state != M_IDLE || tsu_tx_pending || tsu_tx_active) && guard < 4_000_000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(4);
  endtask

  // Stimulus is driven right after a clock edge, where sys_time still shows
  // the cycle before the one in which the design sees the request.
  function automatic longint request_time();
    return tsu_model::wrap(sys_time + TIME_CYCLE_STEP);
  endfunction

  // time of the request cycle plus a lead, with a chosen lane and fine code
  function automatic longint launch_at(int lead_cycles, int lane, int fine);
    return tsu_model::wrap(((request_time() >> 7) + lead_cycles) << 7 | (lane << 6) | fine);
  endfunction

  task automatic rx_frame(logic [3:0] status, longint b0, int marker, int count, int slip_sum);
    acq_frame_done <= 1'b1;
    acq_frame_status <= status;
    acq_b0_time <= b0[TIME_W-1:0];
    acq_marker_symbol <= marker[SYM_COUNT_W-1:0];
    acq_acc_count <= count[SYM_COUNT_W-1:0];
    acq_acc_sat <= 1'($urandom_range(0, 1));
    acq_slip_sum <= slip_sum[SLIP_SUM_W-1:0];
    @(posedge clk);
    acq_frame_done <= 1'b0;
  endtask

  task automatic wait_rx_results();
    int guard = 0;
    while (rx_expected.size() != 0 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(2);
  endtask

  task automatic rx_path(bit found, int first_path);
    fpd_done <= 1'b1;
    fpd_found <= found;
    fpd_first_path <= first_path[POS_W-1:0];
    @(posedge clk);
    fpd_done <= 1'b0;
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  logic [7:0] rx_tag = 8'd0;

  task automatic test_exact_launch();
    int launch_count = launches;
    $display("cycle %0d test: exact launch on every lane and fine-delay code", cycle);
    for (int code = 0; code < 128; code++) begin
      int symbols = (code % 3) + 1;
      cfg_turnaround   <= 16'(code % 40);
      cfg_ant_delay_tx <= 16'(code * 37);
      wait_cycles(1);
      tx_request(launch_at(10 + code % 50, code[6], code[5:0]), symbols, 8'(code));
      wait_tx_idle();
      lookup(8'(code), 8'd0, 8'(code + 16));
      wait_cycles(2);
    end
    if (launches - launch_count != 128)
      fail($sformatf("%0d of 128 frames launched", launches - launch_count));
  endtask

  task automatic test_long_preamble();
    $display("cycle %0d test: longest preamble (0 means 1,024 symbols), wrap of 2^40 in flight",
             cycle);
    load_time(TIME_MOD - 64'd600 * 128);
    wait_cycles(2);
    cfg_ant_delay_tx <= 16'hffff;
    tx_request(launch_at(40, 1, 63), 0, 8'h5a);
    wait_tx_idle();
    lookup(8'h5a, 8'h00, 8'h4a);
    wait_cycles(2);
  endtask

  task automatic test_late_and_busy();
    longint launch;
    $display("cycle %0d test: late and busy refusal", cycle);
    // one unit short of the minimum lead, then exactly the minimum lead
    tx_request(tsu_model::wrap(request_time() + MIN_LEAD - 1), 1, 8'h10);
    wait_cycles(8);
    tx_request(tsu_model::wrap(request_time() + MIN_LEAD), 1, 8'h11);
    wait_tx_idle();
    // in the past, and half the time range ahead
    tx_request(tsu_model::wrap(request_time() - 1), 1, 8'h12);
    wait_cycles(8);
    tx_request(tsu_model::wrap(request_time() + (TIME_MOD >> 1)), 1, 8'h13);
    wait_cycles(8);
    tx_request(tsu_model::wrap(request_time() + (TIME_MOD >> 1) - 128), 1, 8'h17);
    wait_cycles(8);
    tx_abort();
    wait_cycles(8);
    // busy while pending, then busy while in flight
    launch = launch_at(60, 0, 5);
    tx_request(launch, 2, 8'h14);
    wait_cycles(10);
    tx_request(launch_at(2000, 0, 0), 1, 8'h15);
    wait_cycles(60);
    tx_request(launch_at(2000, 0, 0), 1, 8'h16);
    wait_tx_idle();
  endtask

  task automatic test_abort();
    $display("cycle %0d test: abort while pending and in flight", cycle);
    tx_request(launch_at(100, 1, 9), 1, 8'h20);
    wait_cycles(30);
    tx_abort();
    wait_cycles(200);
    cfg_turnaround <= 16'd20;
    tx_request(launch_at(30, 0, 17), 2, 8'h21);
    wait_cycles(30 + 77);
    tx_abort();
    wait_tx_idle();
    // abort in the check cycles right after the request
    tx_request(launch_at(50, 0, 3), 1, 8'h22);
    tx_abort();
    wait_cycles(80);
    // abort with nothing to abort
    tx_abort();
    wait_cycles(5);
    // aborted frames leave no buffer entry
    lookup(8'h20, 8'h00, 8'h21);
    wait_cycles(2);
  endtask

  task automatic test_suspend_window();
    $display("cycle %0d test: suspension window, including a turnaround already passed", cycle);
    for (int turn = 0; turn < 40; turn += 3) begin
      cfg_turnaround <= 16'(turn);
      wait_cycles(1);
      tx_request(launch_at(8 + turn % 23, turn % 2, turn), 1, 8'(8'h30 + turn));
      wait_tx_idle();
    end
    cfg_turnaround <= 16'd60000;
    wait_cycles(1);
    tx_request(launch_at(300, 0, 0), 1, 8'h2f);
    wait_tx_idle();
  endtask

  task automatic test_timebase_load();
    longint launch;
    $display("cycle %0d test: timebase loads while a transmit is pending", cycle);
    check_suspend = 1'b0;
    // a load onto the launch cycle launches in that cycle
    launch = launch_at(5000, 1, 33);
    tx_request(launch, 1, 8'h40);
    wait_cycles(20);
    load_time(launch & ~64'h7f);
    wait_tx_idle();
    // a load past the launch cycle never launches and ends late
    launch = launch_at(5000, 0, 1);
    tx_request(launch, 1, 8'h41);
    wait_cycles(20);
    load_time(tsu_model::wrap(launch + 128));
    wait_tx_idle();
    // a load backwards only delays the launch
    launch = launch_at(300, 0, 2);
    tx_request(launch, 1, 8'h42);
    wait_cycles(20);
    load_time(tsu_model::wrap(launch - 500 * 128));
    wait_tx_idle();
    check_suspend = 1'b1;
  endtask

  task automatic test_rx_timestamp();
    int marker;
    int count;
    int slip;
    int path;
    longint b0;
    $display("cycle %0d test: RX timestamp formula, negative slips, wrap of 2^40", cycle);
    for (int n = 0; n < 60; n++) begin
      count  = (n % 5 == 0) ? 1 : $urandom_range(1, 1024);
      marker = count + $urandom_range(0, 3);
      slip   = (n % 7 == 0) ? -32768 : (n % 7 == 1) ? 32767 : $urandom_range(0, 4000) - 2000;
      // exact halves, which round away from zero
      if (n % 11 == 0) begin
        count  = 128 * (2 * (n % 4) + 1);
        marker = count;
        slip   = (2 * (n % 4) + 1) * ((n % 2) ? 1 : -1);
      end
      path = $urandom_range(0, FFT_N * 64 - 1);
      b0 = (n % 4 == 0) ?
          TIME_MOD - $urandom_range(1, 1 << 20) : {$urandom, $urandom} & (TIME_MOD - 1);
      cfg_ant_delay_rx <= 16'($urandom);
      wait_cycles(1);
      expect_rx(RES_TYPE_RX, ST_OK, rx_tag, tsu_model::rx_stamp(
                b0, marker, count, slip, path, cfg_ant_delay_rx), 24'(path), {
                tsu_model::drift2(marker, count), 16'(count)}, 1'b1);
      rx_frame(ST_OK, b0, marker, count, slip);
      wait_cycles(n % 3 == 0 ? 2 : 40);
      rx_path(1'b1, path);
      wait_rx_results();
      lookup(8'h00, rx_tag, 8'h00);
      wait_cycles(1);
      lookup(8'h00, rx_tag + 8'd16, 8'h00);
      rx_tag++;
      wait_cycles(2);
    end
  endtask

  task automatic test_rx_errors();
    $display("cycle %0d test: RX errors, no path, receive reset, tag load", cycle);
    expect_rx(RES_TYPE_RX, ST_RX_LOST_LOCK, rx_tag, 0);
    rx_frame(ST_RX_LOST_LOCK, 0, 0, 0, 0);
    rx_tag++;
    wait_cycles(4);
    expect_rx(RES_TYPE_RX, ST_RX_NO_PATH, rx_tag, 0, 0, 0, 1'b1);
    rx_frame(ST_OK, 40'h12_3456_7800, 70, 64, -3);
    wait_cycles(50);
    rx_path(1'b0, 0);
    rx_tag++;
    wait_cycles(8);
    expect_rx(RES_TYPE_RX, ST_RX_ABORTED, rx_tag, 0);
    rx_frame(ST_OK, 40'h12_3456_7800, 70, 64, -3);
    wait_cycles(50);
    host_rx_reset <= 1'b1;
    @(posedge clk);
    host_rx_reset <= 1'b0;
    rx_tag++;
    wait_cycles(8);
    // a receive reset in the cycle of a good frame's end aborts it
    expect_rx(RES_TYPE_RX, ST_RX_ABORTED, rx_tag, 0);
    host_rx_reset <= 1'b1;
    rx_frame(ST_OK, 40'h12_3456_7800, 70, 64, -3);
    host_rx_reset <= 1'b0;
    rx_tag++;
    wait_cycles(60);
    rx_path(1'b1, 64);
    wait_cycles(8);
    host_rx_tag_load  <= 1'b1;
    host_rx_tag_value <= 8'hf0;
    @(posedge clk);
    host_rx_tag_load <= 1'b0;
    rx_tag = 8'hf0;
    // an error frame while a good one waits for the detector
    expect_rx(RES_TYPE_RX, ST_RX_SHORT_PREAMBLE, 8'hf1, 0);
    expect_rx(RES_TYPE_RX, ST_OK, 8'hf0, tsu_model::rx_stamp(40'h1, 9, 8, 5, 640, cfg_ant_delay_rx),
              24'd640, {tsu_model::drift2(9, 8), 16'd8}, 1'b1);
    rx_frame(ST_OK, 40'h1, 9, 8, 5);
    wait_cycles(40);
    rx_frame(ST_RX_SHORT_PREAMBLE, 0, 0, 0, 0);
    rx_path(1'b1, 640);
    wait_cycles(8);
    rx_tag = 8'hf2;
    // stale entry, slot 0 now holds 0xf0
    lookup(8'h00, 8'he0, 8'h00);
    wait_cycles(1);
    lookup(8'h00, 8'hf0, 8'h00);
    wait_cycles(2);
  endtask

  task automatic test_tx_hold();
    longint launch;
    $display("cycle %0d test: busy refusals in the cycle of a frame outcome", cycle);
    // request in the abort cycle of a pending frame
    tx_request(launch_at(300, 0, 7), 1, 8'h50);
    wait_cycles(20);
    host_tx_abort <= 1'b1;
    tx_request(launch_at(400, 1, 8), 1, 8'h51);
    host_tx_abort <= 1'b0;
    wait_tx_idle();
    // request in the payload strobe cycle, then one in the cycle after
    for (int gap = 0; gap < 2; gap++) begin
      tx_request(launch_at(40, gap, 9), 1, 8'(8'h52 + 2 * gap));
      @(negedge clk);
      while (!dac_payload_start) @(negedge clk);
      repeat (gap) @(negedge clk);
      host_tx_req  <= 1'b1;
      host_tx_time <= launch_at(500, 0, 0);
      host_tx_tag  <= 8'(8'h53 + 2 * gap);
      @(posedge clk);
      host_tx_req <= 1'b0;
      wait_tx_idle();
    end
  endtask

  task automatic test_rx_hold();
    $display("cycle %0d test: error frames next to an abort or a detector result", cycle);
    // error frame in the cycle before a receive reset aborts the waiting frame
    expect_rx(RES_TYPE_RX, ST_RX_ABORTED, rx_tag, 0);
    expect_rx(RES_TYPE_RX, ST_RX_SHORT_PREAMBLE, rx_tag + 8'd1, 0);
    rx_frame(ST_OK, 40'h12_3456_7800, 70, 64, -3);
    wait_cycles(40);
    rx_frame(ST_RX_SHORT_PREAMBLE, 0, 0, 0, 0);
    host_rx_reset <= 1'b1;
    @(posedge clk);
    host_rx_reset <= 1'b0;
    rx_tag += 8'd2;
    wait_rx_results();
    // error frame whose result meets the detector result
    expect_rx(RES_TYPE_RX, ST_OK, rx_tag, tsu_model::rx_stamp(
              40'h200, 9, 8, 5, 320, cfg_ant_delay_rx), 24'd320, {tsu_model::drift2(9, 8), 16'd8},
              1'b1);
    expect_rx(RES_TYPE_RX, ST_RX_LOST_LOCK, rx_tag + 8'd1, 0);
    rx_frame(ST_OK, 40'h200, 9, 8, 5);
    wait_cycles(40);
    rx_path(1'b1, 320);
    wait_cycles(1);
    rx_frame(ST_RX_LOST_LOCK, 0, 0, 0, 0);
    rx_tag += 8'd2;
    wait_rx_results();
  endtask

  task automatic test_same_cycle_lookup();
    $display("cycle %0d test: a lookup in the cycle of a buffer write sees the old entry", cycle);
    expect_rx(RES_TYPE_RX, ST_OK, rx_tag, tsu_model::rx_stamp(40'h77, 3, 4, 0, 0, cfg_ant_delay_rx),
              24'd0, {tsu_model::drift2(3, 4), 16'd4}, 1'b1);
    rx_frame(ST_OK, 40'h77, 3, 4, 0);
    wait_cycles(40);
    rx_path(1'b1, 0);
    while (!tsu_rx_result_valid) @(posedge clk);
    // lookups are issued in the write cycle and the one after
    rng_lookup_valid   <= 1'b1;
    rng_lookup_rx2_tag <= rx_tag;
    @(posedge clk);
    @(posedge clk);
    rng_lookup_valid <= 1'b0;
    rx_tag++;
    wait_cycles(4);
  endtask

  initial begin
    host_code = '0;
    for (int k = 0; k < CHIPS; k++) host_code[2*k+:2] = 2'($urandom_range(0, 3));
    // make sure chip 0 is a pulse and chip 1 is zero in the first frames
    host_code[1:0]  = 2'b11;
    host_code[3:2]  = 2'b00;
    time_load_value = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    test_exact_launch();
    test_late_and_busy();
    test_abort();
    test_suspend_window();
    test_timebase_load();
    test_long_preamble();
    test_rx_timestamp();
    test_rx_errors();
    test_tx_hold();
    test_rx_hold();
    test_same_cycle_lookup();

    wait_cycles(20);
    if (tx_expected.size() != 0) fail($sformatf("%0d TX results missing", tx_expected.size()));
    if (rx_expected.size() != 0) fail($sformatf("%0d RX results missing", rx_expected.size()));
    if ((acc_sat_checks[0] == 0) || (acc_sat_checks[1] == 0)) begin
      fail($sformatf("accumulator saturation checked %0d times clear and %0d times set",
                     acc_sat_checks[0], acc_sat_checks[1]));
    end
    if (errors == 0)
      $display("PASS tb_tsu FFT_N=%0d: %0d checks, %0d launches, %0d of %0d CIR results saturated",
               FFT_N, checks, launches, acc_sat_checks[1], acc_sat_checks[0] + acc_sat_checks[1]);
    else $display("FAIL tb_tsu FFT_N=%0d: %0d errors", FFT_N, errors);
    $finish;
  end

endmodule
