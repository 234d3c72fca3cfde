// Protocol and invariant assertions of the angle-of-arrival host, bound to sfu_aoa_host

module sfu_aoa_host_checker #(
    parameter FFT_N = 1024,
    parameter FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    input logic cfg_rx_enable,
    input logic aoa_acq_busy,
    input logic aoa_result_push,
    input logic [319:0] aoa_result_entry,
    input logic aoa_cal_done,

    input logic [FFT_N/2-1:0] host_code,
    input logic [65*16-1:0] cfg_table,
    input logic [164:0] cfg_fields,
    input logic [15:0] cfg_offset,
    input logic [7:0] host_tag,
    input logic [4:0] host_pulses,
    input logic host_fifo_flush,

    input logic [7:0] fifo_level,
    input logic fifo_empty,
    input logic fifo_full,
    input logic [319:0] fifo_head,
    input logic [15:0] fifo_drops
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_aoa_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam logic [11:0] CODE_END = 12'(AOA_REG_CODE_BASE + 4 * (FFT_N / 64));
  localparam logic [11:0] TABLE_END = 12'(AOA_REG_TABLE_BASE + 4 * 65);

  // expected pslverr of an access, from the register map
  function automatic logic refused(logic [9:0] word_addr, logic write, logic guard);
    logic [11:0] word;
    logic read_only;
    logic code;
    logic writable;
    word = {word_addr, 2'b00};
    read_only = word inside {AOA_REG_ID, AOA_REG_CONFIG_INFO, AOA_REG_STATUS, AOA_REG_CAL_STATUS,
        AOA_REG_TIME_SNAP_LO, AOA_REG_TIME_SNAP_HI, AOA_REG_FIFO_STATUS} ||
        (word >= AOA_REG_FIFO_DATA0 && word <= AOA_REG_FIFO_DATA9);
    code = word >= AOA_REG_CODE_BASE && word < CODE_END;
    writable = word inside {AOA_REG_CTRL, AOA_REG_SOFT_RESET, AOA_REG_IRQ_STATUS,
        AOA_REG_IRQ_ENABLE, AOA_REG_FE_CFG, AOA_REG_ACQ_CFG0, AOA_REG_ACQ_CFG1, AOA_REG_ANGLE_CFG,
        AOA_REG_SPAN, AOA_REG_OFFSET, AOA_REG_TAG, AOA_REG_CAL_CFG, AOA_REG_CAL_CTRL,
        AOA_REG_TIME_LOAD_LO, AOA_REG_TIME_LOAD_HI, AOA_REG_TIME_LOAD} ||
        (word >= AOA_REG_TABLE_BASE && word < TABLE_END);
    if (!read_only && !code && !writable) return 1'b1;
    if (write && read_only) return 1'b1;
    return write && code && guard;
  endfunction

  wire apb_done = psel && penable && pready;
  wire pop = apb_done && !pwrite && {paddr[11:2], 2'b00} == AOA_REG_FIFO_DATA9;

  // no transfer in reset
  // A start from random register values sees no edge on the reset when it
  // starts low, so the registers behind it clear only at the first clock.
  // We check from the second clock of a reset on.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready)
  else $error("aoa host: pready high in reset");

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> pready)
  else $error("aoa host: pready low after the reset");

  // APB requester rules the unit relies on
  a_apb_enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("aoa host: penable without psel");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("aoa host: APB setup phase not followed by access");

  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("aoa host: APB request changed before it completed");

  // pslverr exactly where the register map refuses the access
  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> apb_done)
  else $error("aoa host: pslverr outside a completing access");

  a_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> pslverr == refused(
      paddr[11:2], pwrite, cfg_rx_enable || aoa_acq_busy
  ))
  else $error("aoa host: pslverr %b for 0x%03h, write %b", pslverr, paddr, pwrite);

  // the code guard: RX_ENABLE or a frame in flight, in STATUS as in pslverr, and the code
  // changes only at the edge after a cycle without it
  a_status_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pwrite && {paddr[11:2], 2'b00} == AOA_REG_STATUS |->
      prdata[AOA_STATUS_CODE_GUARD_BIT] == (cfg_rx_enable || aoa_acq_busy) &&
      prdata[AOA_STATUS_IN_FLIGHT_BIT] == aoa_acq_busy)
  else $error("aoa host: STATUS 0x%08h with RX_ENABLE %b, busy %b", $sampled(prdata),
              $sampled(cfg_rx_enable), $sampled(aoa_acq_busy));

  a_code_changes_unguarded :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(host_code) |->
      !$past(cfg_rx_enable || aoa_acq_busy))
  else $error("aoa host: the code changed after a cycle under the guard");

  // a refused access changes nothing and requests nothing
  a_refusal_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=> $stable(
      host_code
  ) && $stable(
      cfg_table
  ) && $stable(
      cfg_fields
  ) && host_pulses == 5'd0)
  else $error("aoa host: a refused access changed a register");

  a_refusal_keeps_offset :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !aoa_cal_done |=> $stable(
      cfg_offset
  ))
  else $error("aoa host: a refused access changed OFFSET");

  a_refusal_keeps_tag :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !aoa_result_push |=> $stable(
      host_tag
  ))
  else $error("aoa host: a refused access changed TAG");

  // FIFO flags follow the level
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= FIFO_DEPTH)
  else $error("aoa host: FIFO level above its depth");

  a_fifo_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_empty == (fifo_level == 0) && fifo_full == (fifo_level == FIFO_DEPTH))
  else $error("aoa host: FIFO flags disagree with the level");

  // drop count only rises between flushes
  a_drops_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !host_fifo_flush |=> fifo_drops >= $past(
      fifo_drops
  ))
  else $error("aoa host: drop count fell without a flush");

  a_drops_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) host_fifo_flush |=> fifo_drops == 16'd0)
  else $error("aoa host: drop count kept over a flush");

  // Shadow FIFO from the ports: the flush acts first, then the pop, then the
  // push, which is kept while a slot is free. Its head, level and drops must
  // match the unit's in every cycle.
  logic [319:0] shadow[FIFO_DEPTH];
  int shadow_first;
  int shadow_count;
  int shadow_drops;

  always @(posedge clk or negedge rst_n) begin
    int first;
    int count;
    int drops;
    logic [319:0] entry;
    if (!rst_n) begin
      shadow_first <= 0;
      shadow_count <= 0;
      shadow_drops <= 0;
    end else begin
      first = shadow_first;
      count = shadow_count;
      drops = shadow_drops;
      if (host_fifo_flush) begin
        count = 0;
        drops = 0;
      end else if (pop && count > 0) begin
        first = (first + 1) % FIFO_DEPTH;
        count--;
      end
      if (aoa_result_push) begin
        entry = aoa_result_entry;
        entry[15:8] = host_tag;
        if (count < FIFO_DEPTH) begin
          shadow[(first+count)%FIFO_DEPTH] <= entry;
          count++;
        end else if (drops < 65535) begin
          drops++;
        end
      end
      shadow_first <= first;
      shadow_count <= count;
      shadow_drops <= drops;
    end
  end

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_head == (shadow_count == 0 ? 320'd0 : shadow[shadow_first]))
  else $error("aoa host: FIFO head is not the oldest kept entry");

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_level) == shadow_count)
  else $error("aoa host: FIFO level %0d, %0d entries kept", fifo_level, shadow_count);

  a_no_push_lost :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_drops) == shadow_drops)
  else $error("aoa host: %0d drops counted, %0d pushes dropped", fifo_drops, shadow_drops);

endmodule

bind sfu_aoa_host sfu_aoa_host_checker #(
    .FFT_N(FFT_N),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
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
    .aoa_result_push(aoa_result_push),
    .aoa_result_entry(aoa_result_entry),
    .aoa_cal_done(aoa_cal_done),
    .host_code(host_code),
    .cfg_table(cfg_table),
    .cfg_fields({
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
      cfg_cal_expect,
      cfg_cal_frames,
      host_tb_load_value,
      u_regs.aoa_host_irq_enable
    }),
    .cfg_offset(cfg_offset),
    .host_tag(host_tag),
    .host_pulses({host_rx_reset, host_fifo_flush, host_cal_start, host_cal_abort, host_tb_load}),
    .host_fifo_flush(host_fifo_flush),
    .fifo_level(8'(u_fifo.aoa_host_fifo_level)),
    .fifo_empty(u_fifo.aoa_host_fifo_empty),
    .fifo_full(u_fifo.aoa_host_fifo_full),
    .fifo_head(u_fifo.aoa_host_fifo_head),
    .fifo_drops(u_fifo.aoa_host_fifo_drops)
);
