// Randomized transactions of the outside world

typedef enum {
  PATH_LOS,
  PATH_ECHO,
  PATH_WEAK_FIRST
} sfu_path_profile_e;

typedef enum {
  REPLY_CLEAN,
  REPLY_MISSING,
  REPLY_SHORT_PREAMBLE,
  REPLY_RX_DISABLED,
  REPLY_TX_SUSPENDS
} sfu_reply_fault_e;

// One ranging exchange with a controller: poll, reply and final
class sfu_exchange_item;
  int ctrl_count;
  int fft_n;

  rand int ctrl;
  rand int distance_cm;
  rand int speed_code;
  rand int snr_db;
  rand int clock_code;
  rand sfu_path_profile_e profile;
  rand int echo_delay_tenths_ns;
  rand int weaker_db;
  rand int acc_symbols;
  rand int reply_symbols;
  rand int poll_symbols;
  rand bit marker_ends;
  rand int reply_delay_symbols;
  rand int poll_lead;
  rand int final_lead;
  rand bit [7:0] poll_tag;
  rand bit [7:0] final_tag;
  rand bit range_now;
  rand sfu_reply_fault_e fault;
  rand bit commands_in_reply;
  rand int fault_delay;
  rand bit loud;

  // filled in post_randomize
  real ppm;
  real distance_m;
  real velocity_mps;
  real los_phase;
  real echo_phase;
  longint remote_offset;

  function new(int ctrl_count, int fft_n);
    this.ctrl_count = ctrl_count;
    this.fft_n = fft_n;
  endfunction

  constraint c_ctrl {ctrl inside {[0 : ctrl_count - 1]};}

  // Signed quantities are drawn with an offset, because the second simulator's solver
  // mishandles negative ranges.
  constraint c_geometry {
    distance_cm inside {[30 : 3000]};
    speed_code dist {500 := 3, [0 : 499] :/ 1, [501 : 1000] :/ 1};
  }

  // clock offset in 0.1 ppm steps from -20 ppm
  constraint c_clock {
    clock_code inside {[0 : 400]};
    clock_code dist {0 := 1, 400 := 1, 200 := 1, [1 : 199] :/ 2, [201 : 399] :/ 2};
  }

  constraint c_profile {
    profile dist {PATH_LOS := 5, PATH_ECHO := 2, PATH_WEAK_FIRST := 2};
    echo_delay_tenths_ns inside {[20 : 50]};
    weaker_db inside {[3 : 6]};
  }

  // a first path below its echo needs a cleaner channel
  constraint c_snr {
    snr_db inside {[10 : 30]};
    profile != PATH_LOS -> snr_db >= 15;
  }

  // Kacc and the reply preamble, with a share of accumulations ended by the marker
  constraint c_preamble {
    acc_symbols inside {[16 : ((fft_n >= 1024) ? 64 : (fft_n >= 512) ? 96 : 128)]};
    profile != PATH_LOS -> acc_symbols >= 32;
    marker_ends dist {0 := 4, 1 := 1};
    !marker_ends -> reply_symbols inside {[acc_symbols + 20 : acc_symbols + 40]};
    marker_ends -> reply_symbols inside {[acc_symbols - 4 : acc_symbols + 12]};
    reply_symbols >= 24;
    poll_symbols inside {[8 : 32]};
  }

  constraint c_timing {
    reply_delay_symbols inside {[6 : 30]};
    poll_lead inside {[150 : 1500]};
    final_lead inside {[150 : 1500]};
  }

  constraint c_range {range_now dist {1 := 3, 0 := 1};}

  constraint c_fault {
    fault dist {
      REPLY_CLEAN := 12,
      REPLY_MISSING := 1,
      REPLY_SHORT_PREAMBLE := 1,
      REPLY_RX_DISABLED := 1,
      REPLY_TX_SUSPENDS := 1
    };
    commands_in_reply dist {0 := 3, 1 := 1};
    fault_delay inside {[0 : 4000]};
    loud dist {0 := 7, 1 := 1};
  }

  function void post_randomize();
    ppm = (clock_code - 200) / 10.0;
    distance_m = distance_cm / 100.0;
    velocity_mps = (speed_code - 500) / 100.0;
    los_phase = $urandom_range(0, 628) / 100.0;
    echo_phase = $urandom_range(0, 628) / 100.0;
    remote_offset = {$urandom(), $urandom()} & ((64'd1 << 40) - 1);

    // A loud reply is a still, clean single path at 0 ppm, so its symbols add coherently.
    if (loud) begin
      ppm = 0.0;
      velocity_mps = 0.0;
      profile = PATH_LOS;
      fault = REPLY_CLEAN;
      if (snr_db < 25) snr_db = 25;
    end
  endfunction

  function string sprint();
    return $sformatf(
        "exchange ctrl %0d %0.2f m %0.2f m/s %0d dB %0.1f ppm %s Kacc %0d reply %0d poll %0d tags %0d/%0d %s%s",
        ctrl,
        distance_m,
        velocity_mps,
        snr_db,
        ppm,
        profile.name(),
        acc_symbols,
        reply_symbols,
        poll_symbols,
        poll_tag,
        final_tag,
        fault.name(),
        loud ? " loud" : ""
    );
  endfunction
endclass

typedef enum {
  COMMAND_RANGE_VALID,
  COMMAND_STALE_POLL,
  COMMAND_STALE_REPLY,
  COMMAND_STALE_FINAL,
  COMMAND_BAD_INTERVAL,
  COMMAND_PREDICT
} sfu_command_kind_e;

// Host ranging or prediction command, alone or in a burst
class sfu_command_item;
  int ctrl_count;
  int exchanges;

  rand sfu_command_kind_e kind;
  rand int ctrl;
  rand bit [7:0] mask;
  rand int pick;
  rand int rx3_code;
  rand bit move_tp;
  rand int tp_code;
  rand bit far_tp;
  rand bit [38:0] far_offset;
  rand bit far_back;
  rand int stale_step;

  // filled in post_randomize; a far Tp lies up to 2^39 units either side
  int rx3_shift;
  longint tp_ahead_units;

  function new(int ctrl_count, int exchanges);
    this.ctrl_count = ctrl_count;
    this.exchanges  = exchanges;
  endfunction

  constraint c_kind {
    kind dist {
      COMMAND_RANGE_VALID := 6,
      COMMAND_STALE_POLL := 1,
      COMMAND_STALE_REPLY := 1,
      COMMAND_STALE_FINAL := 1,
      COMMAND_BAD_INTERVAL := 1,
      COMMAND_PREDICT := 4
    };
  }

  constraint c_target {
    ctrl inside {[0 : ctrl_count - 1]};
    mask != 0;
    pick inside {[0 : exchanges - 1]};
    stale_step inside {[1 : 15]};
  }

  // small shifts keep the intervals valid, the interval case moves rx3' before tx2'
  constraint c_shift {
    kind != COMMAND_BAD_INTERVAL -> rx3_code inside {[0 : 4000]};
    kind == COMMAND_BAD_INTERVAL -> rx3_code inside {[1 : 200000]};
  }

  constraint c_tp {
    move_tp dist {0 := 2, 1 := 1};
    tp_code inside {[0 : 220000]};
    far_tp dist {0 := 5, 1 := 1};
  }

  function void post_randomize();
    rx3_shift = (kind == COMMAND_BAD_INTERVAL) ? -rx3_code : rx3_code - 2000;
    tp_ahead_units = longint'(tp_code - 20000) * 128;
    if (far_tp) tp_ahead_units = far_back ? -longint'(far_offset) : longint'(far_offset);
  endfunction
endclass

// Commands issued back to back; the items are made once the length is known
class sfu_command_burst;
  int ctrl_count;
  int exchanges;
  int fifo_depth;

  rand bit single;
  rand int length;
  sfu_command_item commands[];

  function new(int ctrl_count, int exchanges, int fifo_depth);
    this.ctrl_count = ctrl_count;
    this.exchanges  = exchanges;
    this.fifo_depth = fifo_depth;
  endfunction

  // Weights sit on their own bit, because the second simulator's solver does not retry a
  // dist bucket that another constraint rules out.
  constraint c_length {
    single dist {1 := 1, 0 := 1};
    length inside {[1 : 8]};
    length <= fifo_depth;
    single -> length == 1;
  }

  function void post_randomize();
    commands = new[length];
    foreach (commands[i]) begin
      commands[i] = new(ctrl_count, exchanges);
      if (!commands[i].randomize()) $error("command %0d of a burst failed to randomize", i);
    end
  endfunction
endclass

typedef enum {
  TX_ON_TIME,
  TX_LATE,
  TX_WHILE_BUSY,
  TX_ABORTED
} sfu_tx_kind_e;

// Host TX request
class sfu_tx_item;
  rand sfu_tx_kind_e kind;
  rand int lead_code;
  rand int late_cycles;
  rand bit lane;
  rand bit [5:0] fine;
  rand int symbols;
  rand bit [7:0] tag;
  rand bit [7:0] second_tag;
  rand bit abort_in_flight;
  rand int abort_delay;
  rand bit far_ahead;
  rand bit code_write;
  int lead_cycles;

  constraint c_kind {kind dist {TX_ON_TIME := 4, TX_LATE := 2, TX_WHILE_BUSY := 2, TX_ABORTED := 2};}

  // late requests lie in the past, or more than 2^39 units ahead
  constraint c_lead {
    lead_code inside {[40 : 3000]};
    late_cycles inside {[1 : 50000]};
    far_ahead dist {0 := 4, 1 := 1};
  }

  function void post_randomize();
    lead_cycles = (kind == TX_LATE) ? -late_cycles : lead_code;
  endfunction

  constraint c_frame {
    symbols inside {[1 : 48]};
    abort_delay inside {[0 : 2000]};
    code_write dist {0 := 2, 1 := 1};
  }
endclass

typedef enum {
  ACCESS_WRITE_READ,
  ACCESS_READ_ONLY,
  ACCESS_UNMAPPED,
  ACCESS_CODE_REFUSED,
  ACCESS_CONFIG_READ,
  ACCESS_TIME_LOAD,
  ACCESS_CODE_RELOAD,
  ACCESS_TRACKER_GAINS
} sfu_reg_kind_e;

// Register access from the host
class sfu_reg_item;
  rand sfu_reg_kind_e kind;
  rand int index;
  rand bit [31:0] data;
  rand bit [3:0] strobes;
  rand int code_word;
  rand bit near_wrap;
  rand int wrap_cycles;
  int code_words;

  function new(int code_words);
    this.code_words = code_words;
  endfunction

  constraint c_kind {
    kind dist {
      ACCESS_WRITE_READ := 4,
      ACCESS_READ_ONLY := 1,
      ACCESS_UNMAPPED := 1,
      ACCESS_CODE_REFUSED := 2,
      ACCESS_CONFIG_READ := 1,
      ACCESS_TIME_LOAD := 1,
      ACCESS_CODE_RELOAD := 1,
      ACCESS_TRACKER_GAINS := 1
    };
  }

  // a load close before the wrap of 2^40 lets the next exchanges straddle it
  constraint c_time {
    near_wrap dist {1 := 3, 0 := 1};
    wrap_cycles inside {[1000 : 60000]};
  }

  constraint c_fields {
    index inside {[0 : 15]};
    strobes dist {4'hF := 3, [4'h0 : 4'hE] :/ 2};
    code_word inside {[0 : code_words - 1]};
  }
endclass

typedef enum {
  RESET_RX_PATH,
  RESET_TX_ABORT,
  RESET_FIFO_FLUSH,
  RESET_TRACKER,
  RESET_PIN
} sfu_reset_kind_e;

typedef enum {
  DURING_IDLE,
  DURING_ACCUMULATION,
  DURING_ENGINE,
  DURING_TX,
  DURING_BURST
} sfu_reset_point_e;

// A soft reset or rst_n at some point of the traffic
class sfu_reset_item;
  int ctrl_count;

  rand sfu_reset_kind_e kind;
  rand sfu_reset_point_e point;
  rand int delay_cycles;
  rand bit [7:0] clear_mask;
  rand int pin_cycles;

  function new(int ctrl_count);
    this.ctrl_count = ctrl_count;
  endfunction

  constraint c_kind {
    kind dist {
      RESET_RX_PATH := 3,
      RESET_TX_ABORT := 1,
      RESET_FIFO_FLUSH := 2,
      RESET_TRACKER := 2,
      RESET_PIN := 2
    };
  }

  // where each reset can land
  constraint c_point {
    kind == RESET_RX_PATH -> point inside {DURING_IDLE, DURING_ACCUMULATION, DURING_ENGINE};
    kind == RESET_TX_ABORT -> point inside {DURING_IDLE, DURING_TX};
    kind == RESET_FIFO_FLUSH -> point inside {DURING_IDLE, DURING_BURST};
    kind == RESET_TRACKER -> point inside {DURING_IDLE, DURING_BURST};
    kind == RESET_PIN -> point inside {DURING_ACCUMULATION, DURING_TX, DURING_BURST};
  }

  constraint c_timing {
    delay_cycles inside {[0 : 4000]};
    pin_cycles inside {[1 : 20]};
    clear_mask != 0;
  }
endclass

// Receiver, detector and front-end settings the host chooses
class sfu_settings_item;
  int fft_n;

  rand int gain;
  rand int detect_symbols;
  rand int estimate_symbols;
  rand int guard;
  rand int noise_factor;
  rand int peak_fraction;
  rand int search_back;
  rand int turnaround;

  function new(int fft_n);
    this.fft_n = fft_n;
  endfunction

  // Detection and the carrier estimate stay within the 20 spare preamble symbols that the
  // exchanges leave, and the peak fraction stays above the code's sidelobes.
  constraint c_receiver {
    gain inside {[8'h30 : 8'h60]};
    detect_symbols inside {[2 : 4]};
    estimate_symbols inside {[6 : 10]};
    guard inside {[fft_n / 16 : fft_n / 4]};
  }

  constraint c_detector {
    noise_factor inside {[8'h30 : 8'h80]};
    peak_fraction inside {[8'h20 : 8'h50]};
    search_back inside {[fft_n / 16 : fft_n / 4]};
  }

  constraint c_transmit {turnaround inside {[16 : 200]};}
endclass

typedef enum {
  ITEM_EXCHANGE,
  ITEM_COMMAND,
  ITEM_TX,
  ITEM_REGISTER,
  ITEM_RESET
} sfu_item_kind_e;

// Next piece of traffic
class sfu_traffic_slot;
  rand sfu_item_kind_e kind;

  constraint c_kind {
    kind dist {
      ITEM_EXCHANGE := 4,
      ITEM_COMMAND := 3,
      ITEM_TX := 2,
      ITEM_REGISTER := 2,
      ITEM_RESET := 1
    };
  }
endclass
