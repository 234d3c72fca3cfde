// Transfer registers, address decode and response of the APB register file.
// We register the address, direction, data and strobes of every cycle, so the
// access phase decodes from flops what the setup phase presented. The setup
// phase also registers a hit flag per register, the error flags and a one-hot
// read select, so the access phase only meets psel, penable, the code guard
// and the command handshake.

module sfu_host_apb_decode #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    pslverr,

    cfg_rx_enable,
    acq_busy,
    fft_busy,
    fft_spectrum_busy,
    fpd_busy,
    tsu_tx_pending,
    tsu_tx_active,
    host_rdo_active,
    host_code_guard,
    host_cmd_taken,

    host_apb_live,
    host_apb_setup_word,
    host_apb_code_index,
    host_apb_write,
    host_apb_wdata,
    host_apb_strobe,
    host_apb_mask,
    host_apb_access,
    host_apb_update,
    host_apb_commit_write,
    host_apb_commit_read,
    host_apb_read,
    host_apb_code_hit,

    host_apb_hit_ctrl,
    host_apb_hit_soft_reset,
    host_apb_hit_irq_status,
    host_apb_hit_irq_enable,
    host_apb_hit_fe_cfg,
    host_apb_hit_acq_cfg0,
    host_apb_hit_acq_cfg1,
    host_apb_hit_acq_cfg2,
    host_apb_hit_fpd_cfg,
    host_apb_hit_ant_delay,
    host_apb_hit_tx_cfg,
    host_apb_hit_rx_tag,
    host_apb_hit_code_commit,
    host_apb_hit_time_load_lo,
    host_apb_hit_time_load_hi,
    host_apb_hit_time_load,
    host_apb_hit_time_snap_lo,
    host_apb_hit_tx_time_lo,
    host_apb_hit_tx_time_hi,
    host_apb_hit_tx_req,
    host_apb_hit_trk_alpha,
    host_apb_hit_trk_beta,
    host_apb_hit_trk_dt_limit,
    host_apb_hit_pres_time_lo,
    host_apb_hit_pres_time_hi,
    host_apb_hit_rng_cmd,
    host_apb_hit_rng_rx1,
    host_apb_hit_rng_tx2,
    host_apb_hit_rng_rx3,
    host_apb_hit_rng_hi,
    host_apb_hit_fifo_status,
    host_apb_hit_fifo_data3
);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_regs.vh"
  `include "sfu_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  // registers are word aligned, so the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  output wire pready;
  output wire pslverr;

  // sources of the code guard, and the command handshake
  input wire cfg_rx_enable;
  input wire acq_busy;
  input wire fft_busy;
  input wire fft_spectrum_busy;
  input wire fpd_busy;
  input wire tsu_tx_pending;
  input wire tsu_tx_active;
  input wire host_rdo_active;
  output wire host_code_guard;
  input wire host_cmd_taken;

  // transfer and access phase
  output reg host_apb_live;
  output wire [APB_WORD_ADDR_W-1:0] host_apb_setup_word;
  output reg [CODE_INDEX_W-1:0] host_apb_code_index;
  output reg host_apb_write;
  output reg [APB_DATA_W-1:0] host_apb_wdata;
  output reg [APB_STRB_W-1:0] host_apb_strobe;
  output wire [APB_DATA_W-1:0] host_apb_mask;
  output wire host_apb_access;
  output wire host_apb_update;
  output wire host_apb_commit_write;
  output wire host_apb_commit_read;

  // decode
  output reg [READ_SOURCES-1:0] host_apb_read;
  output reg host_apb_code_hit;
  output reg host_apb_hit_ctrl;
  output reg host_apb_hit_soft_reset;
  output reg host_apb_hit_irq_status;
  output reg host_apb_hit_irq_enable;
  output reg host_apb_hit_fe_cfg;
  output reg host_apb_hit_acq_cfg0;
  output reg host_apb_hit_acq_cfg1;
  output reg host_apb_hit_acq_cfg2;
  output reg host_apb_hit_fpd_cfg;
  output reg host_apb_hit_ant_delay;
  output reg host_apb_hit_tx_cfg;
  output reg host_apb_hit_rx_tag;
  output reg host_apb_hit_code_commit;
  output reg host_apb_hit_time_load_lo;
  output reg host_apb_hit_time_load_hi;
  output reg host_apb_hit_time_load;
  output reg host_apb_hit_time_snap_lo;
  output reg host_apb_hit_tx_time_lo;
  output reg host_apb_hit_tx_time_hi;
  output reg host_apb_hit_tx_req;
  output reg host_apb_hit_trk_alpha;
  output reg host_apb_hit_trk_beta;
  output reg host_apb_hit_trk_dt_limit;
  output reg host_apb_hit_pres_time_lo;
  output reg host_apb_hit_pres_time_hi;
  output reg host_apb_hit_rng_cmd;
  output reg host_apb_hit_rng_rx1;
  output reg host_apb_hit_rng_tx2;
  output reg host_apb_hit_rng_rx3;
  output reg host_apb_hit_rng_hi;
  output reg host_apb_hit_fifo_status;
  output reg host_apb_hit_fifo_data3;

  localparam [APB_ADDR_W-1:0] CODE_PAGE_VALUE = REG_CODE_BASE >> (CODE_INDEX_W + 2);
  localparam [APB_WORD_ADDR_W-CODE_INDEX_W-1:0] CODE_PAGE = CODE_PAGE_VALUE[APB_WORD_ADDR_W-CODE_INDEX_W-1:0];

  wire host_apb_setup_code_hit;
  reg host_apb_setup_mapped;
  reg host_apb_setup_read_only;
  reg [READ_SOURCES-1:0] host_apb_setup_read;
  reg host_apb_refused;
  reg host_apb_guarded;
  reg host_apb_hit_predict_req;
  wire host_apb_command_hit;
  wire host_apb_error;
  wire host_apb_commit;

  // live one cycle after reset, so pready stays low until then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_live <= 1'b0;
    end else begin
      host_apb_live <= 1'b1;
    end
  end

  assign host_apb_setup_word = paddr[APB_ADDR_W-1:2];
  assign host_apb_setup_code_hit = (host_apb_setup_word[APB_WORD_ADDR_W-1:CODE_INDEX_W] == CODE_PAGE);

  // transfer registers
  // The bus holds paddr, pwrite, pwdata and pstrb from the setup phase to
  // the end of the access phase, so the copy taken at every edge is the
  // transfer's own in each of its access cycles. Only psel and penable are
  // used live there, which keeps the address decode off the input paths.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_code_index <= {CODE_INDEX_W{1'b0}};
      host_apb_write <= 1'b0;
      host_apb_wdata <= {APB_DATA_W{1'b0}};
      host_apb_strobe <= {APB_STRB_W{1'b0}};
    end else begin
      host_apb_code_index <= host_apb_setup_word[CODE_INDEX_W-1:0];
      host_apb_write <= pwrite;
      host_apb_wdata <= pwdata;
      host_apb_strobe <= pstrb;
    end
  end

  // address decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_apb_read <= {READ_SOURCES{1'b0}};
      host_apb_refused <= 1'b0;
      host_apb_guarded <= 1'b0;
      host_apb_code_hit <= 1'b0;
      host_apb_hit_ctrl <= 1'b0;
      host_apb_hit_soft_reset <= 1'b0;
      host_apb_hit_irq_status <= 1'b0;
      host_apb_hit_irq_enable <= 1'b0;
      host_apb_hit_fe_cfg <= 1'b0;
      host_apb_hit_acq_cfg0 <= 1'b0;
      host_apb_hit_acq_cfg1 <= 1'b0;
      host_apb_hit_acq_cfg2 <= 1'b0;
      host_apb_hit_fpd_cfg <= 1'b0;
      host_apb_hit_ant_delay <= 1'b0;
      host_apb_hit_tx_cfg <= 1'b0;
      host_apb_hit_rx_tag <= 1'b0;
      host_apb_hit_code_commit <= 1'b0;
      host_apb_hit_time_load_lo <= 1'b0;
      host_apb_hit_time_load_hi <= 1'b0;
      host_apb_hit_time_load <= 1'b0;
      host_apb_hit_time_snap_lo <= 1'b0;
      host_apb_hit_tx_time_lo <= 1'b0;
      host_apb_hit_tx_time_hi <= 1'b0;
      host_apb_hit_tx_req <= 1'b0;
      host_apb_hit_trk_alpha <= 1'b0;
      host_apb_hit_trk_beta <= 1'b0;
      host_apb_hit_trk_dt_limit <= 1'b0;
      host_apb_hit_pres_time_lo <= 1'b0;
      host_apb_hit_pres_time_hi <= 1'b0;
      host_apb_hit_predict_req <= 1'b0;
      host_apb_hit_rng_cmd <= 1'b0;
      host_apb_hit_rng_rx1 <= 1'b0;
      host_apb_hit_rng_tx2 <= 1'b0;
      host_apb_hit_rng_rx3 <= 1'b0;
      host_apb_hit_rng_hi <= 1'b0;
      host_apb_hit_fifo_status <= 1'b0;
      host_apb_hit_fifo_data3 <= 1'b0;
    end else begin
      host_apb_read <= host_apb_setup_read;
      host_apb_refused <= ~host_apb_setup_mapped | (pwrite & host_apb_setup_read_only);
      host_apb_guarded <= pwrite & (host_apb_setup_code_hit |
          (host_apb_setup_word == REG_CODE_COMMIT[APB_ADDR_W-1:2]));
      host_apb_code_hit <= host_apb_setup_code_hit;
      host_apb_hit_ctrl <= (host_apb_setup_word == REG_CTRL[APB_ADDR_W-1:2]);
      host_apb_hit_soft_reset <= (host_apb_setup_word == REG_SOFT_RESET[APB_ADDR_W-1:2]);
      host_apb_hit_irq_status <= (host_apb_setup_word == REG_IRQ_STATUS[APB_ADDR_W-1:2]);
      host_apb_hit_irq_enable <= (host_apb_setup_word == REG_IRQ_ENABLE[APB_ADDR_W-1:2]);
      host_apb_hit_fe_cfg <= (host_apb_setup_word == REG_FE_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg0 <= (host_apb_setup_word == REG_ACQ_CFG0[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg1 <= (host_apb_setup_word == REG_ACQ_CFG1[APB_ADDR_W-1:2]);
      host_apb_hit_acq_cfg2 <= (host_apb_setup_word == REG_ACQ_CFG2[APB_ADDR_W-1:2]);
      host_apb_hit_fpd_cfg <= (host_apb_setup_word == REG_FPD_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_ant_delay <= (host_apb_setup_word == REG_ANT_DELAY[APB_ADDR_W-1:2]);
      host_apb_hit_tx_cfg <= (host_apb_setup_word == REG_TX_CFG[APB_ADDR_W-1:2]);
      host_apb_hit_rx_tag <= (host_apb_setup_word == REG_RX_TAG[APB_ADDR_W-1:2]);
      host_apb_hit_code_commit <= (host_apb_setup_word == REG_CODE_COMMIT[APB_ADDR_W-1:2]);
      host_apb_hit_time_load_lo <= (host_apb_setup_word == REG_TIME_LOAD_LO[APB_ADDR_W-1:2]);
      host_apb_hit_time_load_hi <= (host_apb_setup_word == REG_TIME_LOAD_HI[APB_ADDR_W-1:2]);
      host_apb_hit_time_load <= (host_apb_setup_word == REG_TIME_LOAD[APB_ADDR_W-1:2]);
      host_apb_hit_time_snap_lo <= (host_apb_setup_word == REG_TIME_SNAP_LO[APB_ADDR_W-1:2]);
      host_apb_hit_tx_time_lo <= (host_apb_setup_word == REG_TX_TIME_LO[APB_ADDR_W-1:2]);
      host_apb_hit_tx_time_hi <= (host_apb_setup_word == REG_TX_TIME_HI[APB_ADDR_W-1:2]);
      host_apb_hit_tx_req <= (host_apb_setup_word == REG_TX_REQ[APB_ADDR_W-1:2]);
      host_apb_hit_trk_alpha <= (host_apb_setup_word == REG_TRK_ALPHA[APB_ADDR_W-1:2]);
      host_apb_hit_trk_beta <= (host_apb_setup_word == REG_TRK_BETA[APB_ADDR_W-1:2]);
      host_apb_hit_trk_dt_limit <= (host_apb_setup_word == REG_TRK_DT_LIMIT[APB_ADDR_W-1:2]);
      host_apb_hit_pres_time_lo <= (host_apb_setup_word == REG_PRES_TIME_LO[APB_ADDR_W-1:2]);
      host_apb_hit_pres_time_hi <= (host_apb_setup_word == REG_PRES_TIME_HI[APB_ADDR_W-1:2]);
      host_apb_hit_predict_req <= (host_apb_setup_word == REG_PREDICT_REQ[APB_ADDR_W-1:2]);
      host_apb_hit_rng_cmd <= (host_apb_setup_word == REG_RNG_CMD[APB_ADDR_W-1:2]);
      host_apb_hit_rng_rx1 <= (host_apb_setup_word == REG_RNG_RX1[APB_ADDR_W-1:2]);
      host_apb_hit_rng_tx2 <= (host_apb_setup_word == REG_RNG_TX2[APB_ADDR_W-1:2]);
      host_apb_hit_rng_rx3 <= (host_apb_setup_word == REG_RNG_RX3[APB_ADDR_W-1:2]);
      host_apb_hit_rng_hi <= (host_apb_setup_word == REG_RNG_HI[APB_ADDR_W-1:2]);
      host_apb_hit_fifo_status <= (host_apb_setup_word == REG_FIFO_STATUS[APB_ADDR_W-1:2]);
      host_apb_hit_fifo_data3 <= (host_apb_setup_word == REG_FIFO_DATA3[APB_ADDR_W-1:2]);
    end
  end

  // access phase
  assign host_apb_access = psel & penable;
  assign host_apb_mask = {
    {8{host_apb_strobe[3]}},
    {8{host_apb_strobe[2]}},
    {8{host_apb_strobe[1]}},
    {8{host_apb_strobe[0]}}
  };

  assign host_apb_command_hit = host_apb_hit_rng_hi | host_apb_hit_predict_req;

  // mapped and read-only flags of the presented address
  always @(*) begin
    host_apb_setup_mapped = 1'b1;
    host_apb_setup_read_only = 1'b0;
    case ({
      host_apb_setup_word, 2'b00
    })
      REG_ID,
      REG_CONFIG_INFO,
      REG_STATUS,
      REG_TIME_SNAP_LO,
      REG_TIME_SNAP_HI,
      REG_FIFO_DATA0,
      REG_FIFO_DATA1,
      REG_FIFO_DATA2,
      REG_FIFO_DATA3,
      REG_RX_PEAK,
      REG_RX_CFO:
      host_apb_setup_read_only = 1'b1;
      REG_CTRL,
      REG_SOFT_RESET,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_FE_CFG,
      REG_ACQ_CFG0,
      REG_ACQ_CFG1,
      REG_ACQ_CFG2,
      REG_FPD_CFG,
      REG_ANT_DELAY,
      REG_TX_CFG,
      REG_RX_TAG,
      REG_CODE_COMMIT,
      REG_TIME_LOAD_LO,
      REG_TIME_LOAD_HI,
      REG_TIME_LOAD,
      REG_TX_TIME_LO,
      REG_TX_TIME_HI,
      REG_TX_REQ,
      REG_TRK_ALPHA,
      REG_TRK_BETA,
      REG_TRK_DT_LIMIT,
      REG_PRES_TIME_LO,
      REG_PRES_TIME_HI,
      REG_PREDICT_REQ,
      REG_RNG_CMD,
      REG_RNG_RX1,
      REG_RNG_TX2,
      REG_RNG_RX3,
      REG_RNG_HI,
      REG_FIFO_STATUS:
      host_apb_setup_mapped = 1'b1;
      default: host_apb_setup_mapped = host_apb_setup_code_hit;
    endcase
  end

  // read select of the presented address
  // We decode it in the setup phase, so the access phase only ANDs and ORs
  // register values onto prdata. The output delay leaves prdata about half
  // the cycle.
  always @(*) begin
    host_apb_setup_read = {READ_SOURCES{1'b0}};
    case ({
      host_apb_setup_word, 2'b00
    })
      REG_ID: host_apb_setup_read[READ_ID] = 1'b1;
      REG_CONFIG_INFO: host_apb_setup_read[READ_CONFIG_INFO] = 1'b1;
      REG_CTRL: host_apb_setup_read[READ_CTRL] = 1'b1;
      REG_STATUS: host_apb_setup_read[READ_STATUS] = 1'b1;
      REG_IRQ_STATUS: host_apb_setup_read[READ_IRQ_STATUS] = 1'b1;
      REG_IRQ_ENABLE: host_apb_setup_read[READ_IRQ_ENABLE] = 1'b1;
      REG_FE_CFG: host_apb_setup_read[READ_FE_CFG] = 1'b1;
      REG_ACQ_CFG0: host_apb_setup_read[READ_ACQ_CFG0] = 1'b1;
      REG_ACQ_CFG1: host_apb_setup_read[READ_ACQ_CFG1] = 1'b1;
      REG_ACQ_CFG2: host_apb_setup_read[READ_ACQ_CFG2] = 1'b1;
      REG_FPD_CFG: host_apb_setup_read[READ_FPD_CFG] = 1'b1;
      REG_ANT_DELAY: host_apb_setup_read[READ_ANT_DELAY] = 1'b1;
      REG_TX_CFG: host_apb_setup_read[READ_TX_CFG] = 1'b1;
      REG_RX_TAG: host_apb_setup_read[READ_RX_TAG] = 1'b1;
      REG_TIME_LOAD_LO: host_apb_setup_read[READ_TIME_LOAD_LO] = 1'b1;
      REG_TIME_LOAD_HI: host_apb_setup_read[READ_TIME_LOAD_HI] = 1'b1;
      REG_TIME_SNAP_LO: host_apb_setup_read[READ_TIME_SNAP_LO] = 1'b1;
      REG_TIME_SNAP_HI: host_apb_setup_read[READ_TIME_SNAP_HI] = 1'b1;
      REG_TX_TIME_LO: host_apb_setup_read[READ_TX_TIME_LO] = 1'b1;
      REG_TX_TIME_HI: host_apb_setup_read[READ_TX_TIME_HI] = 1'b1;
      REG_TRK_ALPHA: host_apb_setup_read[READ_TRK_ALPHA] = 1'b1;
      REG_TRK_BETA: host_apb_setup_read[READ_TRK_BETA] = 1'b1;
      REG_TRK_DT_LIMIT: host_apb_setup_read[READ_TRK_DT_LIMIT] = 1'b1;
      REG_PRES_TIME_LO: host_apb_setup_read[READ_PRES_TIME_LO] = 1'b1;
      REG_PRES_TIME_HI: host_apb_setup_read[READ_PRES_TIME_HI] = 1'b1;
      REG_RNG_CMD: host_apb_setup_read[READ_RNG_CMD] = 1'b1;
      REG_RNG_RX1: host_apb_setup_read[READ_RNG_RX1] = 1'b1;
      REG_RNG_TX2: host_apb_setup_read[READ_RNG_TX2] = 1'b1;
      REG_RNG_RX3: host_apb_setup_read[READ_RNG_RX3] = 1'b1;
      REG_RNG_HI: host_apb_setup_read[READ_RNG_HI] = 1'b1;
      REG_FIFO_STATUS: host_apb_setup_read[READ_FIFO_STATUS] = 1'b1;
      REG_FIFO_DATA0: host_apb_setup_read[READ_FIFO_DATA0] = 1'b1;
      REG_FIFO_DATA1: host_apb_setup_read[READ_FIFO_DATA1] = 1'b1;
      REG_FIFO_DATA2: host_apb_setup_read[READ_FIFO_DATA2] = 1'b1;
      REG_FIFO_DATA3: host_apb_setup_read[READ_FIFO_DATA3] = 1'b1;
      REG_RX_PEAK: host_apb_setup_read[READ_RX_PEAK] = 1'b1;
      REG_RX_CFO: host_apb_setup_read[READ_RX_CFO] = 1'b1;
      default: begin
        host_apb_setup_read[READ_CODE+:CODE_WORDS] = {
          {(CODE_WORDS - 1) {1'b0}}, host_apb_setup_code_hit
        } << host_apb_setup_word[CODE_INDEX_W-1:0];
      end
    endcase
  end

  // response
  assign host_code_guard = cfg_rx_enable | acq_busy | fft_busy | fpd_busy | host_rdo_active |
      fft_spectrum_busy | tsu_tx_pending | tsu_tx_active;

  // The busy flags of the other units come late, and some are not registered
  // at their source, so the guard meets only flags decoded in the setup phase.
  assign host_apb_error = host_apb_refused | (host_apb_guarded & host_code_guard);
  assign pready = (host_apb_write & host_apb_command_hit) ? host_cmd_taken : host_apb_live;
  assign pslverr = host_apb_access & pready & host_apb_error;
  assign host_apb_commit = host_apb_access & pready & ~host_apb_error;
  assign host_apb_commit_write = host_apb_commit & host_apb_write;
  assign host_apb_commit_read = host_apb_access & pready & ~host_apb_refused & ~host_apb_write;

  // Only code words and CODE_COMMIT are guarded, so every other register
  // takes a write enable without the busy flags, which arrive late.
  assign host_apb_update = host_apb_access & pready & ~host_apb_refused & host_apb_write;

endmodule
