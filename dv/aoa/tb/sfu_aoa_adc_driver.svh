// Samples of both antennas from the channel model, one pair each per cycle

class sfu_aoa_adc_driver;
  virtual adc_if vif_a;
  virtual adc_if vif_b;
  virtual clk_rst_if vclk;
  bit enabled;

  // system time = phys + time_offset, mod 2^40
  longint time_offset;
  longint last_cycle;

  function new(virtual adc_if vif_a, virtual adc_if vif_b, virtual clk_rst_if vclk);
    this.vif_a = vif_a;
    this.vif_b = vif_b;
    this.vclk = vclk;
    enabled = 1;
    time_offset = 0;
    last_cycle = -1;
  endfunction

  // A new offset from cycle first on. Cycles already recorded from there get their times
  // again in the model.
  function void set_offset(longint offset, longint first);
    time_offset = offset;
    if (last_cycle >= first)
      sfu_aoa_ref_retime(int'(last_cycle - first + 1), (first * 128 + offset) & TIME_MASK);
  endfunction

  task run();
    int a[4];
    int b[4];
    longint cycle;
    longint phys;
    vif_a.valid = 0;
    vif_b.valid = 0;
    {vif_a.i0, vif_a.q0, vif_a.i1, vif_a.q1} = '0;
    {vif_b.i0, vif_b.q0, vif_b.i1, vif_b.q1} = '0;
    forever begin
      @(vif_a.cb);

      // the values driven now belong to the cycle that starts at this edge
      cycle = vclk.cb.cycle + 1;
      last_cycle = cycle;
      phys = cycle * 128;
      sfu_aoa_ref_drive(phys, (phys + time_offset) & TIME_MASK, enabled, a[0], a[1], a[2], a[3],
                        b[0], b[1], b[2], b[3]);
      vif_a.cb.valid <= enabled;
      vif_b.cb.valid <= enabled;
      vif_a.cb.i0 <= a[0][7:0];
      vif_a.cb.q0 <= a[1][7:0];
      vif_a.cb.i1 <= a[2][7:0];
      vif_a.cb.q1 <= a[3][7:0];
      vif_b.cb.i0 <= b[0][7:0];
      vif_b.cb.q0 <= b[1][7:0];
      vif_b.cb.i1 <= b[2][7:0];
      vif_b.cb.q1 <= b[3][7:0];
    end
  endtask
endclass
