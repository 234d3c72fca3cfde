// Functional cover points of the top-level tests

typedef class sfu_tlm;

class sfu_coverage;
  int fft_n;
  int ctrl_count;
  int fifo_depth;
  sfu_tlm tlm;

  // result outcome
  bit [7:0] outcome;
  bit [2:0] ctrl;

  // launch
  bit lane;
  bit [5:0] fine;
  int symbols;

  // TX request and TX timestamp
  int lead_kind;
  bit request_wrap;
  int request_symbols;
  bit stamp_wrap;

  // RX result and the channel behind it
  bit [3:0] rx_status;
  int kused;
  int ppm_tenths;
  int snr_tenths;
  int profile;
  int slips;

  // ranging command in the model
  bit [3:0] range_status;
  int stale_kind;
  int ra_kind;
  int da_kind;
  int rb_kind;
  int db_kind;
  int exchange_wrap;
  int drift2;
  int tof_kind;

  // tracker
  int tracker_action;
  int age_reason;
  int prediction_source;
  int prediction_side;
  int tracker_ctrl;

  // ranging unit commands
  bit command_predict;
  bit command_held;
  bit command_repeat;
  int commands_in_flight;
  int predict_mask_kind;

  // result FIFO
  int fifo_level_kind;
  bit fifo_overflow;
  int push_kind;
  bit [3:0] dropped_kind;
  int flush_kind;
  bit flush_push;

  // soft resets
  int reset_kind;
  int rx_state;
  int tx_state;

  // code guard
  int guard_source;
  bit guard_refused;
  bit guard_commit;

  // CIR readout
  int packet_end;
  int packet_stall;
  bit header_stalled;

  // asynchronous reset
  int async_activity;

  covergroup cg_result;
    cp_outcome: coverpoint outcome {
      bins rx_ok = {8'h10};
      bins rx_lost_lock = {8'h11};
      bins rx_marker_timeout = {8'h12};
      bins rx_short_preamble = {8'h13};
      bins rx_aborted = {8'h14};
      bins rx_no_path = {8'h15};
      bins tx_ok = {8'h20};
      bins tx_late = {8'h26};
      bins tx_busy = {8'h27};
      bins tx_aborted = {8'h28};
      bins range_ok = {8'h30};
      bins range_stale = {8'h39};
      bins range_interval = {8'h3A};
      bins range_denom = {8'h3B};
      bins predict_ok = {8'h40};
      bins predict_no_state = {8'h4C};
    }
    cp_ctrl: coverpoint ctrl;
  endgroup

  covergroup cg_launch;
    cp_lane: coverpoint lane;
    cp_fine: coverpoint fine {bins code[] = {[0 : 63]};}
    cp_symbols: coverpoint symbols {
      bins short = {[1 : 15]}; bins poll = {[16 : 63]}; bins long = {[64 : 1024]};
    }
    x_lane_fine: cross cp_lane, cp_fine;
  endgroup

  covergroup cg_tx_request;
    cp_lead: coverpoint lead_kind {
      bins past = {0};
      bins below_minimum = {1};
      bins near_minimum = {2};
      bins ahead = {3};
      bins beyond_half_range = {4};
    }
    cp_wrap: coverpoint request_wrap {bins none = {0}; bins wrap_before_launch = {1};}
    cp_symbols: coverpoint request_symbols {
      bins short = {[1 : 15]};
      bins poll = {[16 : 63]};
      bins long = {[64 : 1023]};
      bins zero_is_1024 = {0};
    }
  endgroup

  covergroup cg_tx_stamp;
    cp_wrap: coverpoint stamp_wrap {bins none = {0}; bins wrap_in_stamp = {1};}
  endgroup

  covergroup cg_rx;
    cp_status: coverpoint rx_status {
      bins ok = {ST_OK};
      bins lost_lock = {ST_RX_LOST_LOCK};
      bins marker_timeout = {ST_RX_MARKER_TIMEOUT};
      bins short_preamble = {ST_RX_SHORT_PREAMBLE};
      bins aborted = {ST_RX_ABORTED};
      bins no_path = {ST_RX_NO_PATH};
    }
    // Kused never reaches 1,024, because the marker time-out comes 1,024 symbols after
    // detection and the carrier estimate takes K + 2 of them.
    cp_kused: coverpoint kused {
      bins one = {1};
      bins few = {[2 : 15]};
      bins short = {[16 : 63]};
      bins mid = {[64 : 255]};
      bins long = {[256 : 1023]};
    }
    cp_ppm_sign: coverpoint ppm_tenths {
      bins negative = {[-100000 : -1]}; bins zero = {0}; bins positive = {[1 : 100000]};
    }
    cp_ppm_size: coverpoint ppm_tenths {
      bins zero = {0};
      bins within_5 = {[-50 : -1], [1 : 50]};
      bins within_20 = {[-200 : -51], [51 : 200]};
      bins over_20 = {[-100000 : -201], [201 : 100000]};
    }
    cp_snr: coverpoint snr_tenths {
      bins low = {[-1000 : 119]};
      bins mid = {[120 : 249]};
      bins high = {[250 : 999]};
      bins noise_off = {[1000 : 100000]};
    }
    cp_profile: coverpoint profile {
      bins single_path = {0}; bins first_path_strongest = {1}; bins first_path_weak = {2};
    }
    cp_slips: coverpoint slips {bins none = {0}; bins few = {[1 : 3]}; bins many = {[4 : 100000]};}
    x_kused_ppm: cross cp_kused, cp_ppm_sign;
    x_profile_snr: cross cp_profile, cp_snr;
  endgroup

  covergroup cg_range;
    cp_status: coverpoint range_status {
      bins ok = {ST_OK};
      bins stale_tag = {ST_RNG_STALE_TAG};
      bins interval = {ST_RNG_INTERVAL};
      bins denom = {ST_RNG_DENOM};
    }
    cp_stale: coverpoint stale_kind {
      bins poll = {1}; bins reply = {2}; bins final_tx = {3}; bins several = {4};
    }
    cp_ra: coverpoint ra_kind {
      bins negative = {0};
      bins zero = {1};
      bins near_zero = {2};
      bins normal = {3};
      bins near_limit = {4};
      bins over_limit = {5};
    }
    cp_da: coverpoint da_kind {
      bins negative = {0};
      bins zero = {1};
      bins near_zero = {2};
      bins normal = {3};
      bins near_limit = {4};
      bins over_limit = {5};
    }
    cp_rb: coverpoint rb_kind {
      bins negative = {0};
      bins zero = {1};
      bins near_zero = {2};
      bins normal = {3};
      bins near_limit = {4};
      bins over_limit = {5};
    }
    cp_db: coverpoint db_kind {
      bins negative = {0};
      bins zero = {1};
      bins near_zero = {2};
      bins normal = {3};
      bins near_limit = {4};
      bins over_limit = {5};
    }
    cp_wrap: coverpoint exchange_wrap {
      bins none = {0}; bins local_wrap = {1}; bins remote_wrap = {2}; bins both = {3};
    }
    cp_drift2: coverpoint drift2 {
      bins near = {[1 : 63]}; bins mid = {[64 : 511]}; bins far = {[512 : $]};
    }
    cp_tof: coverpoint tof_kind {
      bins negative = {0}; bins zero = {1}; bins positive = {2}; bins saturated = {3};
    }
  endgroup

  covergroup cg_tracker;
    cp_action: coverpoint tracker_action {
      bins init_first = {0};
      bins init_after_clear = {1};
      bins init_after_aging = {2};
      bins init_dt_not_positive = {3};
      bins init_dt_over_limit = {4};
      bins filter = {5};
    }
    cp_ctrl: coverpoint tracker_ctrl {bins ctrl[] = {[0 : 7]};}
  endgroup

  covergroup cg_aging;
    cp_reason: coverpoint age_reason {bins negative_age = {0}; bins over_limit = {1};}
  endgroup

  covergroup cg_prediction;
    cp_source: coverpoint prediction_source {bins range = {0}; bins predict = {1};}
    cp_side: coverpoint prediction_side {
      bins before_update = {0}; bins at_update = {1}; bins after_update = {2};
    }
    x_source_side: cross cp_source, cp_side;
  endgroup

  covergroup cg_command;
    cp_kind: coverpoint command_predict {bins range = {0}; bins predict = {1};}
    cp_held: coverpoint command_held {bins taken = {0}; bins held = {1};}
    cp_repeat: coverpoint command_repeat {bins other = {0}; bins same_ctrl_in_flight = {1};}
    // Eight in flight fill the ranging unit's slots. No run had more, because a burst at one
    // command every 10 cycles sees its results after about 80 cycles, so the tracker's twelve
    // slots are not a bin.
    cp_in_flight: coverpoint commands_in_flight {
      bins none = {0}; bins one = {1}; bins some = {[2 : 7]}; bins eight_or_more = {[8 : 1000]};
    }
    cp_mask: coverpoint predict_mask_kind {
      bins empty = {0}; bins one = {1}; bins several = {2}; bins all = {3}; bins beyond_count = {4};
    }
    x_kind_held: cross cp_kind, cp_held;
  endgroup

  covergroup cg_fifo_status;
    cp_level: coverpoint fifo_level_kind {
      bins empty = {0}; bins one = {1}; bins partial = {2}; bins one_free = {3}; bins full = {4};
    }
    cp_overflow: coverpoint fifo_overflow {bins clear = {0}; bins set = {1};}
    x_level_overflow: cross cp_level, cp_overflow;
  endgroup

  covergroup cg_fifo_push;
    cp_pushes: coverpoint push_kind {bins rx = {1}; bins tracker = {2}; bins rx_and_tracker = {3};}
  endgroup

  covergroup cg_fifo_drop;
    cp_dropped: coverpoint dropped_kind {
      bins rx = {RES_TYPE_RX};
      bins tx = {RES_TYPE_TX};
      bins range = {RES_TYPE_RANGE};
      bins predict = {RES_TYPE_PREDICT};
    }
  endgroup

  covergroup cg_flush;
    cp_fifo: coverpoint flush_kind {
      bins empty = {0}; bins partial = {1}; bins full = {2}; bins overflowed = {3};
    }
    cp_push: coverpoint flush_push {bins quiet = {0}; bins push_at_flush = {1};}
  endgroup

  covergroup cg_soft_reset;
    cp_kind: coverpoint reset_kind {
      bins rx_reset = {0}; bins tx_abort = {1}; bins fifo_flush = {2}; bins tracker_clear = {3};
    }
    cp_rx_state: coverpoint rx_state {
      bins idle = {0};
      bins search = {1};
      bins estimate = {2};
      bins accumulate = {3};
      bins engine = {4};
      bins detector = {5};
      bins readout = {6};
    }
    cp_tx_state: coverpoint tx_state {bins idle = {0}; bins pending = {1}; bins in_flight = {2};}
    x_kind_rx_state: cross cp_kind, cp_rx_state;
    x_kind_tx_state: cross cp_kind, cp_tx_state;
  endgroup

  covergroup cg_code_guard;
    cp_source: coverpoint guard_source {
      bins rx_enable = {1};
      bins acquisition = {2};
      bins engine = {3};
      bins detector = {4};
      bins readout = {5};
      bins spectrum = {6};
      bins tx_pending = {7};
      bins tx_in_flight = {8};
    }
    cp_write: coverpoint guard_commit {bins code = {0}; bins commit = {1};}
  endgroup

  covergroup cg_code_write;
    cp_outcome: coverpoint guard_refused {bins accepted = {0}; bins refused = {1};}
    cp_write: coverpoint guard_commit {bins code = {0}; bins commit = {1};}
    x_outcome_write: cross cp_outcome, cp_write;
  endgroup

  covergroup cg_readout;
    cp_end: coverpoint packet_end {
      bins complete = {0}; bins cut_by_engine = {1}; bins cut_by_rx_reset = {2};
    }
    cp_stall: coverpoint packet_stall {
      bins none = {0}; bins short = {[1 : 15]}; bins long = {[16 : $]};
    }
    cp_header: coverpoint header_stalled {bins header_taken = {0}; bins header_stalled = {1};}
  endgroup

  covergroup cg_async_reset;
    cp_activity: coverpoint async_activity {
      bins idle = {0};
      bins receive = {1};
      bins tx_frame = {2};
      bins commands = {3};
      bins packet = {4};
    }
  endgroup

  function new();
    fft_n = 1024;
    ctrl_count = 8;
    fifo_depth = 16;
    cg_result = new();
    cg_launch = new();
    cg_tx_request = new();
    cg_tx_stamp = new();
    cg_rx = new();
    cg_range = new();
    cg_tracker = new();
    cg_aging = new();
    cg_prediction = new();
    cg_command = new();
    cg_fifo_status = new();
    cg_fifo_push = new();
    cg_fifo_drop = new();
    cg_flush = new();
    cg_soft_reset = new();
    cg_code_guard = new();
    cg_code_write = new();
    cg_readout = new();
    cg_async_reset = new();
  endfunction

  function void configure(int fft_n, int ctrl_count, int fifo_depth, sfu_tlm tlm);
    this.fft_n = fft_n;
    this.ctrl_count = ctrl_count;
    this.fifo_depth = fifo_depth;
    this.tlm = tlm;
  endfunction

  // popped results
  function void sample_result(sfu_result result);
    outcome = {result.kind, result.status};
    ctrl = result.ctrl;
    cg_result.sample();
    if (result.kind == RES_TYPE_RX) sample_rx(result);
  endfunction

  function void sample_rx(sfu_result result);
    real snr;
    real ppm;
    real below_db;
    real drift;
    int  paths;
    sfu_model_link_info(snr, ppm, paths, below_db);
    rx_status = result.status;
    kused = (result.status == ST_OK) ? int'(result.value32[15:0]) : -1;
    ppm_tenths = int'(ppm * 10.0);
    snr_tenths = (snr > 10000.0) ? 100000 : int'(snr * 10.0);
    profile = (paths <= 1) ? 0 : (below_db > 0.0) ? 2 : 1;

    // samples of drift over the accumulated symbols, which the delay buffer takes as slips
    drift = real'(kused) * real'(fft_n) * ((ppm < 0.0) ? -ppm : ppm) * 1.0e-6;
    slips = (kused < 0) ? -1 : int'($floor(drift));
    cg_rx.sample();
  endfunction

  function void sample_launch(bit launch_lane, bit [5:0] launch_fine, int launch_symbols);
    lane = launch_lane;
    fine = launch_fine;
    symbols = launch_symbols;
    cg_launch.sample();
  endfunction

  function void sample_tx_stamp(longint launch, longint stamp);
    stamp_wrap = (stamp[39:0] < launch[39:0]);
    cg_tx_stamp.sample();
  endfunction

  // model of a ranging command
  static function int interval_kind(longint value);
    if (value < 0) return 0;
    if (value == 0) return 1;
    if (value < 65536) return 2;
    if (value < (longint'(1) << 32) - (longint'(1) << 24)) return 3;
    if (value < (longint'(1) << 32)) return 4;
    return 5;
  endfunction

  // a command with a stale tag ends before its intervals are formed
  function void sample_tags(bit poll_found, bit reply_found, bit final_found);
    if (poll_found && reply_found && final_found) return;
    if (!poll_found + !reply_found + !final_found > 1) stale_kind = 4;
    else stale_kind = !poll_found ? 1 : !reply_found ? 2 : 3;
    range_status = ST_RNG_STALE_TAG;
    ra_kind = -1;
    da_kind = -1;
    rb_kind = -1;
    db_kind = -1;
    exchange_wrap = -1;
    drift2 = -1;
    tof_kind = -1;
    cg_range.sample();
  endfunction

  function void sample_range(bit [3:0] status, longint tx1, longint rx2, longint tx3, longint rx1r,
                             longint tx2r, longint rx3r, int drift2, longint tof);
    range_status = status;
    stale_kind = 0;
    ra_kind = interval_kind(sdiff40(rx2, tx1));
    da_kind = interval_kind(sdiff40(tx3, rx2));
    rb_kind = interval_kind(sdiff40(rx3r, tx2r));
    db_kind = interval_kind(sdiff40(tx2r, rx1r));
    exchange_wrap = ((tx3[39:0] < tx1[39:0]) ? 1 : 0) + ((rx3r[39:0] < rx1r[39:0]) ? 2 : 0);
    this.drift2 = (status == ST_OK) ? drift2 : -1;
    if (status != ST_OK) tof_kind = -1;
    else if (tof >= (1 << (TOF_W - 1)) - 1 || tof <= -(1 << (TOF_W - 1))) tof_kind = 3;
    else tof_kind = (tof < 0) ? 0 : (tof == 0) ? 1 : 2;
    cg_range.sample();
  endfunction

  // why each controller's state was last dropped: 0 never valid, 1 clear, 2 aging
  int invalid_reason[8];

  function void note_tracker_reset();
    foreach (invalid_reason[c]) invalid_reason[c] = 0;
  endfunction

  function void sample_clear(bit [7:0] mask);
    foreach (invalid_reason[c]) if (mask[c]) invalid_reason[c] = 1;
  endfunction

  function void sample_aging(int c, bit negative);
    invalid_reason[c] = 2;
    age_reason = negative ? 0 : 1;
    cg_aging.sample();
  endfunction

  function void sample_update(int c, bit was_valid, longint dt, longint limit);
    tracker_ctrl = c;
    if (!was_valid) tracker_action = invalid_reason[c];
    else if (dt <= 0) tracker_action = 3;
    else if (dt > limit) tracker_action = 4;
    else tracker_action = 5;
    cg_tracker.sample();
  endfunction

  function void sample_prediction(bit from_predict, longint lead);
    prediction_source = from_predict;
    prediction_side   = (lead < 0) ? 0 : (lead == 0) ? 1 : 2;
    cg_prediction.sample();
  endfunction

  function void sample_drop(bit [3:0] kind);
    dropped_kind = kind;
    cg_fifo_drop.sample();
  endfunction

  // port monitor state
  virtual clk_rst_if vclk;
  virtual apb_if vapb;
  virtual dac_if vdac;
  virtual axis_if vaxis;
  virtual probe_if vprobe;
  bit [31:0] last_status;
  longint last_status_cycle;
  bit rx_enable;
  bit [31:0] tx_time_low;
  bit [31:0] tx_time_high;
  bit [2:0] command_ctrl;
  int range_in_flight[8];
  int results_owed[$];
  bit packet_open;
  bit packet_reset;
  int stall_cycles;
  bit flush_pending;

  function void attach(virtual clk_rst_if vclk, virtual apb_if vapb, virtual dac_if vdac,
                       virtual axis_if vaxis, virtual probe_if vprobe);
    this.vclk   = vclk;
    this.vapb   = vapb;
    this.vdac   = vdac;
    this.vaxis  = vaxis;
    this.vprobe = vprobe;
  endfunction

  function void monitor_reset();
    last_status = 0;
    last_status_cycle = -1000;
    rx_enable = 0;
    tx_time_low = 0;
    tx_time_high = 0;
    command_ctrl = 0;
    foreach (range_in_flight[c]) range_in_flight[c] = 0;
    results_owed.delete();
    packet_open   = 0;
    packet_reset  = 0;
    stall_cycles  = 0;
    flush_pending = 0;
  endfunction

  // STATUS as last read, if it was read within the last 64 cycles
  function bit status_fresh(longint cycle);
    return cycle - last_status_cycle <= 64;
  endfunction

  function int receive_state();
    bit [2:0] state;
    state = last_status[STATUS_ACQ_STATE_LSB+:STATUS_ACQ_STATE_W];
    // the readout bit is also high in the detector's run of a frame with capture
    if (last_status[STATUS_FPD_BUSY_BIT]) return 5;
    if (last_status[STATUS_READOUT_BUSY_BIT]) return 6;
    if (last_status[STATUS_FFT_BUSY_BIT] || state == 3'd4) return 4;
    if (state >= 3'd1 && state <= 3'd3) return int'(state);
    return 0;
  endfunction

  function int transmit_state();
    if (vdac.cb.tx_active === 1'b1 || last_status[STATUS_TX_ACTIVE_BIT]) return 2;
    if (last_status[STATUS_TX_PENDING_BIT]) return 1;
    return 0;
  endfunction

  function int code_guard_source();
    bit [2:0] state;
    state = last_status[STATUS_ACQ_STATE_LSB+:STATUS_ACQ_STATE_W];
    if (vdac.cb.tx_active === 1'b1 || last_status[STATUS_TX_ACTIVE_BIT]) return 8;
    if (last_status[STATUS_TX_PENDING_BIT]) return 7;
    if (last_status[STATUS_SPECTRUM_BUSY_BIT]) return 6;
    if (last_status[STATUS_FPD_BUSY_BIT]) return 4;
    if (last_status[STATUS_READOUT_BUSY_BIT]) return 5;
    if (last_status[STATUS_FFT_BUSY_BIT] || state == 3'd4) return 3;
    if (state == 3'd2 || state == 3'd3) return 2;
    if (rx_enable) return 1;
    return 0;
  endfunction

  function int commands_outstanding();
    int count;
    count = 0;
    foreach (results_owed[i]) if (results_owed[i] > 0) count++;
    return count;
  endfunction

  // one completed APB transfer
  function void apb_transfer(bit write, bit [11:0] addr, bit [31:0] data, bit error, int waits,
                             longint cycle);
    int mask_count;
    bit [7:0] mask;
    if (!write) begin
      if (addr == REG_STATUS && !error) begin
        last_status = data;
        last_status_cycle = cycle;
      end
      if (addr == REG_FIFO_STATUS && !error) begin
        if (data[7:0] == 0) fifo_level_kind = 0;
        else if (data[7:0] == fifo_depth) fifo_level_kind = 4;
        else if (data[7:0] == fifo_depth - 1) fifo_level_kind = 3;
        else if (data[7:0] == 1) fifo_level_kind = 1;
        else fifo_level_kind = 2;
        fifo_overflow = data[16];
        cg_fifo_status.sample();
      end
      return;
    end

    // code writes, refused or not
    if (addr == REG_CODE_COMMIT || addr >= REG_CODE_BASE) begin
      guard_refused = error;
      guard_commit  = (addr == REG_CODE_COMMIT);
      cg_code_write.sample();
      if (error) begin
        guard_source = status_fresh(cycle) ? code_guard_source() : (rx_enable ? 1 : -1);
        cg_code_guard.sample();
      end
    end
    if (error) return;

    case (addr)
      REG_CTRL: rx_enable = data[CTRL_RX_ENABLE_BIT];
      REG_TX_TIME_LO: tx_time_low = data;
      REG_TX_TIME_HI: tx_time_high = data;
      REG_RNG_CMD: command_ctrl = data[2:0];
      REG_TX_REQ: sample_request(data);
      REG_SOFT_RESET: sample_soft_reset(data, cycle);
      REG_RNG_HI, REG_PREDICT_REQ: begin
        command_predict = (addr == REG_PREDICT_REQ);
        command_held = (waits > 0);
        command_repeat = 0;
        commands_in_flight = commands_outstanding();
        predict_mask_kind = -1;
        if (command_predict) begin
          mask = data[7:0];
          mask_count = 0;
          for (int c = 0; c < ctrl_count; c++) if (mask[c]) mask_count++;
          if (ctrl_count < 8 && (mask >> ctrl_count) != 0) predict_mask_kind = 4;
          else if (mask_count == 0) predict_mask_kind = 0;
          else if (mask_count == ctrl_count && ctrl_count > 1) predict_mask_kind = 3;
          else if (mask_count == 1) predict_mask_kind = 1;
          else predict_mask_kind = 2;
          results_owed.push_back(mask_count);
        end else begin
          command_repeat = (range_in_flight[command_ctrl] > 0);
          range_in_flight[command_ctrl]++;
          results_owed.push_back(1);
        end
        cg_command.sample();
      end
      default: ;
    endcase
  endfunction

  function void sample_request(bit [31:0] data);
    longint launch;
    longint now;
    longint lead;
    launch = {tx_time_high[7:0], tx_time_low};
    now = vprobe.cb.sys_time;
    lead = sdiff40(launch, now);
    if (lead < -(longint'(1) << 24)) lead_kind = 4;
    else if (lead < 0) lead_kind = 0;
    else if (lead < 896) lead_kind = 1;
    else if (lead < 1280) lead_kind = 2;
    else lead_kind = 3;
    request_wrap = (lead > 0) && (launch < now);
    request_symbols = data[TX_REQ_SYMBOLS_LSB+:TX_REQ_SYMBOLS_W];
    cg_tx_request.sample();
  endfunction

  function void sample_soft_reset(bit [31:0] data, longint cycle);
    bit fresh;
    fresh = status_fresh(cycle);
    rx_state = fresh ? receive_state() : -1;
    tx_state = transmit_state();
    if (!fresh && tx_state != 2) tx_state = -1;
    for (int kind = 0; kind < 4; kind++) begin
      if (kind < 3 && !data[kind]) continue;
      if (kind == 3 && data[SRST_TRK_CLEAR_LSB+:SRST_TRK_CLEAR_W] == 0) continue;
      reset_kind = kind;
      cg_soft_reset.sample();
    end
    if (data[SRST_RX_BIT] && packet_open) packet_reset = 1;
    if (data[SRST_FIFO_FLUSH_BIT]) begin
      if (tlm == null) flush_kind = -1;
      else if (tlm.fifo_overflow) flush_kind = 3;
      else if (tlm.fifo_level >= fifo_depth) flush_kind = 2;
      else flush_kind = (tlm.fifo_level == 0) ? 0 : 1;
      flush_pending = 1;
    end
  endfunction

  function void tracker_result(bit [127:0] entry);
    bit [3:0] kind;
    bit [2:0] id;
    kind = entry[ENTRY_TYPE_LSB+:RES_TYPE_W];
    id   = entry[ENTRY_CTRL_LSB+:CTRL_ID_W];
    if (kind == RES_TYPE_RANGE && range_in_flight[id] > 0) range_in_flight[id]--;
    while (results_owed.size() > 0 && results_owed[0] == 0) begin
      void'(results_owed.pop_front());
    end
    if (results_owed.size() > 0) begin
      results_owed[0]--;
      if (results_owed[0] == 0) begin
        void'(results_owed.pop_front());
      end
    end
  endfunction

  function int async_reset_activity();
    if (packet_open) return 4;
    if (vdac.cb.tx_active === 1'b1) return 2;
    if (commands_outstanding() > 0) return 3;
    if (rx_enable) return 1;
    return 0;
  endfunction

  // watches the ports every cycle
  task watch();
    bit in_reset;
    bit in_access;
    int waits;
    longint cycle;
    int activity_before;
    monitor_reset();
    activity_before = 0;
    in_reset = 0;
    in_access = 0;
    waits = 0;
    forever begin
      @(vclk.cb);
      cycle = vclk.cb.cycle;

      // asynchronous reset
      // The reset clears the outputs before the first edge that sees it, so the activity of
      // the cycle before is taken.
      if (vclk.cb.rst_n !== 1'b1) begin
        if (!in_reset) begin
          async_activity = activity_before;
          cg_async_reset.sample();
          note_tracker_reset();
        end
        in_reset  = 1;
        in_access = 0;
        monitor_reset();
        continue;
      end
      in_reset = 0;

      // results entering the FIFO, before the transfers of this edge because a flush acts in
      // the cycle after its write
      push_kind = (vprobe.cb.tsu_rx_result_valid === 1'b1 ? 1 : 0) +
          (vprobe.cb.trk_result_valid === 1'b1 ? 2 : 0);
      if (push_kind != 0) cg_fifo_push.sample();
      if (flush_pending) begin
        flush_push = (push_kind != 0);
        cg_flush.sample();
        flush_pending = 0;
      end
      if (vprobe.cb.trk_result_valid === 1'b1) tracker_result(vprobe.cb.trk_result_entry);

      // APB transfers
      if (vapb.psel === 1'b1 && vapb.penable === 1'b1) begin
        if (vapb.cb.pready === 1'b1) begin
          apb_transfer(vapb.pwrite, vapb.paddr, vapb.pwrite ? vapb.pwdata : vapb.cb.prdata,
                       vapb.cb.pslverr === 1'b1, waits, cycle);
          waits = 0;
        end else begin
          waits++;
        end
      end else begin
        waits = 0;
      end

      // CIR packets
      if (vaxis.cb.tvalid === 1'b1) begin
        if (!packet_open) begin
          packet_open = 1;
          packet_reset = 0;
          stall_cycles = 0;
          header_stalled = 0;
        end
        if (vaxis.tready !== 1'b1) begin
          stall_cycles++;
          if (vaxis.cb.tuser[0] === 1'b1) header_stalled = 1;
        end else if (vaxis.cb.tlast === 1'b1) begin
          packet_end   = (vaxis.cb.tuser[1] !== 1'b1) ? 0 : packet_reset ? 2 : 1;
          packet_stall = stall_cycles;
          cg_readout.sample();
          packet_open = 0;
        end
      end
      activity_before = async_reset_activity();
    end
  endtask

  function void report();
    $display("coverage: results %0.1f %%, launches %0.1f %%", cg_result.get_coverage(),
             cg_launch.get_coverage());
  endfunction
endclass
