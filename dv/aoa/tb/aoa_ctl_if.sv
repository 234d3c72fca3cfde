// Receiver suspension and interrupt of the angle-of-arrival block
interface aoa_ctl_if (
    input logic clk,
    input logic rst_n
);
  logic rx_suspend;
  logic irq;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rx_suspend;
    input irq;
  endclocking

  property p_irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(irq);
  endproperty
  a_irq_known :
  assert property (p_irq_known)
  else $error("irq unknown out of reset");
endinterface
