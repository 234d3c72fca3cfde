// Class-based environment of the top-level testbench
package sfu_tb_pkg;
  import sfu_models_pkg::*;

  `include "sfu_defs.vh"
  `include "sfu_regs.vh"

  localparam longint TIME_MOD = 64'd1 << 40;
  localparam longint TIME_MASK = TIME_MOD - 1;

  // 40-bit difference read as signed
  function automatic longint sdiff40(longint a, longint b);
    longint d;
    d = (a - b) & TIME_MASK;
    if (d >= (TIME_MOD >> 1)) d = d - TIME_MOD;
    return d;
  endfunction

  function automatic longint wrap40(longint a);
    return a & TIME_MASK;
  endfunction

  `include "sfu_result.svh"
  `include "sfu_coverage.svh"
  `include "sfu_scoreboard.svh"
  `include "sfu_tlm.svh"
  `include "sfu_apb_driver.svh"
  `include "sfu_adc_driver.svh"
  `include "sfu_dac_monitor.svh"
  `include "sfu_axis_sink.svh"
  `include "sfu_fifo_reader.svh"
  `include "sfu_env.svh"
  `include "sfu_test_base.svh"
  `include "sfu_tests_basic.svh"
  `include "sfu_tests_exchange.svh"
  `include "sfu_tests_rx.svh"
  `include "sfu_tests_reset.svh"
  `include "sfu_tests_targets.svh"
  `include "sfu_tests_cir.svh"
  `include "sfu_tests_saturation.svh"
  `include "sfu_transactions.svh"
  `include "sfu_tests_random.svh"
  `include "sfu_tests_limits.svh"
  `include "sfu_test_select.svh"
endpackage
