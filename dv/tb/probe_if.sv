// Top-level nets watched for latency and timebase checks
interface probe_if (
    input logic clk
);
  logic [39:0] sys_time;
  logic trk_result_valid;
  logic tsu_rx_result_valid;
  logic [127:0] trk_result_entry;
  logic host_cmd_transfer;
  logic host_tx_req;
  logic irq;

  clocking cb @(posedge clk);
    default input #1step;
    input sys_time;
    input trk_result_valid;
    input tsu_rx_result_valid;
    input trk_result_entry;
    input host_cmd_transfer;
    input host_tx_req;
  endclocking
endinterface
