// Class-based environment of the angle-of-arrival testbench
package sfu_aoa_tb_pkg;
  import sfu_models_pkg::*;
  import sfu_aoa_ref_pkg::*;

  localparam longint TIME_MOD = 64'd1 << 40;

  // 40-bit difference read as signed
  function automatic longint sdiff40(longint a, longint b);
    longint d;
    d = (a - b) & (TIME_MOD - 1);
    if (d >= (TIME_MOD >> 1)) d = d - TIME_MOD;
    return d;
  endfunction

  function automatic longint wrap40(longint a);
    return a & (TIME_MOD - 1);
  endfunction

  // in place of $abs, which Verilator does not know
  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // the baseband's map, for the system test
  `include "sfu_defs.vh"
  `include "sfu_regs.vh"

  `include "sfu_aoa_regs.svh"
  `include "sfu_apb_driver.svh"
  `include "sfu_aoa_entry.svh"
  `include "sfu_aoa_expect.svh"
  `include "sfu_aoa_transactions.svh"
  `include "sfu_aoa_coverage.svh"
  `include "sfu_aoa_drift.svh"
  `include "sfu_aoa_scoreboard.svh"
  `include "sfu_aoa_reader.svh"
  `include "sfu_aoa_adc_driver.svh"
  `include "sfu_aoa_env.svh"
  `include "sfu_aoa_test_base.svh"
  `include "sfu_aoa_tests_angle.svh"
  `include "sfu_aoa_tests_cal.svh"
  `include "sfu_aoa_tests_status.svh"
  `include "sfu_aoa_tests_host.svh"
  `include "sfu_aoa_tests_regs.svh"
  `include "sfu_aoa_tests_random.svh"
  `include "sfu_aoa_tests_system.svh"
  `include "sfu_aoa_test_select.svh"
endpackage
