// APB4 requester of the angle-of-arrival host testbench

class aoa_host_apb_driver;
  virtual aoa_host_apb_if bus;

  int unsigned last_setup_cycle;
  int unsigned last_done_cycle;
  int unsigned last_wait_cycles;
  bit last_error;
  logic [31:0] last_data;

  function new(virtual aoa_host_apb_if bus);
    this.bus = bus;
  endfunction

  task idle();
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = 12'h0;
    bus.pwdata = 32'h0;
    bus.pstrb = 4'h0;
    bus.pprot = 3'h0;
  endtask

  // One transfer. We enter just after a falling edge and drive the setup
  // phase, then the access phase, sample the response once pready is high,
  // and leave on the falling edge after completion with the bus idle.
  task transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                input logic [3:0] strobe);
    int unsigned waits;
    last_setup_cycle = bus.cycle;
    bus.psel = 1'b1;
    bus.penable = 1'b0;
    bus.pwrite = write;
    bus.paddr = addr;
    bus.pwdata = write ? data : $urandom;
    bus.pstrb = write ? strobe : 4'h0;
    bus.pprot = $urandom;
    @(negedge bus.clk);
    bus.penable = 1'b1;
    waits = 0;
    #1;
    while (bus.pready !== 1'b1) begin
      waits++;
      @(negedge bus.clk);
      #1;
    end
    last_done_cycle = bus.cycle;
    last_wait_cycles = waits;
    last_error = bus.pslverr;
    last_data = bus.prdata;
    @(negedge bus.clk);
    idle();
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strobe = 4'hF);
    transfer(1'b1, addr, data, strobe);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data);
    transfer(1'b0, addr, 32'h0, 4'h0);
    data = last_data;
  endtask
endclass
