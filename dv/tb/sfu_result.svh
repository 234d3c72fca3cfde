// One result entry and what a test expects of it

class sfu_result;
  bit [ 3:0] kind;
  bit [ 3:0] status;
  bit [ 7:0] tag;
  bit [ 2:0] ctrl;
  bit        acc_sat;
  bit [39:0] stamp;
  bit [23:0] value24;
  bit [31:0] value32;

  function void unpack(bit [127:0] entry);
    kind = entry[ENTRY_TYPE_LSB+:RES_TYPE_W];
    status = entry[ENTRY_STATUS_LSB+:RES_STATUS_W];
    tag = entry[ENTRY_TAG_LSB+:TAG_W];
    ctrl = entry[ENTRY_CTRL_LSB+:CTRL_ID_W];
    acc_sat = entry[ENTRY_ACC_SAT_BIT];
    stamp = entry[ENTRY_TIME_LSB+:TIME_W];
    value24 = entry[ENTRY_VALUE24_LSB+:24];
    value32 = entry[ENTRY_VALUE32_LSB+:32];
  endfunction

  function bit [127:0] pack();
    bit [127:0] entry;
    entry = '0;
    entry[ENTRY_TYPE_LSB+:RES_TYPE_W] = kind;
    entry[ENTRY_STATUS_LSB+:RES_STATUS_W] = status;
    entry[ENTRY_TAG_LSB+:TAG_W] = tag;
    entry[ENTRY_CTRL_LSB+:CTRL_ID_W] = ctrl;
    entry[ENTRY_ACC_SAT_BIT] = acc_sat;
    entry[ENTRY_TIME_LSB+:TIME_W] = stamp;
    entry[ENTRY_VALUE24_LSB+:24] = value24;
    entry[ENTRY_VALUE32_LSB+:32] = value32;
    return entry;
  endfunction

  function string kind_name();
    case (kind)
      RES_TYPE_RX: return "RX";
      RES_TYPE_TX: return "TX";
      RES_TYPE_RANGE: return "RANGE";
      RES_TYPE_PREDICT: return "PREDICT";
      default: return $sformatf("type%0d", kind);
    endcase
  endfunction

  function string sprint();
    return $sformatf(
        "%s status=%0d tag=%0d ctrl=%0d sat=%0d time=0x%010h v24=0x%06h v32=0x%08h",
        kind_name(),
        status,
        tag,
        ctrl,
        acc_sat,
        stamp,
        value24,
        value32
    );
  endfunction
endclass

// The RX result is checked against the truth within a bound, the rest exactly
class sfu_expect;
  sfu_result result;
  bit [127:0] mask;
  string what;

  // RX bound check
  bit rx_bound;
  real rx_true_time;
  real rx_delta;
  int rx_fft_n;
  longint rx_tolerance;

  function new(sfu_result result, string what);
    this.result = result;
    this.what = what;
    mask = '1;
    rx_bound = 0;
  endfunction

  // leave a field out of the exact compare
  function void ignore(int lsb, int width);
    for (int i = 0; i < width; i++) mask[lsb+i] = 1'b0;
  endfunction
endclass
