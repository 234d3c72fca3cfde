// ADC samples from the channel model, one pair per cycle

class sfu_adc_driver;
  virtual adc_if vif;
  virtual clk_rst_if vclk;
  bit enabled;

  function new(virtual adc_if vif, virtual clk_rst_if vclk);
    this.vif  = vif;
    this.vclk = vclk;
    enabled   = 1;
  endfunction

  task run();
    int i0;
    int q0;
    int i1;
    int q1;
    longint cycle;
    vif.valid = 0;
    vif.i0 = 0;
    vif.q0 = 0;
    vif.i1 = 0;
    vif.q1 = 0;
    forever begin
      @(vif.cb);

      // the values driven now belong to the cycle that starts at this edge
      cycle = vclk.cb.cycle + 1;
      if (enabled) begin
        sfu_model_adc_pair(cycle * 128, i0, q0, i1, q1);
        vif.cb.valid <= 1'b1;
        vif.cb.i0 <= i0[7:0];
        vif.cb.q0 <= q0[7:0];
        vif.cb.i1 <= i1[7:0];
        vif.cb.q1 <= q1[7:0];
      end else begin
        vif.cb.valid <= 1'b0;
      end
    end
  endtask
endclass
