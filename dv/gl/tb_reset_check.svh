// Reset sequence and unknown-output check of the gate-level reset benches

localparam int HOLD_CYCLES = 16;
localparam int WATCH_CYCLES = 2000;

task automatic check(string phase, int cycle);
  if ($isunknown(controls)) begin
    errors++;
    if (errors <= 10)
      $error("%s cycle %0d: unknown control output in %b", phase, cycle, controls);
  end
endtask

// a few clocks in the unknown state, then an asynchronous reset between edges
task automatic reset_and_watch();
  repeat (4) @(posedge clk);
  #0.3 rst_n = 1'b0;
  repeat (HOLD_CYCLES) @(posedge clk);
  #0.1 check("reset", HOLD_CYCLES);
  #0.2 rst_n = 1'b1;

  for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
    @(posedge clk);
    #0.5 check("after reset", cycle);
  end
endtask

task automatic finish_test(string name);
  if (errors == 0) $display("TEST %s PASS", name);
  else $fatal(1, "TEST %s FAIL (%0d errors)", name, errors);
  $finish;
endtask
