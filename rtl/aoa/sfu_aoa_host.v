// Host interface of the angle-of-arrival block: APB4 registers, code, table,
// result FIFO and interrupt.

module sfu_aoa_host #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
) (
    clk,
    rst_n,

    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,

    irq,

    sys_time,
    aoa_acq_state,
    aoa_acq_busy,
    aoa_result_push,
    aoa_result_entry,
    aoa_cal_state,
    aoa_cal_count,
    aoa_cal_done,
    aoa_cal_offset,

    cfg_rx_enable,
    cfg_dc_shift,
    cfg_det_factor,
    cfg_det_symbols,
    cfg_cfo_symbols,
    cfg_drift_ratio,
    cfg_marker_frac,
    cfg_min_symbols,
    cfg_noise_factor,
    cfg_peak_frac,
    cfg_span_lo,
    cfg_span_hi,
    cfg_offset,
    cfg_table,
    cfg_cal_expect,
    cfg_cal_frames,

    host_tag,
    host_code,
    host_rx_reset,
    host_fifo_flush,
    host_cal_start,
    host_cal_abort,
    host_tb_load,
    host_tb_load_value
);

  // sfu_derived.vh also sizes the baseband's accumulator, so we take log2 N
  // here and leave that include out
  localparam LOG2N = $clog2(FFT_N);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_regs.vh"
  `include "sfu_aoa_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AOA_APB_ADDR_W-1:0] paddr;
  input wire [AOA_APB_DATA_W-1:0] pwdata;
  input wire [AOA_APB_STRB_W-1:0] pstrb;
  // protection attributes carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AOA_APB_PROT_W-1:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [AOA_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  output wire irq;

  // status, results and calibration
  input wire [TIME_W-1:0] sys_time;
  input wire [ACQ_STATE_W-1:0] aoa_acq_state;
  input wire aoa_acq_busy;
  input wire aoa_result_push;
  input wire [AOA_ENTRY_W-1:0] aoa_result_entry;
  input wire [AOA_CAL_STATUS_STATE_W-1:0] aoa_cal_state;
  input wire [AOA_CAL_COUNT_W-1:0] aoa_cal_count;
  input wire aoa_cal_done;
  input wire [AOA_PHASE_W-1:0] aoa_cal_offset;

  // configuration
  output wire cfg_rx_enable;
  output wire [DC_SHIFT_W-1:0] cfg_dc_shift;
  output wire [FACTOR_W-1:0] cfg_det_factor;
  output wire [AOA_ACQ_CFG0_DET_SYMBOLS_W-1:0] cfg_det_symbols;
  output wire [AOA_ACQ_CFG0_CFO_SYMBOLS_W-1:0] cfg_cfo_symbols;
  output wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output wire [FACTOR_W-1:0] cfg_marker_frac;
  output wire [SYM_COUNT_W-1:0] cfg_min_symbols;
  output wire [FACTOR_W-1:0] cfg_noise_factor;
  output wire [FACTOR_W-1:0] cfg_peak_frac;
  output wire [AOA_PHASE_W-1:0] cfg_span_lo;
  output wire [AOA_PHASE_W-1:0] cfg_span_hi;
  output wire [AOA_PHASE_W-1:0] cfg_offset;
  output wire [AOA_TABLE_W-1:0] cfg_table;
  output wire [AOA_PHASE_W-1:0] cfg_cal_expect;
  output wire [AOA_CAL_FRAMES_W-1:0] cfg_cal_frames;

  // code, tag and requests
  output wire [TAG_W-1:0] host_tag;
  output wire [AOA_CODE_W-1:0] host_code;
  output wire host_rx_reset;
  output wire host_fifo_flush;
  output wire host_cal_start;
  output wire host_cal_abort;
  output wire host_tb_load;
  output wire [TIME_CYCLE_W-1:0] host_tb_load_value;

  wire [AOA_SELECTS-1:0] aoa_host_select;
  wire [AOA_APB_DATA_W-1:0] aoa_host_wdata;
  wire [AOA_APB_DATA_W-1:0] aoa_host_wmask;
  wire aoa_host_update;
  wire aoa_host_code_update;
  wire aoa_host_read_done;
  wire aoa_host_code_guard;
  wire aoa_host_fifo_pop;
  wire [AOA_APB_DATA_W-1:0] aoa_host_regs_rdata;
  wire [AOA_APB_DATA_W-1:0] aoa_host_fifo_rdata;
  wire aoa_host_fifo_accept;
  wire aoa_host_fifo_accept_error;
  wire aoa_host_fifo_drop;

  sfu_aoa_host_apb #(
      .FFT_N (FFT_N),
      .WINDOW(WINDOW)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg_rx_enable(cfg_rx_enable),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_host_regs_rdata(aoa_host_regs_rdata),
      .aoa_host_fifo_rdata(aoa_host_fifo_rdata),
      .aoa_host_select(aoa_host_select),
      .aoa_host_wdata(aoa_host_wdata),
      .aoa_host_wmask(aoa_host_wmask),
      .aoa_host_update(aoa_host_update),
      .aoa_host_code_update(aoa_host_code_update),
      .aoa_host_read_done(aoa_host_read_done),
      .aoa_host_code_guard(aoa_host_code_guard),
      .aoa_host_fifo_pop(aoa_host_fifo_pop)
  );

  sfu_aoa_host_regs #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_host_select(aoa_host_select),
      .aoa_host_wdata(aoa_host_wdata),
      .aoa_host_wmask(aoa_host_wmask),
      .aoa_host_update(aoa_host_update),
      .aoa_host_code_update(aoa_host_code_update),
      .aoa_host_read_done(aoa_host_read_done),
      .aoa_host_code_guard(aoa_host_code_guard),
      .aoa_host_regs_rdata(aoa_host_regs_rdata),
      .sys_time(sys_time),
      .aoa_acq_state(aoa_acq_state),
      .aoa_acq_busy(aoa_acq_busy),
      .aoa_result_push(aoa_result_push),
      .aoa_host_fifo_accept(aoa_host_fifo_accept),
      .aoa_host_fifo_accept_error(aoa_host_fifo_accept_error),
      .aoa_host_fifo_drop(aoa_host_fifo_drop),
      .aoa_cal_state(aoa_cal_state),
      .aoa_cal_count(aoa_cal_count),
      .aoa_cal_done(aoa_cal_done),
      .aoa_cal_offset(aoa_cal_offset),
      .irq(irq),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_min_symbols(cfg_min_symbols),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_span_lo(cfg_span_lo),
      .cfg_span_hi(cfg_span_hi),
      .cfg_offset(cfg_offset),
      .cfg_table(cfg_table),
      .cfg_cal_expect(cfg_cal_expect),
      .cfg_cal_frames(cfg_cal_frames),
      .host_tag(host_tag),
      .host_code(host_code),
      .host_rx_reset(host_rx_reset),
      .host_fifo_flush(host_fifo_flush),
      .host_cal_start(host_cal_start),
      .host_cal_abort(host_cal_abort),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value)
  );

  sfu_aoa_host_fifo #(
      .FFT_N(FFT_N),
      .WINDOW(WINDOW),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .aoa_result_push(aoa_result_push),
      .aoa_result_entry(aoa_result_entry),
      .host_tag(host_tag),
      .aoa_host_fifo_pop(aoa_host_fifo_pop),
      .host_fifo_flush(host_fifo_flush),
      .aoa_host_select(aoa_host_select),
      .aoa_host_fifo_rdata(aoa_host_fifo_rdata),
      .aoa_host_fifo_accept(aoa_host_fifo_accept),
      .aoa_host_fifo_accept_error(aoa_host_fifo_accept_error),
      .aoa_host_fifo_drop(aoa_host_fifo_drop)
  );

endmodule
