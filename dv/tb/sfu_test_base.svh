// Base of the top-level tests

class sfu_test_base;
  string  name;
  sfu_env env;

  function new(string name, sfu_env env);
    this.name = name;
    this.env  = env;
  endfunction

  virtual task body();
  endtask

  task run();
    int errors;
    env.start();
    power_on();
    body();
    env.final_checks();
    errors = env.scoreboard.errors;
    $display("%0d results matched the model", env.scoreboard.matched);
    env.scoreboard.coverage.report();
    if (errors == 0) begin
      $display("TEST %s PASS", name);
      $finish;
    end else begin
      $display("TEST %s FAIL (%0d errors)", name, errors);
      $fatal(1, "test %s failed", name);
    end
  endtask

  task power_on();
    env.apply_reset(8);
    env.learn_offset();
  endtask

  function void error(string message);
    env.scoreboard.error(message);
  endfunction

  // compare a read with an expected value under a mask
  task check_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    bit err;
    env.apb.read(addr, data, err);
    if (err) error($sformatf("%s: read of 0x%03h gave PSLVERR", what, addr));
    else if ((data & mask) != (expected & mask))
      error($sformatf(
            "%s: 0x%03h read 0x%08h, expected 0x%08h under mask 0x%08h",
            what,
            addr,
            data,
            expected,
            mask
            ));
  endtask

  // pop results and check them against the expectations
  task collect(int count, longint max_cycles, output sfu_result results[$]);
    env.fifo.collect(count, max_cycles, results);
  endtask

  // a launch time lead cycles from now, lane and fine delay chosen
  function longint launch_time(int lead, bit lane, bit [5:0] fine);
    longint base;
    base = env.sys_now() + longint'(lead) * 128;
    return wrap40({base[39:7], lane, fine});
  endfunction

  // TX with a launch check; returns T_tx
  task transmit(longint launch, int symbols, bit [7:0] tag, string what);
    longint req_cycle;
    sfu_launch seen;
    sfu_result results[$];
    env.tlm.expect_tx(launch, symbols, tag, ST_OK, what);
    env.tx_request(launch, symbols, tag, req_cycle);
    env.wait_launch(longint'(sdiff40(launch, env.sys_now()
                    ) / 128) + 2000 + (symbols + 1) * env.fft_n, seen);
    env.check_launch(seen, launch, symbols, what);
    collect(1, 400, results);
  endtask
endclass
