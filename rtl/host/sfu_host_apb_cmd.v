// Request pulses, command register, interrupts and FIFO window of the APB
// register file. Every request to another unit is a registered one-cycle
// pulse in the cycle after the access completes. A write of RNG_HI or
// PREDICT_REQ loads the command register from its setup phase on, and the
// access waits until the ranging unit takes the command, so the two
// handshakes complete in one cycle.

module sfu_host_apb_cmd #(
    parameter FFT_N = 1024,
    parameter CTRL_COUNT = 8
) (
    clk,
    rst_n,

    psel,
    pwrite,
    pwdata,
    pstrb,
    host_apb_setup_word,
    host_apb_access,
    host_apb_write,
    host_apb_live,
    host_apb_wdata,
    host_apb_strobe,
    host_apb_mask,
    host_apb_update,
    host_apb_commit_write,
    host_apb_commit_read,

    host_apb_hit_soft_reset,
    host_apb_hit_code_commit,
    host_apb_hit_time_load,
    host_apb_hit_rx_tag,
    host_apb_hit_tx_req,
    host_apb_hit_time_snap_lo,
    host_apb_hit_irq_status,
    host_apb_hit_fifo_status,
    host_apb_hit_fifo_data3,

    sys_time,
    fft_spectrum_busy,
    host_reg_irq_enable,
    host_reg_rng_ctrl,
    host_val_rng_cmd,
    host_val_rng_hi,
    host_reg_rng_rx1,
    host_reg_rng_tx2,
    host_reg_rng_rx3,
    host_reg_tp,

    host_code_commit,
    host_rx_reset,
    host_tx_abort,
    host_trk_clear,
    host_tb_load,
    host_rx_tag_load,
    host_tx_req,
    host_tx_symbols,
    host_tx_tag,
    host_fifo_flush,
    host_reg_time_snap_hi,

    host_cmd_valid,
    rng_cmd_ready,
    host_cmd_type,
    host_cmd_ctrl,
    host_cmd_mask,
    host_cmd_poll_tag,
    host_cmd_reply_tag,
    host_cmd_final_tag,
    host_cmd_rx1,
    host_cmd_tx2,
    host_cmd_rx3,
    host_cmd_tp,
    host_cmd_taken,

    host_fifo_accept_rx,
    host_fifo_accept_tx,
    host_fifo_accept_trk,
    host_fifo_accept_error,
    host_fifo_drop,
    host_rdo_truncated,
    irq,
    host_reg_irq_status,

    host_fifo_pop,
    host_fifo_overflow_clear
);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_regs.vh"
  `include "sfu_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB4 in the setup phase, for the command register
  input wire psel;
  input wire pwrite;
  // the command mask and the high words take only their own fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [APB_WORD_ADDR_W-1:0] host_apb_setup_word;

  // access phase and decode
  input wire host_apb_access;
  input wire host_apb_write;
  input wire host_apb_live;
  // the requests and the clears take only their own fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] host_apb_wdata;
  input wire [APB_STRB_W-1:0] host_apb_strobe;
  input wire [APB_DATA_W-1:0] host_apb_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire host_apb_update;
  input wire host_apb_commit_write;
  input wire host_apb_commit_read;
  input wire host_apb_hit_soft_reset;
  input wire host_apb_hit_code_commit;
  input wire host_apb_hit_time_load;
  input wire host_apb_hit_rx_tag;
  input wire host_apb_hit_tx_req;
  input wire host_apb_hit_time_snap_lo;
  input wire host_apb_hit_irq_status;
  input wire host_apb_hit_fifo_status;
  input wire host_apb_hit_fifo_data3;

  // the time snapshot takes the high word, the read path the low one
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] sys_time;
  /* verilator lint_on UNUSEDSIGNAL */

  // stored registers that the command and the interrupts take
  input wire fft_spectrum_busy;
  input wire [IRQ_W-1:0] host_reg_irq_enable;
  input wire [RNG_CMD_CTRL_W-1:0] host_reg_rng_ctrl;
  // the command takes the tags of RNG_CMD and the high words of RNG_HI
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] host_val_rng_cmd;
  input wire [APB_DATA_W-1:0] host_val_rng_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] host_reg_rng_rx1;
  input wire [APB_DATA_W-1:0] host_reg_rng_tx2;
  input wire [APB_DATA_W-1:0] host_reg_rng_rx3;
  input wire [TIME_W-1:0] host_reg_tp;

  // requests
  output reg host_code_commit;
  output reg host_rx_reset;
  output reg host_tx_abort;
  output reg [CTRL_COUNT-1:0] host_trk_clear;
  output reg host_tb_load;
  output reg host_rx_tag_load;
  output reg host_tx_req;
  output reg [SYM_COUNT_W-1:0] host_tx_symbols;
  output reg [TAG_W-1:0] host_tx_tag;
  output reg host_fifo_flush;
  output reg [TIME_HI_W-1:0] host_reg_time_snap_hi;

  // command stream to ranging
  output reg host_cmd_valid;
  input wire rng_cmd_ready;
  output reg host_cmd_type;
  output reg [CTRL_ID_W-1:0] host_cmd_ctrl;
  output reg [CTRL_COUNT-1:0] host_cmd_mask;
  output reg [TAG_W-1:0] host_cmd_poll_tag;
  output reg [TAG_W-1:0] host_cmd_reply_tag;
  output reg [TAG_W-1:0] host_cmd_final_tag;
  output reg [TIME_W-1:0] host_cmd_rx1;
  output reg [TIME_W-1:0] host_cmd_tx2;
  output reg [TIME_W-1:0] host_cmd_rx3;
  output reg [TIME_W-1:0] host_cmd_tp;
  output wire host_cmd_taken;

  // interrupt events
  input wire host_fifo_accept_rx;
  input wire host_fifo_accept_tx;
  input wire host_fifo_accept_trk;
  input wire host_fifo_accept_error;
  input wire host_fifo_drop;
  input wire host_rdo_truncated;
  output wire irq;
  output reg [IRQ_W-1:0] host_reg_irq_status;

  // FIFO window
  output wire host_fifo_pop;
  output wire host_fifo_overflow_clear;

  wire host_apb_setup_command;
  wire host_cmd_load;
  wire [RNG_HI_W-1:0] host_cmd_mask_live;
  wire [RNG_HI_W-1:0] host_cmd_hi_merged;
  wire [IRQ_W-1:0] host_irq_set;
  wire [IRQ_W-1:0] host_irq_clear;
  reg host_reg_spectrum_busy;

  // one-cycle requests in the cycle after the access completes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rx_reset <= 1'b0;
      host_tx_abort <= 1'b0;
      host_fifo_flush <= 1'b0;
      host_trk_clear <= {CTRL_COUNT{1'b0}};
      host_code_commit <= 1'b0;
      host_tb_load <= 1'b0;
      host_rx_tag_load <= 1'b0;
      host_tx_req <= 1'b0;
      host_tx_symbols <= {SYM_COUNT_W{1'b0}};
      host_tx_tag <= {TAG_W{1'b0}};
      host_reg_time_snap_hi <= {TIME_HI_W{1'b0}};
    end else begin
      host_rx_reset <= host_apb_update & host_apb_hit_soft_reset & host_apb_wdata[SRST_RX_BIT];
      host_tx_abort <= host_apb_update & host_apb_hit_soft_reset & host_apb_wdata[SRST_TX_ABORT_BIT];
      host_fifo_flush <= host_apb_update & host_apb_hit_soft_reset &
          host_apb_wdata[SRST_FIFO_FLUSH_BIT];
      host_trk_clear <= {CTRL_COUNT{host_apb_update & host_apb_hit_soft_reset}} &
          host_apb_wdata[SRST_TRK_CLEAR_LSB+:CTRL_COUNT];
      host_code_commit <= host_apb_commit_write & host_apb_hit_code_commit;
      host_tb_load <= host_apb_update & host_apb_hit_time_load;
      host_rx_tag_load <= host_apb_update & host_apb_hit_rx_tag;
      host_tx_req <= host_apb_update & host_apb_hit_tx_req;
      if (host_apb_update && host_apb_hit_tx_req) begin
        host_tx_symbols <= host_apb_wdata[TX_REQ_SYMBOLS_LSB+:TX_REQ_SYMBOLS_W];
        host_tx_tag <= host_apb_wdata[TX_REQ_TAG_LSB+:TX_REQ_TAG_W];
      end
      if (host_apb_commit_read && host_apb_hit_time_snap_lo) begin
        host_reg_time_snap_hi <= sys_time[TIME_W-1:APB_DATA_W];
      end
    end
  end

  // the ranging unit takes the command
  assign host_cmd_taken = host_cmd_valid & rng_cmd_ready;

  // Commands load from the setup phase on, with their own decode of the bus.
  // A command write whose setup phase fell in reset loads in its first
  // access cycle instead.
  assign host_apb_setup_command = (host_apb_setup_word == REG_RNG_HI[APB_ADDR_W-1:2]) |
      (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]);
  assign host_cmd_load = psel & pwrite & host_apb_setup_command & ~host_cmd_valid;
  assign host_cmd_mask_live = {{8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign host_cmd_hi_merged = (host_val_rng_hi[RNG_HI_W-1:0] & ~host_cmd_mask_live) |
      (pwdata[RNG_HI_W-1:0] & host_cmd_mask_live);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cmd_valid <= 1'b0;
      host_cmd_type <= CMD_RANGE;
      host_cmd_ctrl <= {CTRL_ID_W{1'b0}};
      host_cmd_mask <= {CTRL_COUNT{1'b0}};
      host_cmd_poll_tag <= {TAG_W{1'b0}};
      host_cmd_reply_tag <= {TAG_W{1'b0}};
      host_cmd_final_tag <= {TAG_W{1'b0}};
      host_cmd_rx1 <= {TIME_W{1'b0}};
      host_cmd_tx2 <= {TIME_W{1'b0}};
      host_cmd_rx3 <= {TIME_W{1'b0}};
      host_cmd_tp <= {TIME_W{1'b0}};
    end else if (host_cmd_load) begin
      host_cmd_valid <= 1'b1;
      host_cmd_type <= (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]) ? CMD_PREDICT :
          CMD_RANGE;
      host_cmd_ctrl <= host_reg_rng_ctrl;
      host_cmd_mask <= pwdata[PREDICT_REQ_MASK_LSB+:CTRL_COUNT];
      host_cmd_poll_tag <= host_val_rng_cmd[RNG_CMD_POLL_TAG_LSB+:RNG_CMD_POLL_TAG_W];
      host_cmd_reply_tag <= host_val_rng_cmd[RNG_CMD_REPLY_TAG_LSB+:RNG_CMD_REPLY_TAG_W];
      host_cmd_final_tag <= host_val_rng_cmd[RNG_CMD_FINAL_TAG_LSB+:RNG_CMD_FINAL_TAG_W];
      host_cmd_rx1 <= {host_cmd_hi_merged[RNG_HI_RX1_LSB+:RNG_HI_RX1_W], host_reg_rng_rx1};
      host_cmd_tx2 <= {host_cmd_hi_merged[RNG_HI_TX2_LSB+:RNG_HI_TX2_W], host_reg_rng_tx2};
      host_cmd_rx3 <= {host_cmd_hi_merged[RNG_HI_RX3_LSB+:RNG_HI_RX3_W], host_reg_rng_rx3};
      host_cmd_tp <= host_reg_tp;
    end else if (host_cmd_taken) begin
      host_cmd_valid <= 1'b0;
    end
  end

  // interrupts
  assign host_irq_set = {
    host_reg_spectrum_busy & ~fft_spectrum_busy,
    host_rdo_truncated,
    host_fifo_drop,
    host_fifo_accept_error,
    host_fifo_accept_trk,
    host_fifo_accept_tx,
    host_fifo_accept_rx
  };
  assign host_irq_clear = {IRQ_W{host_apb_update & host_apb_hit_irq_status}} &
      host_apb_wdata[IRQ_W-1:0] & host_apb_mask[IRQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reg_irq_status <= {IRQ_W{1'b0}};
      host_reg_spectrum_busy <= 1'b0;
    end else begin
      host_reg_irq_status <= (host_reg_irq_status & ~host_irq_clear) | host_irq_set;
      host_reg_spectrum_busy <= fft_spectrum_busy;
    end
  end

  assign irq = |(host_reg_irq_status & host_reg_irq_enable);

  // FIFO window
  // a FIFO_DATA3 read never waits or fails, so the pop skips the error decode
  assign host_fifo_pop = host_apb_access & ~host_apb_write & host_apb_live & host_apb_hit_fifo_data3;
  assign host_fifo_overflow_clear = host_apb_update & host_apb_hit_fifo_status &
      host_apb_wdata[FIFO_STATUS_OVERFLOW_BIT] & host_apb_strobe[FIFO_STATUS_OVERFLOW_BIT/8];

endmodule
