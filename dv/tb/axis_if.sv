// AXI4-Stream CIR readout
interface axis_if (
    input logic clk,
    input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tlast;
  logic [1:0] tuser;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input tvalid;
    input tdata;
    input tlast;
    input tuser;
    output tready;
  endclocking

  // valid held until ready
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty
  a_valid_held :
  assert property (p_valid_held)
  else $error("AXIS: tvalid dropped before tready");

  // payload stable until ready
  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    );
  endproperty
  a_payload_stable :
  assert property (p_payload_stable)
  else $error("AXIS: tdata, tlast or tuser changed before tready");

  // A flop that starts low from a random initial state sees no reset edge and is only
  // reset at the first clock edge, so the check starts at the second edge of a reset.
  property p_valid_low_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !tvalid;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset)
  else $error("AXIS: tvalid high while rst_n is low");

  property p_known_valid;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        tvalid
    );
  endproperty
  a_known_valid :
  assert property (p_known_valid)
  else $error("AXIS: unknown tvalid");
endinterface
