// Result FIFO of the angle-of-arrival host interface.
// Each push writes its entry into the slot under the write pointer and is
// kept when the FIFO has room after this cycle's flush and pop, otherwise it
// is dropped and counted. The head entry, the level and the flags are
// registers of their own, so the FIFO window reaches prdata without a
// pointer mux, and a pop only enables the head's load late in the cycle.

module sfu_aoa_host_fifo #(
    parameter FFT_N = 1024,
    parameter WINDOW = 32,
    parameter FIFO_DEPTH = 8
) (
    clk,
    rst_n,

    aoa_result_push,
    aoa_result_entry,
    host_tag,
    aoa_host_fifo_pop,
    host_fifo_flush,

    aoa_host_select,
    aoa_host_fifo_rdata,

    aoa_host_fifo_accept,
    aoa_host_fifo_accept_error,
    aoa_host_fifo_drop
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

  // The tag field comes from the host's own counter in the push cycle, so
  // the angle unit's copy of it is not read.
  input wire aoa_result_push;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AOA_ENTRY_W-1:0] aoa_result_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TAG_W-1:0] host_tag;
  input wire aoa_host_fifo_pop;
  input wire host_fifo_flush;

  // only the FIFO window of the select is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AOA_SELECTS-1:0] aoa_host_select;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [AOA_APB_DATA_W-1:0] aoa_host_fifo_rdata;

  output wire aoa_host_fifo_accept;
  output wire aoa_host_fifo_accept_error;
  output wire aoa_host_fifo_drop;

  localparam PTR_W = $clog2(FIFO_DEPTH);
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam integer LAST_SLOT_VALUE = FIFO_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_VALUE[PTR_W-1:0];
  localparam [LEVEL_W-1:0] ALMOST_FULL = LAST_SLOT_VALUE[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam WINDOW_WORDS = AOA_ENTRY_WORDS + 1;

  reg [AOA_ENTRY_W-1:0] aoa_host_fifo_mem[0:FIFO_DEPTH-1];
  reg [AOA_ENTRY_W-1:0] aoa_host_fifo_head;
  reg [PTR_W-1:0] aoa_host_fifo_wr_ptr;
  reg [PTR_W-1:0] aoa_host_fifo_next_ptr;
  reg [LEVEL_W-1:0] aoa_host_fifo_level;
  reg aoa_host_fifo_empty;
  reg aoa_host_fifo_full;
  reg [AOA_FIFO_STATUS_DROPS_W-1:0] aoa_host_fifo_drops;

  reg [AOA_ENTRY_W-1:0] aoa_host_fifo_entry;
  wire [AOA_ENTRY_W-1:0] aoa_host_fifo_fill;
  wire [PTR_W-1:0] aoa_host_fifo_wr_step;
  wire [PTR_W-1:0] aoa_host_fifo_next_step;
  wire aoa_host_fifo_pop_taken;
  wire aoa_host_fifo_pop_allowed;
  wire aoa_host_fifo_several;
  wire [LEVEL_W-1:0] aoa_host_fifo_level_up;
  wire [LEVEL_W-1:0] aoa_host_fifo_level_down;
  wire [AOA_ENTRY_W-1:0] aoa_host_fifo_head_next;
  wire aoa_host_fifo_head_load;
  reg [LEVEL_W-1:0] aoa_host_fifo_level_next;
  reg aoa_host_fifo_empty_next;
  reg aoa_host_fifo_full_next;
  reg [AOA_APB_DATA_W-1:0] aoa_host_fifo_status;
  wire [WINDOW_WORDS*AOA_APB_DATA_W-1:0] aoa_host_fifo_image;

  genvar slot;

  // next slot, wrapping at the depth
  function [PTR_W-1:0] ptr_step;
    input [PTR_W-1:0] ptr;
    begin
      ptr_step = (ptr == LAST_SLOT) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // entry with the tag of this cycle
  always @(*) begin
    aoa_host_fifo_entry = aoa_result_entry;
    aoa_host_fifo_entry[AOA_ENTRY_TAG_LSB+:TAG_W] = host_tag;
  end

  // acceptance
  // The pop comes from psel and penable late in the cycle, so it only enters
  // the last gates of the acceptance, the level and the head's load enable.
  assign aoa_host_fifo_pop_allowed = ~aoa_host_fifo_empty & ~host_fifo_flush;
  assign aoa_host_fifo_pop_taken = aoa_host_fifo_pop & aoa_host_fifo_pop_allowed;
  assign aoa_host_fifo_accept = aoa_result_push &
      (host_fifo_flush | ~aoa_host_fifo_full | aoa_host_fifo_pop);
  assign aoa_host_fifo_drop = aoa_result_push & aoa_host_fifo_full & ~host_fifo_flush &
      ~aoa_host_fifo_pop;
  assign aoa_host_fifo_accept_error = aoa_host_fifo_accept &
      (aoa_result_entry[AOA_ENTRY_STATUS_LSB+:RES_STATUS_W] != AOA_ST_OK);

  // level and flags
  assign aoa_host_fifo_level_up = aoa_host_fifo_level + 1'b1;
  assign aoa_host_fifo_level_down = aoa_host_fifo_level - 1'b1;
  assign aoa_host_fifo_several = (aoa_host_fifo_level > LEVEL_ONE);

  always @(*) begin
    aoa_host_fifo_level_next = aoa_host_fifo_level;
    aoa_host_fifo_empty_next = aoa_host_fifo_empty;
    aoa_host_fifo_full_next  = aoa_host_fifo_full;
    if (host_fifo_flush) begin
      aoa_host_fifo_level_next = aoa_result_push ? LEVEL_ONE : {LEVEL_W{1'b0}};
      aoa_host_fifo_empty_next = ~aoa_result_push;
      aoa_host_fifo_full_next  = 1'b0;
    end else if (aoa_host_fifo_accept && !aoa_host_fifo_pop_taken) begin
      aoa_host_fifo_level_next = aoa_host_fifo_level_up;
      aoa_host_fifo_empty_next = 1'b0;
      aoa_host_fifo_full_next  = (aoa_host_fifo_level == ALMOST_FULL);
    end else if (aoa_host_fifo_pop_taken && !aoa_host_fifo_accept) begin
      aoa_host_fifo_level_next = aoa_host_fifo_level_down;
      aoa_host_fifo_empty_next = ~aoa_host_fifo_several;
      aoa_host_fifo_full_next  = 1'b0;
    end
  end

  // pointers
  // After a flush the read side starts at the write pointer, so the slot
  // behind the head is the one after it.
  assign aoa_host_fifo_wr_step   = ptr_step(aoa_host_fifo_wr_ptr);
  assign aoa_host_fifo_next_step = ptr_step(aoa_host_fifo_next_ptr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_fifo_wr_ptr <= {PTR_W{1'b0}};
      aoa_host_fifo_next_ptr <= ptr_step({PTR_W{1'b0}});
      aoa_host_fifo_level <= {LEVEL_W{1'b0}};
      aoa_host_fifo_empty <= 1'b1;
      aoa_host_fifo_full <= 1'b0;
    end else begin
      if (aoa_host_fifo_accept) begin
        aoa_host_fifo_wr_ptr <= aoa_host_fifo_wr_step;
      end
      if (host_fifo_flush) begin
        aoa_host_fifo_next_ptr <= aoa_host_fifo_wr_step;
      end else if (aoa_host_fifo_pop_taken) begin
        aoa_host_fifo_next_ptr <= aoa_host_fifo_next_step;
      end
      aoa_host_fifo_level <= aoa_host_fifo_level_next;
      aoa_host_fifo_empty <= aoa_host_fifo_empty_next;
      aoa_host_fifo_full  <= aoa_host_fifo_full_next;
    end
  end

  // drop count, saturating, cleared by the flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_fifo_drops <= {AOA_FIFO_STATUS_DROPS_W{1'b0}};
    end else if (host_fifo_flush) begin
      aoa_host_fifo_drops <= {AOA_FIFO_STATUS_DROPS_W{1'b0}};
    end else if (aoa_host_fifo_drop && !(&aoa_host_fifo_drops)) begin
      aoa_host_fifo_drops <= aoa_host_fifo_drops + 1'b1;
    end
  end

  // entry storage, data only
  // Every push writes the slot under the write pointer, kept or not, so the
  // slot enables never wait for the pop. A dropped push finds the FIFO full,
  // where that slot belongs to the head, whose copy is in the head register,
  // and the slot is never read again before a kept push rewrites it.
  generate
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (aoa_result_push && (aoa_host_fifo_wr_ptr == slot)) begin
          aoa_host_fifo_mem[slot] <= aoa_host_fifo_entry;
        end
      end
    end
  endgenerate

  // head register
  // It reads as zero while the FIFO is empty. A pop takes the entry behind
  // the head, or this cycle's push when the popped entry was the last one,
  // and an empty or flushed FIFO takes this cycle's push. The next head is
  // picked from registers and the push alone, so the pop only drives the
  // load enable.
  assign aoa_host_fifo_fill = {AOA_ENTRY_W{aoa_result_push}} & aoa_host_fifo_entry;
  assign aoa_host_fifo_head_next = (aoa_host_fifo_pop_allowed && aoa_host_fifo_several) ?
      aoa_host_fifo_mem[aoa_host_fifo_next_ptr] : aoa_host_fifo_fill;
  assign aoa_host_fifo_head_load = aoa_host_fifo_pop | ~aoa_host_fifo_pop_allowed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_fifo_head <= {AOA_ENTRY_W{1'b0}};
    end else if (aoa_host_fifo_head_load) begin
      aoa_host_fifo_head <= aoa_host_fifo_head_next;
    end
  end

  // FIFO window
  always @(*) begin
    aoa_host_fifo_status = {AOA_APB_DATA_W{1'b0}};
    aoa_host_fifo_status[AOA_FIFO_STATUS_LEVEL_LSB+:LEVEL_W] = aoa_host_fifo_level;
    aoa_host_fifo_status[AOA_FIFO_STATUS_EMPTY_BIT] = aoa_host_fifo_empty;
    aoa_host_fifo_status[AOA_FIFO_STATUS_FULL_BIT] = aoa_host_fifo_full;
    aoa_host_fifo_status[AOA_FIFO_STATUS_DROPS_LSB+:AOA_FIFO_STATUS_DROPS_W] = aoa_host_fifo_drops;
  end

  assign aoa_host_fifo_image = {aoa_host_fifo_head, aoa_host_fifo_status};

  always @(*) begin : read_mux
    integer source;
    aoa_host_fifo_rdata = {AOA_APB_DATA_W{1'b0}};
    for (source = 0; source < WINDOW_WORDS; source = source + 1) begin
      aoa_host_fifo_rdata = aoa_host_fifo_rdata |
          ({AOA_APB_DATA_W{aoa_host_select[AOA_SEL_FIFO_STATUS+source]}} &
          aoa_host_fifo_image[source*AOA_APB_DATA_W+:AOA_APB_DATA_W]);
    end
  end

endmodule
