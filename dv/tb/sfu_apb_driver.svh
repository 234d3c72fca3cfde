// APB4 requester of the testbench host

class sfu_apb_driver;
  virtual apb_if vif;
  virtual clk_rst_if vclk;
  bit busy;
  time last_edge;
  longint last_access_cycle;

  function new(virtual apb_if vif, virtual clk_rst_if vclk);
    this.vif = vif;
    this.vclk = vclk;
    busy = 0;
    last_edge = 0;
    last_access_cycle = 0;
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endfunction

  // One transfer; back-to-back calls give back-to-back transfers.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit err, input int max_wait = 100000);
    int waited;
    while (busy) @(vif.cb);
    busy = 1;
    if ($time != last_edge || last_edge == 0) @(vif.cb);

    // setup phase
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= write ? wdata : 32'h0;
    vif.cb.pstrb <= write ? strb : 4'h0;
    vif.cb.pprot <= 3'($urandom_range(0, 7));
    @(vif.cb);

    // access phase
    vif.cb.penable <= 1'b1;
    waited = 0;
    @(vif.cb);
    while (vif.cb.pready !== 1'b1) begin
      waited++;
      if (waited > max_wait)
        $fatal(1, "APB: no pready within %0d cycles at 0x%03h", max_wait, addr);
      @(vif.cb);
    end
    rdata = vif.cb.prdata;
    err = vif.cb.pslverr;
    last_access_cycle = vclk.cb.cycle;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    last_edge = $time;
    busy = 0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    access (1'b1, addr, data, strb, unused, err);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, 4'h0, data, err);
  endtask
endclass
