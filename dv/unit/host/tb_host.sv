// Unit testbench of the host interface

`include "host_apb_driver.svh"

module tb_host;
  parameter FFT_N = 1024;
  parameter CTRL_COUNT = 8;
  parameter ACC_WIDTH = 20;
  parameter FIFO_DEPTH = 16;

  localparam LOG2N = $clog2(FFT_N);
  localparam GROUP_W = LOG2N - 4;
  localparam CODE_WORDS = FFT_N / 64;

  // register offsets, typed from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CONFIG_INFO = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_SOFT_RESET = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_FE_CFG = 12'h020;
  localparam logic [11:0] A_ACQ_CFG0 = 12'h024;
  localparam logic [11:0] A_ACQ_CFG1 = 12'h028;
  localparam logic [11:0] A_ACQ_CFG2 = 12'h02C;
  localparam logic [11:0] A_FPD_CFG = 12'h030;
  localparam logic [11:0] A_ANT_DELAY = 12'h034;
  localparam logic [11:0] A_TX_CFG = 12'h038;
  localparam logic [11:0] A_RX_TAG = 12'h03C;
  localparam logic [11:0] A_CODE_COMMIT = 12'h040;
  localparam logic [11:0] A_TIME_LOAD_LO = 12'h050;
  localparam logic [11:0] A_TIME_LOAD_HI = 12'h054;
  localparam logic [11:0] A_TIME_LOAD = 12'h058;
  localparam logic [11:0] A_TIME_SNAP_LO = 12'h05C;
  localparam logic [11:0] A_TIME_SNAP_HI = 12'h060;
  localparam logic [11:0] A_TX_TIME_LO = 12'h070;
  localparam logic [11:0] A_TX_TIME_HI = 12'h074;
  localparam logic [11:0] A_TX_REQ = 12'h078;
  localparam logic [11:0] A_TRK_ALPHA = 12'h080;
  localparam logic [11:0] A_TRK_BETA = 12'h084;
  localparam logic [11:0] A_TRK_DT_LIMIT = 12'h088;
  localparam logic [11:0] A_PRES_TIME_LO = 12'h08C;
  localparam logic [11:0] A_PRES_TIME_HI = 12'h090;
  localparam logic [11:0] A_PREDICT_REQ = 12'h094;
  localparam logic [11:0] A_RNG_CMD = 12'h0A0;
  localparam logic [11:0] A_RNG_RX1 = 12'h0A4;
  localparam logic [11:0] A_RNG_TX2 = 12'h0A8;
  localparam logic [11:0] A_RNG_RX3 = 12'h0AC;
  localparam logic [11:0] A_RNG_HI = 12'h0B0;
  localparam logic [11:0] A_FIFO_STATUS = 12'h0C0;
  localparam logic [11:0] A_FIFO_DATA0 = 12'h0C4;
  localparam logic [11:0] A_FIFO_DATA3 = 12'h0D0;
  localparam logic [11:0] A_RX_PEAK = 12'h0E0;
  localparam logic [11:0] A_RX_CFO = 12'h0E4;
  localparam logic [11:0] A_CODE = 12'h400;

  localparam int RW_COUNT = 25;
  localparam logic [11:0] RW_ADDR[RW_COUNT] = '{
      A_CTRL,
      A_IRQ_ENABLE,
      A_FE_CFG,
      A_ACQ_CFG0,
      A_ACQ_CFG1,
      A_ACQ_CFG2,
      A_FPD_CFG,
      A_ANT_DELAY,
      A_TX_CFG,
      A_RX_TAG,
      A_TIME_LOAD_LO,
      A_TIME_LOAD_HI,
      A_TX_TIME_LO,
      A_TX_TIME_HI,
      A_TRK_ALPHA,
      A_TRK_BETA,
      A_TRK_DT_LIMIT,
      A_PRES_TIME_LO,
      A_PRES_TIME_HI,
      A_RNG_CMD,
      A_RNG_RX1,
      A_RNG_TX2,
      A_RNG_RX3,
      A_RNG_HI,
      A_CODE
  };
  localparam logic [31:0] EIGHTH = FFT_N / 8;
  localparam logic [31:0] GUARD_MASK = ((1 << LOG2N) - 1) << 16;
  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h3,
      32'h7F,
      32'hFF0F,
      32'hFFFF_FFFF,
      32'h07FF_07FF,
      GUARD_MASK | 32'hFF,
      GUARD_MASK | 32'hFFFF,
      32'hFFFF_FFFF,
      32'hFFFF,
      32'hFF,
      32'hFFFF_FF80,
      32'hFF,
      32'hFFFF_FFFF,
      32'hFF,
      32'hFFFF,
      32'hFFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFF,
      32'hFFFF_FF07,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFF_FFFF,
      32'hFFFF_FFFF
  };
  localparam logic [31:0] RW_RESET[RW_COUNT] = '{
      32'h0,
      32'h0,
      32'h400A,
      32'h2762_8340,
      32'h0001_0040,
      (EIGHTH << 16) | 32'h80,
      (EIGHTH << 16) | 32'h2040,
      32'h0,
      32'h40,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h4000,
      32'h0800,
      32'd50_000_000,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  host_apb_if bus (.clk(clk));

  // stream
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [1:0] m_axis_tuser;
  logic irq;

  // unit inputs
  logic [39:0] sys_time;
  logic [39:0] time_base;
  logic [27:0] fe_nco_word;
  logic [15:0] fpd_peak_mag;
  logic [LOG2N-1:0] fpd_peak_index;
  logic [2:0] acq_state;
  logic acq_busy;
  logic fft_busy;
  logic fft_spectrum_busy;
  logic fft_mem_request;
  logic [4:0] fft_cir_scale;
  logic fft_cir_sat;
  logic fpd_busy;
  logic tsu_tx_pending;
  logic tsu_tx_active;
  logic trk_busy;
  logic tsu_rx_result_valid;
  logic tsu_rx_result_cir;
  logic [127:0] tsu_rx_result_entry;
  logic tsu_tx_result_valid;
  logic [127:0] tsu_tx_result_entry;
  logic trk_result_valid;
  logic [127:0] trk_result_entry;
  logic rng_cmd_ready;
  logic [767:0] cir_rd_data;

  // unit outputs
  logic cfg_rx_enable;
  // the capture enable stays inside the host, so we read it there
  wire cfg_cir_capture = dut.cfg_cir_capture;
  logic [3:0] cfg_dc_shift;
  logic [7:0] cfg_gain;
  logic [7:0] cfg_det_factor;
  logic [3:0] cfg_det_symbols;
  logic [3:0] cfg_cfo_symbols;
  logic [15:0] cfg_drift_ratio;
  logic [10:0] cfg_acc_symbols;
  logic [10:0] cfg_min_acc;
  logic [7:0] cfg_marker_frac;
  logic [LOG2N-1:0] cfg_guard;
  logic [7:0] cfg_noise_factor;
  logic [7:0] cfg_peak_frac;
  logic [LOG2N-1:0] cfg_search_back;
  logic [15:0] cfg_ant_delay_rx;
  logic [15:0] cfg_ant_delay_tx;
  logic [15:0] cfg_turnaround;
  logic [15:0] cfg_trk_alpha;
  logic [15:0] cfg_trk_beta;
  logic [31:0] cfg_trk_dt_limit;
  logic [FFT_N/2-1:0] host_code;
  logic host_code_commit;
  logic host_rx_reset;
  logic host_tx_abort;
  logic [CTRL_COUNT-1:0] host_trk_clear;
  logic host_tb_load;
  logic [32:0] host_tb_load_value;
  logic host_rx_tag_load;
  logic [7:0] host_rx_tag_value;
  logic host_tx_req;
  logic [39:0] host_tx_time;
  logic [10:0] host_tx_symbols;
  logic [7:0] host_tx_tag;
  logic host_cmd_valid;
  logic host_cmd_type;
  logic [2:0] host_cmd_ctrl;
  logic [CTRL_COUNT-1:0] host_cmd_mask;
  logic [7:0] host_cmd_poll_tag;
  logic [7:0] host_cmd_reply_tag;
  logic [7:0] host_cmd_final_tag;
  logic [39:0] host_cmd_rx1;
  logic [39:0] host_cmd_tx2;
  logic [39:0] host_cmd_rx3;
  logic [39:0] host_cmd_tp;
  logic host_readout_busy;
  logic host_cir_rd_en;
  logic [GROUP_W-1:0] host_cir_rd_group;

  sfu_host #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT),
      .ACC_WIDTH(ACC_WIDTH),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .paddr(bus.paddr),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq),
      .sys_time(sys_time),
      .fe_nco_word(fe_nco_word),
      .fpd_peak_mag(fpd_peak_mag),
      .fpd_peak_index(fpd_peak_index),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_gain(cfg_gain),
      .cfg_det_factor(cfg_det_factor),
      .cfg_det_symbols(cfg_det_symbols),
      .cfg_cfo_symbols(cfg_cfo_symbols),
      .cfg_drift_ratio(cfg_drift_ratio),
      .cfg_acc_symbols(cfg_acc_symbols),
      .cfg_min_acc(cfg_min_acc),
      .cfg_marker_frac(cfg_marker_frac),
      .cfg_guard(cfg_guard),
      .cfg_noise_factor(cfg_noise_factor),
      .cfg_peak_frac(cfg_peak_frac),
      .cfg_search_back(cfg_search_back),
      .cfg_ant_delay_rx(cfg_ant_delay_rx),
      .cfg_ant_delay_tx(cfg_ant_delay_tx),
      .cfg_turnaround(cfg_turnaround),
      .cfg_trk_alpha(cfg_trk_alpha),
      .cfg_trk_beta(cfg_trk_beta),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .host_code(host_code),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .host_tx_abort(host_tx_abort),
      .host_trk_clear(host_trk_clear),
      .host_tb_load(host_tb_load),
      .host_tb_load_value(host_tb_load_value),
      .host_rx_tag_load(host_rx_tag_load),
      .host_rx_tag_value(host_rx_tag_value),
      .host_tx_req(host_tx_req),
      .host_tx_time(host_tx_time),
      .host_tx_symbols(host_tx_symbols),
      .host_tx_tag(host_tx_tag),
      .host_cmd_valid(host_cmd_valid),
      .rng_cmd_ready(rng_cmd_ready),
      .host_cmd_type(host_cmd_type),
      .host_cmd_ctrl(host_cmd_ctrl),
      .host_cmd_mask(host_cmd_mask),
      .host_cmd_poll_tag(host_cmd_poll_tag),
      .host_cmd_reply_tag(host_cmd_reply_tag),
      .host_cmd_final_tag(host_cmd_final_tag),
      .host_cmd_rx1(host_cmd_rx1),
      .host_cmd_tx2(host_cmd_tx2),
      .host_cmd_rx3(host_cmd_rx3),
      .host_cmd_tp(host_cmd_tp),
      .acq_state(acq_state),
      .acq_busy(acq_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fft_mem_request(fft_mem_request),
      .fft_cir_scale(fft_cir_scale),
      .fft_cir_sat(fft_cir_sat),
      .fpd_busy(fpd_busy),
      .tsu_tx_pending(tsu_tx_pending),
      .tsu_tx_active(tsu_tx_active),
      .trk_busy(trk_busy),
      .tsu_rx_result_valid(tsu_rx_result_valid),
      .tsu_rx_result_cir(tsu_rx_result_cir),
      .tsu_rx_result_entry(tsu_rx_result_entry),
      .tsu_tx_result_valid(tsu_tx_result_valid),
      .tsu_tx_result_entry(tsu_tx_result_entry),
      .trk_result_valid(trk_result_valid),
      .trk_result_entry(trk_result_entry),
      .host_readout_busy(host_readout_busy),
      .host_cir_rd_en(host_cir_rd_en),
      .host_cir_rd_group(host_cir_rd_group),
      .cir_rd_data(cir_rd_data)
  );

  host_apb_driver apb;

  // system time advances by 128 per cycle
  function automatic logic [39:0] time_at(int unsigned at_cycle);
    return time_base + {at_cycle, 7'd0};
  endfunction
  assign sys_time = time_at(cycle);

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    bus.cycle <= cycle + 1;
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  task automatic check_equal(string what, logic [127:0] got, logic [127:0] want);
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endtask

  // FIFO and interrupt model
  logic [127:0] model_fifo[$];
  bit model_overflow;
  logic [6:0] model_irq;
  logic [6:0] model_irq_enable;
  bit model_flush_next;
  bit model_spectrum_previous;
  bit model_truncated_seen;
  int unsigned model_drops;

  wire apb_done = bus.psel && bus.penable && bus.pready;

  always @(posedge clk) begin
    logic [31:0] want;
    logic [6:0] clear;
    logic [6:0] set;
    bit flush_now;
    bit drop;
    if (!rst_n) begin
      model_fifo.delete();
      model_overflow = 0;
      model_irq = 0;
      model_irq_enable = 0;
      model_flush_next = 0;
      model_spectrum_previous = 0;
    end else begin
      // irq is the OR of enabled bits, bit 5 belongs to the readout tests
      if (!model_irq_enable[5] && irq !== |(model_irq & model_irq_enable)) begin
        fail($sformatf("irq %b, expected from status %b enable %b", irq, model_irq, model_irq_enable
             ));
      end

      // reads against the state before this edge
      if (apb_done && !bus.pwrite) begin
        if (bus.paddr == A_FIFO_STATUS) begin
          want = {
            15'd0,
            model_overflow,
            6'd0,
            model_fifo.size() == FIFO_DEPTH,
            model_fifo.size() == 0,
            8'(model_fifo.size())
          };
          check_equal("FIFO_STATUS", bus.prdata, want);
        end
        if (bus.paddr >= A_FIFO_DATA0 && bus.paddr <= A_FIFO_DATA3) begin
          want = model_fifo.size() == 0 ? 32'd0 : model_fifo[0][(bus.paddr-A_FIFO_DATA0)*8+:32];
          check_equal("FIFO_DATA", bus.prdata, want);
        end
        if (bus.paddr == A_IRQ_STATUS) begin
          check_equal("IRQ_STATUS", bus.prdata & ~32'h20, {25'd0, model_irq & 7'h5F});
        end
      end

      // flush, then pop, then pushes in producer order
      flush_now = model_flush_next;
      model_flush_next = apb_done && bus.pwrite && !bus.pslverr && bus.paddr == A_SOFT_RESET
          && bus.pwdata[2];
      clear = 0;
      if (apb_done && bus.pwrite && bus.paddr == A_IRQ_STATUS) begin
        clear = bus.pwdata[6:0] & {7{bus.pstrb[0]}};
      end
      set = 0;
      if (flush_now) begin
        model_fifo.delete();
        model_overflow = 0;
      end
      if (apb_done && bus.pwrite && bus.paddr == A_FIFO_STATUS && bus.pwdata[16] && bus.pstrb[2])
      begin
        model_overflow = 0;
      end
      if (!flush_now && apb_done && !bus.pwrite && bus.paddr == A_FIFO_DATA3
          && model_fifo.size() > 0) begin
        void'(model_fifo.pop_front());
      end
      drop = 0;
      if (tsu_rx_result_valid) begin
        if (model_fifo.size() < FIFO_DEPTH) begin
          model_fifo.push_back(tsu_rx_result_entry);
          set[0] = 1;
          if (tsu_rx_result_entry[7:4] != 0) set[3] = 1;
        end else begin
          drop = 1;
          model_drops++;
        end
      end
      if (tsu_tx_result_valid) begin
        if (model_fifo.size() < FIFO_DEPTH) begin
          model_fifo.push_back(tsu_tx_result_entry);
          set[1] = 1;
          if (tsu_tx_result_entry[7:4] != 0) set[3] = 1;
        end else begin
          drop = 1;
          model_drops++;
        end
      end
      if (trk_result_valid) begin
        if (model_fifo.size() < FIFO_DEPTH) begin
          model_fifo.push_back(trk_result_entry);
          set[2] = 1;
          if (trk_result_entry[7:4] != 0) set[3] = 1;
        end else begin
          drop = 1;
          model_drops++;
        end
      end
      if (drop) begin
        model_overflow = 1;
        set[4] = 1;
      end
      if (model_spectrum_previous && !fft_spectrum_busy) set[6] = 1;
      model_spectrum_previous = fft_spectrum_busy;
      model_irq = (model_irq & ~clear) | set;
      if (apb_done && bus.pwrite && bus.paddr == A_IRQ_ENABLE && bus.pstrb[0]) begin
        model_irq_enable = bus.pwdata[6:0];
      end
    end
  end

  // pulse and command monitors
  int unsigned pulse_rx_reset[$];
  int unsigned pulse_tx_abort[$];
  int unsigned pulse_code_commit[$];
  int unsigned pulse_tb_load[$];
  int unsigned pulse_rx_tag_load[$];
  int unsigned pulse_tx_req[$];
  int unsigned pulse_trk_clear[$];
  logic [CTRL_COUNT-1:0] last_trk_clear;
  logic [32:0] last_tb_load_value;
  logic [7:0] last_rx_tag_value;
  logic [39:0] last_tx_time;
  logic [10:0] last_tx_symbols;
  logic [7:0] last_tx_tag;

  typedef struct {
    int unsigned cycle;
    int unsigned rise;
    logic kind;
    logic [2:0] ctrl;
    logic [CTRL_COUNT-1:0] mask;
    logic [7:0] poll;
    logic [7:0] reply;
    logic [7:0] final_tag;
    logic [39:0] rx1;
    logic [39:0] tx2;
    logic [39:0] rx3;
    logic [39:0] tp;
  } command_t;
  command_t commands[$];
  int unsigned command_rise;
  logic command_valid_previous;

  always @(posedge clk) begin
    command_t command;
    if (rst_n) begin
      if (host_rx_reset) pulse_rx_reset.push_back(cycle);
      if (host_tx_abort) pulse_tx_abort.push_back(cycle);
      if (host_code_commit) pulse_code_commit.push_back(cycle);
      if (host_tb_load) begin
        pulse_tb_load.push_back(cycle);
        last_tb_load_value = host_tb_load_value;
      end
      if (host_rx_tag_load) begin
        pulse_rx_tag_load.push_back(cycle);
        last_rx_tag_value = host_rx_tag_value;
      end
      if (host_tx_req) begin
        pulse_tx_req.push_back(cycle);
        last_tx_time = host_tx_time;
        last_tx_symbols = host_tx_symbols;
        last_tx_tag = host_tx_tag;
      end
      if (|host_trk_clear) begin
        pulse_trk_clear.push_back(cycle);
        last_trk_clear = host_trk_clear;
      end
      if (host_cmd_valid && !command_valid_previous) command_rise = cycle;
      if (host_cmd_valid && rng_cmd_ready) begin
        command.cycle = cycle;
        command.rise = command_rise;
        command.kind = host_cmd_type;
        command.ctrl = host_cmd_ctrl;
        command.mask = host_cmd_mask;
        command.poll = host_cmd_poll_tag;
        command.reply = host_cmd_reply_tag;
        command.final_tag = host_cmd_final_tag;
        command.rx1 = host_cmd_rx1;
        command.tx2 = host_cmd_tx2;
        command.rx3 = host_cmd_rx3;
        command.tp = host_cmd_tp;
        commands.push_back(command);
      end
      command_valid_previous = host_cmd_valid;
    end else begin
      command_valid_previous = 0;
    end
  end

  // CIR memory, stream sink
  int unsigned frame_seed;
  logic read_s1;
  logic [GROUP_W-1:0] read_group_s1;
  int unsigned read_count;
  int unsigned read_after_release;
  int ready_percent;
  int cut_beats = -1;
  int packet_data_beats;
  bit packet_cut;

  typedef struct {
    logic [63:0] data;
    logic last;
    logic [1:0] user;
  } beat_t;
  beat_t beats[$];

  // a CIR component with the corner values of rounding mixed in
  function automatic logic [23:0] cir_value(int unsigned seed, int index, int part);
    logic [23:0] corners[10] = '{
        24'h7FFFFF,
        24'h7FFF80,
        24'h7FFF7F,
        24'h800000,
        24'hFFFFFF,
        24'h000080,
        24'h00007F,
        24'hFFFF80,
        24'hFFFF7F,
        24'h000180
    };
    int unsigned hash;
    hash = (seed * 32'h9E3779B1) ^ (index * 32'h85EBCA6B) ^ (part * 32'hC2B2AE35);
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2C1B3C6D;
    hash = hash ^ (hash >> 12);
    if (index % 7 == 3) return corners[(index/7+part)%10];
    return hash[23:0];
  endfunction

  function automatic logic [15:0] rounded(logic [23:0] value);
    int full;
    full = $signed(value);
    full = (full + 128) >>> 8;
    if (full > 32767) full = 32767;
    return full[15:0];
  endfunction

  always @(posedge clk) begin
    read_s1 <= host_cir_rd_en;
    read_group_s1 <= host_cir_rd_group;
    if (host_cir_rd_en) begin
      read_count++;
      if (!host_readout_busy) read_after_release++;
    end
    for (int lane = 0; lane < 16; lane++) begin
      if (read_s1) begin
        cir_rd_data[lane*48+:24] <= cir_value(frame_seed, read_group_s1 * 16 + lane, 0);
        cir_rd_data[lane*48+24+:24] <= cir_value(frame_seed, read_group_s1 * 16 + lane, 1);
      end else begin
        cir_rd_data[lane*48+:48] <= {$urandom, $urandom};
      end
    end
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      beats.push_back('{m_axis_tdata, m_axis_tlast, m_axis_tuser});
    end
    // beats sent, and the one stalled on the bus, when the memory is cut
    if (rst_n && host_readout_busy && (fft_mem_request || fft_busy || fft_spectrum_busy || host_rx_reset) &&
        cut_beats < 0) begin
      cut_beats = beats.size() + (m_axis_tvalid && !m_axis_tready);
    end
  end

  always @(negedge clk) begin
    m_axis_tready <= ($urandom % 100) < ready_percent;
  end

  // expected beat m of a packet
  function automatic logic [63:0] cir_beat(int unsigned seed, int m);
    logic [63:0] data;
    for (int half = 0; half < 2; half++) begin
      data[half*32+:16] = rounded(cir_value(seed, 2 * m + half, 0));
      data[half*32+16+:16] = rounded(cir_value(seed, 2 * m + half, 1));
    end
    return data;
  endfunction

  // check a packet in the beat queue, return whether it was truncated
  task automatic check_packet(int unsigned seed, logic [7:0] tag, logic [3:0] status,
                              logic [4:0] scale, logic sat, output bit truncated);
    beat_t beat;
    logic [63:0] header;
    int m;
    truncated = 0;
    if (beats.size() == 0) begin
      fail("no packet");
      return;
    end
    beat = beats.pop_front();
    header = 0;
    header[7:0] = tag;
    header[11:8] = status;
    header[20:16] = scale;
    header[24] = sat;
    header[25] = seed[0];
    header[47:32] = FFT_N;
    check_equal("header", beat.data, header);
    check_equal("header tuser", beat.user, 2'b01);
    check_equal("header tlast", beat.last, 1'b0);
    m = 0;
    while (beats.size() > 0) begin
      beat = beats.pop_front();
      if (beat.user[1]) begin
        truncated = 1;
        check_equal("truncation beat", {beat.data, beat.last, beat.user}, {64'd0, 1'b1, 2'b10});
        break;
      end
      check_equal($sformatf("beat %0d", m), beat.data, cir_beat(seed, m));
      check_equal($sformatf("beat %0d tuser", m), beat.user, 2'b00);
      check_equal($sformatf("beat %0d tlast", m), beat.last, m == FFT_N / 2 - 1);
      m++;
      if (beat.last) break;
    end
    packet_data_beats = m;
    packet_cut = cut_beats >= 0;
    // the header goes out even when the cut comes before it
    if (truncated && cut_beats >= 0 && m + 1 != ((cut_beats > 0) ? cut_beats : 1)) begin
      fail($sformatf(
           "%0d beats before the truncation beat, %0d sent or stalled at the request",
           m + 1,
           cut_beats
           ));
    end
    cut_beats = -1;
    if (!truncated && m != FFT_N / 2) fail($sformatf("packet of %0d data beats", m));
  endtask

  // stimulus helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge bus.clk);
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] want, string what = "");
    logic [31:0] data;
    apb.read(addr, data);
    if (apb.last_error) fail($sformatf("read of 0x%03h: pslverr", addr));
    check_equal($sformatf("read 0x%03h %s", addr, what), data, want);
  endtask

  task automatic write_expect(logic [11:0] addr, logic [31:0] data, bit error,
                              logic [3:0] strobe = 4'hF);
    apb.write(addr, data, strobe);
    if (apb.last_error !== error) begin
      fail($sformatf("write of 0x%03h: pslverr %b, expected %b", addr, apb.last_error, error));
    end
  endtask

  // one-cycle result pushes, driven on a falling edge
  bit push_errors = 1;
  task automatic push(bit rx, bit tx, bit trk, output logic [127:0] entries[3]);
    for (int k = 0; k < 3; k++) begin
      entries[k] = {$urandom, $urandom, $urandom, $urandom};
      entries[k][3:0] = 4'(k + 1);
      entries[k][7:4] = (push_errors && $urandom % 4 == 0) ? 4'($urandom % 12 + 1) : 4'd0;
    end
    tsu_rx_result_valid = rx;
    tsu_rx_result_cir = 1'b0;
    tsu_rx_result_entry = entries[0];
    tsu_tx_result_valid = tx;
    tsu_tx_result_entry = entries[1];
    trk_result_valid = trk;
    trk_result_entry = entries[2];
  endtask

  task automatic push_idle();
    tsu_rx_result_valid = 1'b0;
    tsu_rx_result_cir = 1'b0;
    tsu_tx_result_valid = 1'b0;
    trk_result_valid = 1'b0;
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    apb.idle();
    push_idle();
    repeat (length) begin
      @(negedge bus.clk);
      #1;
      if (bus.pready !== 1'b0) fail("pready high in reset");
      if (m_axis_tvalid !== 1'b0) fail("tvalid high in reset");
    end
  endtask

  task automatic status_idle();
    acq_state = 0;
    acq_busy = 0;
    fft_busy = 0;
    fft_spectrum_busy = 0;
    fft_mem_request = 0;
    fpd_busy = 0;
    tsu_tx_pending = 0;
    tsu_tx_active = 0;
    trk_busy = 0;
  endtask

  `include "host_tests.svh"

  initial begin
    string name;
    apb = new(bus);
    errors = 0;
    cycle = 0;
    bus.cycle = 0;
    time_base = 40'h12_FFFF_0000;
    fe_nco_word = 28'h8ABCDEF;
    fpd_peak_mag = 16'hC35A;
    fpd_peak_index = LOG2N'(FFT_N - 3);
    fft_cir_scale = 0;
    fft_cir_sat = 0;
    ready_percent = 100;
    frame_seed = 1;
    status_idle();
    push_idle();
    apb.idle();
    // a falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    @(negedge bus.clk);
    apply_reset(4);
    run_all();
    wait_cycles(5);
    if (errors == 0) begin
      $display("PASS tb_host");
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL tb_host: %0d errors", errors);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_host: time-out");
    $fatal(1);
  end
endmodule
