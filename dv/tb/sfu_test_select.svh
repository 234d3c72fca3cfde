// Test chosen by +TEST=<name>

function automatic sfu_test_base sfu_test_create(string name, sfu_env env);
  sfu_test_reg_access reg_access;
  sfu_test_tx_launch tx_launch;
  sfu_test_timebase timebase;
  sfu_test_fifo_overflow fifo_overflow;
  sfu_test_exchange_basic exchange_basic;
  sfu_test_exchange_ppm exchange_ppm;
  sfu_test_rx_errors rx_errors;
  sfu_test_ranging_burst ranging_burst;
  sfu_test_cir_readout cir_readout;
  sfu_test_accuracy accuracy;
  sfu_test_soft_resets soft_resets;
  sfu_test_async_reset async_reset;
  sfu_test_code_guard code_guard;
  sfu_test_code_guard_handover code_guard_handover;
  sfu_test_fifo_corners fifo_corners;
  sfu_test_cir_model cir_model;
  sfu_test_acc_saturation acc_saturation;
  sfu_test_random random_traffic;
  sfu_test_tx_long tx_long;
  sfu_test_ranging_limits ranging_limits;
  sfu_test_reset_states reset_states;
  sfu_test_rx_mix rx_mix;
  sfu_test_rx_latency rx_latency;
  sfu_test_predict_latency predict_latency;
  sfu_test_tx_exact tx_exact;
  sfu_test_first_path_weak first_path_weak;
  sfu_test_sweep sweep;
  sfu_test_wrap_exchange wrap_exchange;
  sfu_test_interleaved interleaved;
  case (name)
    "reg_access": begin
      reg_access = new(env);
      return reg_access;
    end
    "tx_launch": begin
      tx_launch = new(env);
      return tx_launch;
    end
    "timebase": begin
      timebase = new(env);
      return timebase;
    end
    "fifo_overflow": begin
      fifo_overflow = new(env);
      return fifo_overflow;
    end
    "exchange_basic": begin
      exchange_basic = new(env);
      return exchange_basic;
    end
    "exchange_ppm": begin
      exchange_ppm = new(env);
      return exchange_ppm;
    end
    "rx_errors": begin
      rx_errors = new(env);
      return rx_errors;
    end
    "ranging_burst": begin
      ranging_burst = new(env);
      return ranging_burst;
    end
    "cir_readout": begin
      cir_readout = new(env);
      return cir_readout;
    end
    "accuracy": begin
      accuracy = new(env);
      return accuracy;
    end
    "rx_latency": begin
      rx_latency = new(env);
      return rx_latency;
    end
    "predict_latency": begin
      predict_latency = new(env);
      return predict_latency;
    end
    "tx_exact": begin
      tx_exact = new(env);
      return tx_exact;
    end
    "first_path_weak": begin
      first_path_weak = new(env);
      return first_path_weak;
    end
    "sweep": begin
      sweep = new(env);
      return sweep;
    end
    "wrap_exchange": begin
      wrap_exchange = new(env);
      return wrap_exchange;
    end
    "interleaved": begin
      interleaved = new(env);
      return interleaved;
    end
    "soft_resets": begin
      soft_resets = new(env);
      return soft_resets;
    end
    "async_reset": begin
      async_reset = new(env);
      return async_reset;
    end
    "code_guard": begin
      code_guard = new(env);
      return code_guard;
    end
    "code_guard_handover": begin
      code_guard_handover = new(env);
      return code_guard_handover;
    end
    "fifo_corners": begin
      fifo_corners = new(env);
      return fifo_corners;
    end
    "cir_model": begin
      cir_model = new(env);
      return cir_model;
    end
    "acc_saturation": begin
      acc_saturation = new(env);
      return acc_saturation;
    end
    "random": begin
      random_traffic = new(env);
      return random_traffic;
    end
    "tx_long": begin
      tx_long = new(env);
      return tx_long;
    end
    "ranging_limits": begin
      ranging_limits = new(env);
      return ranging_limits;
    end
    "reset_states": begin
      reset_states = new(env);
      return reset_states;
    end
    "rx_mix": begin
      rx_mix = new(env);
      return rx_mix;
    end
    default: return null;
  endcase
endfunction
