// CIR readout on the AXI4-Stream port.
// An RX result whose CIR sits in the engine memory queues a packet in a
// one-deep start slot, and the packet starts once the previous one has left
// the beat source. We send the header, then read one group of 16 samples at
// a time into a beat buffer, round them to 16 bits and shift out eight beats
// per group through a skid buffer, so TREADY never reaches the buffer logic.
// A memory request, a busy engine, a code spectrum run or a receive-path
// reset, while the packet still needs the memory, ends it with a truncation
// beat.

module sfu_host_readout #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    cfg_cir_capture,
    host_rx_reset,

    tsu_rx_result_valid,
    tsu_rx_result_cir,
    tsu_rx_result_tag,
    tsu_rx_result_status,
    fft_cir_scale,
    fft_cir_sat,
    tsu_rx_result_acc_sat,

    fft_mem_request,
    fft_busy,
    fft_spectrum_busy,
    fpd_busy,
    host_readout_busy,
    host_cir_rd_en,
    host_cir_rd_group,
    cir_rd_data,

    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tuser,

    host_rdo_active,
    host_rdo_truncated
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_regs.vh"
  `include "sfu_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  input wire cfg_cir_capture;
  input wire host_rx_reset;

  // packet start
  input wire tsu_rx_result_valid;
  input wire tsu_rx_result_cir;
  input wire [TAG_W-1:0] tsu_rx_result_tag;
  input wire [RES_STATUS_W-1:0] tsu_rx_result_status;
  input wire [CIR_SCALE_W-1:0] fft_cir_scale;
  input wire fft_cir_sat;
  input wire tsu_rx_result_acc_sat;

  // memory
  input wire fft_mem_request;
  input wire fft_busy;
  input wire fft_spectrum_busy;
  input wire fpd_busy;
  output wire host_readout_busy;
  output wire host_cir_rd_en;
  output wire [GROUP_W-1:0] host_cir_rd_group;
  input wire [BANKS*CIR_WORD_W-1:0] cir_rd_data;

  // stream
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [AXIS_DATA_W-1:0] m_axis_tdata;
  output reg m_axis_tlast;
  output reg [AXIS_USER_W-1:0] m_axis_tuser;

  // status
  output wire host_rdo_active;
  output wire host_rdo_truncated;

  localparam BUFFER_W = BEATS_PER_GROUP * AXIS_DATA_W;
  localparam integer LAST_GROUP_VALUE = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_VALUE[GROUP_W-1:0];
  localparam integer FULL_BUFFER_VALUE = BEATS_PER_GROUP;
  localparam [BEAT_COUNT_W-1:0] FULL_BUFFER = FULL_BUFFER_VALUE[BEAT_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] ONE_BEAT = 1;
  localparam integer FFT_N_VALUE = FFT_N;
  localparam [15:0] HEADER_N = FFT_N_VALUE[15:0];
  localparam [AXIS_USER_W-1:0] USER_HEADER = 2'b01;
  localparam [AXIS_USER_W-1:0] USER_DATA = 2'b00;
  localparam [AXIS_USER_W-1:0] USER_TRUNC = 2'b10;

  // start slot
  reg host_rdo_next_valid;
  reg host_rdo_next_trunc;
  reg [TAG_W-1:0] host_rdo_next_tag;
  reg [RES_STATUS_W-1:0] host_rdo_next_status;
  reg [CIR_SCALE_W-1:0] host_rdo_next_scale;
  reg host_rdo_next_sat;
  reg host_rdo_next_acc_sat;

  // active packet
  reg host_rdo_claim;
  reg host_rdo_valid;
  reg host_rdo_header;
  reg host_rdo_trunc;
  reg host_rdo_reads_done;
  reg [GROUP_W-1:0] host_rdo_group;
  reg [TAG_W-1:0] host_rdo_tag;
  reg [RES_STATUS_W-1:0] host_rdo_status;
  reg [CIR_SCALE_W-1:0] host_rdo_scale;
  reg host_rdo_sat;
  reg host_rdo_acc_sat;

  // reads in flight and beat buffer
  reg host_rdo_read_s1;
  reg host_rdo_read_s2;
  reg [BEAT_COUNT_W-1:0] host_rdo_buffer_count;
  reg host_rdo_buffer_last;
  reg [BUFFER_W-1:0] host_rdo_buffer;

  // skid buffer
  reg host_rdo_skid_valid;
  reg [AXIS_DATA_W-1:0] host_rdo_skid_data;
  reg host_rdo_skid_last;
  reg [AXIS_USER_W-1:0] host_rdo_skid_user;

  wire host_rdo_start;
  wire host_rdo_promote;
  wire host_rdo_next_load;
  wire host_rdo_request;
  wire host_rdo_active_needs_memory;
  wire host_rdo_next_needs_memory;
  wire host_rdo_cut_active;
  wire host_rdo_cut_next;
  wire host_rdo_read_issue;
  wire host_rdo_capture;
  wire host_rdo_source_ready;
  wire host_rdo_send_header;
  wire host_rdo_send_data;
  wire host_rdo_send_trunc;
  wire host_rdo_push;
  wire host_rdo_data_last;
  wire host_rdo_skid_replace;
  wire host_rdo_out_ready;
  wire host_rdo_done;
  wire [AXIS_DATA_W-1:0] host_rdo_header_data;
  reg [AXIS_DATA_W-1:0] host_rdo_push_data;
  reg host_rdo_push_last;
  reg [AXIS_USER_W-1:0] host_rdo_push_user;
  wire [AXIS_DATA_W-1:0] host_rdo_skid_data_eff;
  wire host_rdo_skid_last_eff;
  wire [AXIS_USER_W-1:0] host_rdo_skid_user_eff;
  wire [BUFFER_W-1:0] host_rdo_rounded;

  // 24-bit CIR component to its top 16 bits, round half up, saturate
  function [CIR_OUT_W-1:0] host_rdo_round;
    input [CIR_W-1:0] value;
    begin
      if (value[CIR_W-1:CIR_W-CIR_OUT_W-1] == {1'b0, {CIR_OUT_W{1'b1}}}) begin
        host_rdo_round = {1'b0, {(CIR_OUT_W - 1) {1'b1}}};
      end else begin
        host_rdo_round = value[CIR_W-1:CIR_W-CIR_OUT_W] +
            {{(CIR_OUT_W - 1) {1'b0}}, value[CIR_W-CIR_OUT_W-1]};
      end
    end
  endfunction

  // memory ownership
  // A busy engine means it already owns the memory, so we cut the packet as
  // for a request. The hand-over claim below keeps this from happening,
  // except when capture is switched on after the detector has finished.
  // A code spectrum run, pending or running, computes in place in the same
  // banks and does not wait for us, so it cuts the packet too. The code
  // guard keeps a commit out while we hold or may take the memory; this
  // only matters for a packet whose frame had no claim.
  assign host_rdo_request = fft_mem_request | fft_busy | fft_spectrum_busy | host_rx_reset;
  assign host_rdo_active_needs_memory = host_rdo_valid & ~host_rdo_trunc &
      (~host_rdo_reads_done | host_rdo_read_s1 | host_rdo_read_s2);
  assign host_rdo_next_needs_memory = host_rdo_next_valid & ~host_rdo_next_trunc;
  assign host_readout_busy = host_rdo_active_needs_memory | host_rdo_next_needs_memory |
      host_rdo_claim;
  assign host_rdo_cut_active = host_rdo_active_needs_memory & host_rdo_request;
  assign host_rdo_cut_next = host_rdo_next_needs_memory & host_rdo_request;

  // hand-over claim
  // The detector releases the memory a few cycles before its RX result can
  // start a packet. We hold the memory from the detector's run until that
  // result, so the engine cannot start the next frame in between and
  // overwrite the CIR that the packet is about to read. The claim is also
  // part of host_rdo_active, so the code guard and STATUS[7] cover those
  // cycles, in which no other unit is busy with the frame. Only the result
  // that carries a CIR is the detector's frame; the error result of a later
  // frame that acquisition gave up can come first and must not end it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdo_claim <= 1'b0;
    end else if ((tsu_rx_result_valid & tsu_rx_result_cir) | host_rx_reset | ~cfg_cir_capture) begin
      host_rdo_claim <= 1'b0;
    end else if (fpd_busy) begin
      host_rdo_claim <= 1'b1;
    end
  end

  // start slot load and promotion
  assign host_rdo_start = tsu_rx_result_valid & tsu_rx_result_cir & cfg_cir_capture;
  assign host_rdo_promote = host_rdo_next_valid & ~host_rdo_valid;
  assign host_rdo_next_load = host_rdo_start & (~host_rdo_next_valid | host_rdo_promote);
  assign host_rdo_truncated = host_rdo_cut_active | host_rdo_cut_next |
      (host_rdo_next_load & host_rdo_request);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdo_next_valid <= 1'b0;
      host_rdo_next_trunc <= 1'b0;
      host_rdo_next_tag <= {TAG_W{1'b0}};
      host_rdo_next_status <= {RES_STATUS_W{1'b0}};
      host_rdo_next_scale <= {CIR_SCALE_W{1'b0}};
      host_rdo_next_sat <= 1'b0;
      host_rdo_next_acc_sat <= 1'b0;
    end else if (host_rdo_next_load) begin
      host_rdo_next_valid <= 1'b1;
      host_rdo_next_trunc <= host_rdo_request;
      host_rdo_next_tag <= tsu_rx_result_tag;
      host_rdo_next_status <= tsu_rx_result_status;
      host_rdo_next_scale <= fft_cir_scale;
      host_rdo_next_sat <= fft_cir_sat;
      host_rdo_next_acc_sat <= tsu_rx_result_acc_sat;
    end else if (host_rdo_promote) begin
      host_rdo_next_valid <= 1'b0;
      host_rdo_next_trunc <= 1'b0;
    end else if (host_rdo_cut_next) begin
      host_rdo_next_trunc <= 1'b1;
    end
  end

  // memory reads, one group in flight at a time
  assign host_rdo_read_issue = host_rdo_valid & ~host_rdo_trunc & ~host_rdo_reads_done &
      ~host_rdo_read_s1 & ~host_rdo_read_s2 & (host_rdo_buffer_count == {BEAT_COUNT_W{1'b0}}) &
      ~host_rdo_request;
  assign host_cir_rd_en = host_rdo_read_issue;
  assign host_cir_rd_group = host_rdo_group;
  assign host_rdo_capture = host_rdo_read_s2 & ~host_rdo_cut_active;

  // beat source
  assign host_rdo_source_ready = ~host_rdo_skid_valid;
  assign host_rdo_send_header = host_rdo_source_ready & host_rdo_valid & host_rdo_header;
  assign host_rdo_send_data = host_rdo_source_ready & host_rdo_valid & ~host_rdo_header &
      (host_rdo_buffer_count != {BEAT_COUNT_W{1'b0}}) & ~host_rdo_cut_active;
  assign host_rdo_send_trunc = host_rdo_source_ready & host_rdo_valid & ~host_rdo_header &
      host_rdo_trunc & (host_rdo_buffer_count == {BEAT_COUNT_W{1'b0}});
  assign host_rdo_push = host_rdo_send_header | host_rdo_send_data | host_rdo_send_trunc;
  assign host_rdo_data_last = host_rdo_buffer_last & (host_rdo_buffer_count == ONE_BEAT);

  // A data beat of the cut packet still waiting in the skid buffer has not
  // been sent, so we turn it into the truncation beat.
  assign host_rdo_skid_replace = host_rdo_cut_active & host_rdo_skid_valid & ~host_rdo_header &
      ~host_rdo_skid_user[AXIS_USER_HEADER_BIT];

  assign host_rdo_done = (host_rdo_send_data & host_rdo_data_last) | host_rdo_send_trunc |
      host_rdo_skid_replace;

  assign host_rdo_header_data = {
    16'd0,
    HEADER_N,
    6'd0,
    host_rdo_acc_sat,
    host_rdo_sat,
    3'd0,
    host_rdo_scale,
    4'd0,
    host_rdo_status,
    host_rdo_tag
  };

  always @(*) begin
    if (host_rdo_send_header) begin
      host_rdo_push_data = host_rdo_header_data;
      host_rdo_push_last = 1'b0;
      host_rdo_push_user = USER_HEADER;
    end else if (host_rdo_send_data) begin
      host_rdo_push_data = host_rdo_buffer[AXIS_DATA_W-1:0];
      host_rdo_push_last = host_rdo_data_last;
      host_rdo_push_user = USER_DATA;
    end else begin
      host_rdo_push_data = {AXIS_DATA_W{1'b0}};
      host_rdo_push_last = 1'b1;
      host_rdo_push_user = USER_TRUNC;
    end
  end

  // rounding of a returned group
  genvar lane;
  generate
    for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_lane
      assign host_rdo_rounded[lane*32+:CIR_OUT_W] = host_rdo_round(
          cir_rd_data[lane*CIR_WORD_W+:CIR_W]
      );
      assign host_rdo_rounded[lane*32+CIR_OUT_W+:CIR_OUT_W] = host_rdo_round(
          cir_rd_data[lane*CIR_WORD_W+CIR_W+:CIR_W]
      );
    end
  endgenerate

  // packet control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdo_valid <= 1'b0;
      host_rdo_header <= 1'b0;
      host_rdo_trunc <= 1'b0;
      host_rdo_reads_done <= 1'b0;
      host_rdo_group <= {GROUP_W{1'b0}};
      host_rdo_tag <= {TAG_W{1'b0}};
      host_rdo_status <= {RES_STATUS_W{1'b0}};
      host_rdo_scale <= {CIR_SCALE_W{1'b0}};
      host_rdo_sat <= 1'b0;
      host_rdo_acc_sat <= 1'b0;
    end else if (host_rdo_promote) begin
      host_rdo_valid <= 1'b1;
      host_rdo_header <= 1'b1;
      host_rdo_trunc <= host_rdo_next_trunc | host_rdo_cut_next;
      host_rdo_reads_done <= 1'b0;
      host_rdo_group <= {GROUP_W{1'b0}};
      host_rdo_tag <= host_rdo_next_tag;
      host_rdo_status <= host_rdo_next_status;
      host_rdo_scale <= host_rdo_next_scale;
      host_rdo_sat <= host_rdo_next_sat;
      host_rdo_acc_sat <= host_rdo_next_acc_sat;
    end else begin
      if (host_rdo_send_header) begin
        host_rdo_header <= 1'b0;
      end
      if (host_rdo_done) begin
        host_rdo_valid <= 1'b0;
        host_rdo_trunc <= 1'b0;
      end else if (host_rdo_cut_active) begin
        host_rdo_trunc <= 1'b1;
      end
      if (host_rdo_read_issue) begin
        host_rdo_group <= host_rdo_group + 1'b1;
        if (host_rdo_group == LAST_GROUP) begin
          host_rdo_reads_done <= 1'b1;
        end
      end
    end
  end

  // read pipeline and beat buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdo_read_s1 <= 1'b0;
      host_rdo_read_s2 <= 1'b0;
      host_rdo_buffer_count <= {BEAT_COUNT_W{1'b0}};
      host_rdo_buffer_last <= 1'b0;
    end else begin
      host_rdo_read_s1 <= host_rdo_read_issue;
      host_rdo_read_s2 <= host_rdo_read_s1 & ~host_rdo_cut_active;
      if (host_rdo_cut_active) begin
        host_rdo_buffer_count <= {BEAT_COUNT_W{1'b0}};
        host_rdo_buffer_last  <= 1'b0;
      end else if (host_rdo_capture) begin
        host_rdo_buffer_count <= FULL_BUFFER;
        host_rdo_buffer_last  <= host_rdo_reads_done;
      end else if (host_rdo_send_data) begin
        host_rdo_buffer_count <= host_rdo_buffer_count - 1'b1;
      end
    end
  end

  // buffer contents are data and need no reset
  always @(posedge clk) begin
    if (host_rdo_capture) begin
      host_rdo_buffer <= host_rdo_rounded;
    end else if (host_rdo_send_data) begin
      host_rdo_buffer <= {{AXIS_DATA_W{1'b0}}, host_rdo_buffer[BUFFER_W-1:AXIS_DATA_W]};
    end
  end

  // skid buffer and stream register
  assign host_rdo_out_ready = ~m_axis_tvalid | m_axis_tready;
  assign host_rdo_skid_data_eff = host_rdo_skid_replace ? {AXIS_DATA_W{1'b0}} : host_rdo_skid_data;
  assign host_rdo_skid_last_eff = host_rdo_skid_replace | host_rdo_skid_last;
  assign host_rdo_skid_user_eff = host_rdo_skid_replace ? USER_TRUNC : host_rdo_skid_user;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= {AXIS_DATA_W{1'b0}};
      m_axis_tlast <= 1'b0;
      m_axis_tuser <= {AXIS_USER_W{1'b0}};
      host_rdo_skid_valid <= 1'b0;
      host_rdo_skid_data <= {AXIS_DATA_W{1'b0}};
      host_rdo_skid_last <= 1'b0;
      host_rdo_skid_user <= {AXIS_USER_W{1'b0}};
    end else if (host_rdo_out_ready) begin
      if (host_rdo_skid_valid) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata <= host_rdo_skid_data_eff;
        m_axis_tlast <= host_rdo_skid_last_eff;
        m_axis_tuser <= host_rdo_skid_user_eff;
        host_rdo_skid_valid <= 1'b0;
      end else begin
        m_axis_tvalid <= host_rdo_push;
        m_axis_tdata  <= host_rdo_push_data;
        m_axis_tlast  <= host_rdo_push_last;
        m_axis_tuser  <= host_rdo_push_user;
      end
    end else if (host_rdo_push) begin
      host_rdo_skid_valid <= 1'b1;
      host_rdo_skid_data  <= host_rdo_push_data;
      host_rdo_skid_last  <= host_rdo_push_last;
      host_rdo_skid_user  <= host_rdo_push_user;
    end else if (host_rdo_skid_replace) begin
      host_rdo_skid_data <= host_rdo_skid_data_eff;
      host_rdo_skid_last <= host_rdo_skid_last_eff;
      host_rdo_skid_user <= host_rdo_skid_user_eff;
    end
  end

  // registers only, as the code guard and STATUS[7] meet it in the access cycle
  assign host_rdo_active = host_rdo_claim | host_rdo_next_valid | host_rdo_valid |
      host_rdo_skid_valid | m_axis_tvalid;

endmodule
