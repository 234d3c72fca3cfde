// Functional cover points of the top-level tests

class sfu_coverage;
  bit [7:0] outcome;
  bit lane;
  bit [5:0] fine;
  int symbols;
  bit [2:0] ctrl;

  // every result type with each status it can carry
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

  // launch lane and fine delay
  covergroup cg_launch;
    cp_lane: coverpoint lane;
    cp_fine: coverpoint fine {bins code[] = {[0 : 63]};}
    cp_symbols: coverpoint symbols {
      bins short = {[1 : 15]}; bins poll = {[16 : 63]}; bins long = {[64 : 1024]};
    }
    x_lane_fine: cross cp_lane, cp_fine;
  endgroup

  function new();
    cg_result = new();
    cg_launch = new();
  endfunction

  function void sample_result(sfu_result result);
    outcome = {result.kind, result.status};
    ctrl = result.ctrl;
    cg_result.sample();
  endfunction

  function void sample_launch(bit launch_lane, bit [5:0] launch_fine, int launch_symbols);
    lane = launch_lane;
    fine = launch_fine;
    symbols = launch_symbols;
    cg_launch.sample();
  endfunction

  function void report();
    $display("coverage: results %0.1f %%, launches %0.1f %%", cg_result.get_coverage(),
             cg_launch.get_coverage());
  endfunction
endclass
