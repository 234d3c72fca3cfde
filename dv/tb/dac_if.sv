// DAC-side pulse shaper port
interface dac_if (
    input logic clk,
    input logic rst_n
);
  logic pulse_valid;
  logic pulse_lane;
  logic pulse_neg;
  logic [5:0] fine_delay;
  logic tx_active;
  logic payload_start;

  clocking cb @(posedge clk);
    default input #1step;
    input pulse_valid;
    input pulse_lane;
    input pulse_neg;
    input fine_delay;
    input tx_active;
    input payload_start;
  endclocking

  // pulses only inside a frame
  property p_pulse_in_frame;
    @(posedge clk) disable iff (!rst_n) pulse_valid |-> tx_active;
  endproperty
  a_pulse_in_frame :
  assert property (p_pulse_in_frame)
  else $error("DAC: pulse outside a frame");

  // one chip every two cycles
  property p_pulse_spacing;
    @(posedge clk) disable iff (!rst_n) pulse_valid |=> !pulse_valid;
  endproperty
  a_pulse_spacing :
  assert property (p_pulse_spacing)
  else $error("DAC: pulses in two consecutive cycles");

  // idle outside a frame
  property p_idle_outside_frame;
    @(posedge clk) disable iff (!rst_n)
    !tx_active |-> !pulse_valid && !pulse_lane && !pulse_neg && (fine_delay == 6'd0);
  endproperty
  a_idle_outside_frame :
  assert property (p_idle_outside_frame)
  else $error("DAC: outputs not idle outside a frame");

  // lane and fine delay held for the frame
  property p_frame_constant;
    @(posedge clk) disable iff (!rst_n) tx_active && $past(
        tx_active
    ) |-> $stable(
        pulse_lane
    ) && $stable(
        fine_delay
    );
  endproperty
  a_frame_constant :
  assert property (p_frame_constant)
  else $error("DAC: lane or fine delay changed within a frame");

  // payload start right after the frame
  property p_payload_start_place;
    @(posedge clk) disable iff (!rst_n) payload_start |-> !tx_active && $past(
        tx_active
    );
  endproperty
  a_payload_start_place :
  assert property (p_payload_start_place)
  else $error("DAC: payload start not in the cycle after the frame");

  // A flop that starts low from a random initial state sees no reset edge and is only
  // reset at the first clock edge, so the check starts at the second edge of a reset.
  property p_idle_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !pulse_valid && !tx_active && !payload_start;
  endproperty
  a_idle_in_reset :
  assert property (p_idle_in_reset)
  else $error("DAC: output active while rst_n is low");
endinterface
