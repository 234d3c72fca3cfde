// Ordered compare of popped results against the model

class sfu_scoreboard;
  sfu_expect expected[$];
  int errors;
  int matched;
  sfu_coverage coverage;

  // accumulator saturation each RX tag's CIR header must carry, -1 when not predicted
  int cir_acc_sat[256];
  int cir_headers_checked;

  function new();
    errors   = 0;
    matched  = 0;
    coverage = new();
    foreach (cir_acc_sat[i]) cir_acc_sat[i] = -1;
    cir_headers_checked = 0;
  endfunction

  function void error(string message);
    errors++;
    $error("%s", message);
  endfunction

  function void add(sfu_expect item);
    expected.push_back(item);
  endfunction

  function void clear();
    expected.delete();
  endfunction

  function void check(sfu_result actual);
    sfu_expect item;
    bit [127:0] want;
    bit [127:0] got;
    coverage.sample_result(actual);
    if (expected.size() == 0) begin
      error($sformatf("unexpected result %s", actual.sprint()));
      return;
    end
    item = expected.pop_front();
    want = item.result.pack() & item.mask;
    got  = actual.pack() & item.mask;
    if (want != got) begin
      error($sformatf("%s: expected %s, got %s", item.what, item.result.sprint(), actual.sprint()));
      return;
    end
    if (item.rx_bound && !check_rx_time(item, actual)) return;
    matched++;
  endfunction

  // T_rx within the bound of t_true + D*N*64*delta, D taken from the result
  function bit check_rx_time(sfu_expect item, sfu_result actual);
    int drift2;
    real centre;
    real error_units;
    longint centre_wrapped;
    drift2 = $signed(actual.value32[31:16]);
    centre = item.rx_true_time + (drift2 / 2.0) * item.rx_fft_n * 64.0 * item.rx_delta;
    centre_wrapped = longint'(centre);
    error_units = real'(sdiff40(actual.stamp, wrap40(centre_wrapped))) -
        (centre - real'(centre_wrapped));
    if (error_units > item.rx_tolerance || error_units < -item.rx_tolerance) begin
      error($sformatf(
            "%s: T_rx 0x%010h is %0.1f units from the expected %0.1f (2D=%0d, bound %0d)",
            item.what,
            actual.stamp,
            error_units,
            centre,
            drift2,
            item.rx_tolerance
            ));
      return 0;
    end
    $display("[%0t] %s: T_rx error %0.1f units (2D=%0d, Kused=%0d, p=%0d)", $time, item.what,
             error_units, drift2, actual.value32[15:0], actual.value24);
    return 1;
  endfunction

  function void expect_cir_acc_sat(bit [7:0] tag, int flag);
    cir_acc_sat[tag] = flag;
  endfunction

  // header beat of a CIR packet; each prediction is used once
  function void check_cir_header(bit [63:0] header);
    int flag;
    flag = cir_acc_sat[header[7:0]];
    if (flag < 0) return;
    cir_acc_sat[header[7:0]] = -1;
    if (header[25] != flag[0]) begin
      error($sformatf(
            "CIR header of RX tag %0d: accumulator saturation %0d, expected %0d",
            header[7:0],
            header[25],
            flag
            ));
      return;
    end
    cir_headers_checked++;
  endfunction

  function void final_check();
    foreach (expected[i])
    error($sformatf("missing result: %s (%s)", expected[i].what, expected[i].result.sprint()));
    expected.delete();
  endfunction
endclass
