// APB4 bus between the testbench host and the block
interface apb_if (
    input logic clk,
    input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
    input prdata;
    input pready;
    input pslverr;
  endclocking

  // setup is followed by access
  property p_setup_to_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty
  a_setup_to_access :
  assert property (p_setup_to_access)
  else $error("APB: setup phase not followed by access phase");

  // request stable while waiting
  property p_stable_in_wait;
    @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ) && $stable(
        pprot
    );
  endproperty
  a_stable_in_wait :
  assert property (p_stable_in_wait)
  else $error("APB: request changed during a wait state");

  // access ends after ready
  property p_access_ends;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable;
  endproperty
  a_access_ends :
  assert property (p_access_ends)
  else $error("APB: penable held after a completed access");

  // no transfer in reset
  // A flop that starts low from a random initial state sees no reset edge and is only
  // reset at the first clock edge, so the check starts at the second edge of a reset.
  property p_ready_low_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !pready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset)
  else $error("APB: pready high while rst_n is low");

  // known response
  property p_known_response;
    @(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
        prdata
    ) && !$isunknown(
        pslverr
    );
  endproperty
  a_known_response :
  assert property (p_known_response)
  else $error("APB: unknown prdata or pslverr in a completed access");

  property p_known_ready;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
        pready
    );
  endproperty
  a_known_ready :
  assert property (p_known_ready)
  else $error("APB: unknown pready in an access phase");
endinterface
