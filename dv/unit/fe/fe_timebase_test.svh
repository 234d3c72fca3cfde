// Timebase stimulus of the front-end unit benches

// Loads the timebase and then drives a random value on the idle load bus,
// so only the cycle of the load can set sys_time.
task automatic time_load(bit [39:0] value);
  @(negedge clk);
  host_tb_load <= 1'b1;
  host_tb_load_value <= value[39:7];
  @(negedge clk);
  host_tb_load <= 1'b0;
  host_tb_load_value <= {$urandom, $urandom};
endtask

// loads with the low bits set, a carry across the counter halves and a wrap
task automatic test_timebase();
  $display("test: timebase");
  time_load(40'hFF_FFFF_FFFF);
  cycles(3);
  time_load(40'h00_007F_FF7F);
  cycles(5);
  time_load({7'h5A, 33'h1_2345_6789});
  time_load(40'h12_3456_7801);
  cycles(2);
  time_load(40'hFF_FFFF_FE3F);
  cycles(10);
  repeat (10) begin
    time_load({$urandom, $urandom});
    cycles(random_range(0, 12));
  end
endtask
