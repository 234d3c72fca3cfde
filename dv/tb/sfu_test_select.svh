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
    default: return null;
  endcase
endfunction
