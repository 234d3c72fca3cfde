// Result FIFO of the host interface.
// We take up to three results per cycle, in the order RX, TX, tracker, and
// write each accepted one into the slot after the previous one. A result that
// finds no free slot is dropped and sets the sticky overflow flag. A pop frees
// its slot for the same cycle's pushes, and a flush empties the FIFO before
// that cycle's pushes are taken, so they are kept.

module sfu_host_fifo #(
    parameter FIFO_DEPTH = 16
) (
    clk,
    rst_n,

    host_fifo_push_rx,
    host_fifo_entry_rx,
    host_fifo_push_tx,
    host_fifo_entry_tx,
    host_fifo_push_trk,
    host_fifo_entry_trk,

    host_fifo_pop,
    host_fifo_flush,
    host_fifo_overflow_clear,

    host_fifo_head,
    host_fifo_level,
    host_fifo_empty,
    host_fifo_full,
    host_fifo_overflow,

    host_fifo_accept_rx,
    host_fifo_accept_tx,
    host_fifo_accept_trk,
    host_fifo_drop
);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_regs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  input wire host_fifo_push_rx;
  input wire [ENTRY_W-1:0] host_fifo_entry_rx;
  input wire host_fifo_push_tx;
  input wire [ENTRY_W-1:0] host_fifo_entry_tx;
  input wire host_fifo_push_trk;
  input wire [ENTRY_W-1:0] host_fifo_entry_trk;

  input wire host_fifo_pop;
  input wire host_fifo_flush;
  input wire host_fifo_overflow_clear;

  output reg [ENTRY_W-1:0] host_fifo_head;
  output wire [FIFO_STATUS_LEVEL_W-1:0] host_fifo_level;
  output reg host_fifo_empty;
  output reg host_fifo_full;
  output reg host_fifo_overflow;

  output wire host_fifo_accept_rx;
  output wire host_fifo_accept_tx;
  output wire host_fifo_accept_trk;
  output wire host_fifo_drop;

  localparam PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam SUM_W = LEVEL_W + 1;
  localparam integer DEPTH_VALUE = FIFO_DEPTH;
  localparam [SUM_W-1:0] DEPTH = DEPTH_VALUE[SUM_W-1:0];
  localparam [PTR_W:0] DEPTH_PTR = DEPTH_VALUE[PTR_W:0];

  reg [ENTRY_W-1:0] host_fifo_mem[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] host_fifo_rd_ptr;
  reg [PTR_W-1:0] host_fifo_wr_ptr;
  reg [LEVEL_W-1:0] host_fifo_count;

  // acceptance cases, chosen late by the pop and the flush
  localparam CASES = 3;
  localparam CASE_HOLD = 0;
  localparam CASE_POP = 1;
  localparam CASE_FLUSH = 2;

  wire host_fifo_pop_taken;
  wire [SUM_W-1:0] host_fifo_free_hold;
  wire [SUM_W-1:0] host_fifo_free_pop;
  wire [1:0] host_fifo_accepted;
  wire [PTR_W-1:0] host_fifo_wr_plus1;
  wire [PTR_W-1:0] host_fifo_wr_plus2;
  wire [PTR_W-1:0] host_fifo_rd_plus1;
  wire [FIFO_DEPTH-1:0] host_fifo_at_wr0;
  wire [FIFO_DEPTH-1:0] host_fifo_at_wr1;
  wire [FIFO_DEPTH-1:0] host_fifo_at_wr2;
  wire host_fifo_ahead_one;
  wire host_fifo_ahead_two;
  wire [ENTRY_W-1:0] host_fifo_first_entry;
  wire [ENTRY_W-1:0] host_fifo_second_entry;
  wire [CASES-1:0] host_fifo_case_accept_rx;
  wire [CASES-1:0] host_fifo_case_accept_tx;
  wire [CASES-1:0] host_fifo_case_accept_trk;
  wire [CASES*FIFO_DEPTH-1:0] host_fifo_case_write;
  wire [CASES*LEVEL_W-1:0] host_fifo_case_count;
  wire [CASES-1:0] host_fifo_case_empty;
  wire [CASES-1:0] host_fifo_case_full;
  wire [LEVEL_W-1:0] host_fifo_count_next;
  wire host_fifo_several;
  wire [ENTRY_W-1:0] host_fifo_fill;
  wire host_fifo_pop_push;
  wire host_fifo_pop_next;
  wire host_fifo_hold_push;
  wire host_fifo_hold_keep;
  wire [ENTRY_W-1:0] host_fifo_head_pop;
  wire [ENTRY_W-1:0] host_fifo_head_hold;
  wire [FIFO_DEPTH-1:0] host_fifo_write;
  wire host_fifo_extra_rx;
  wire host_fifo_extra_tx;
  reg [FIFO_DEPTH-1:0] host_fifo_late_write;
  reg [ENTRY_W-1:0] host_fifo_late_entry;
  wire [PTR_W-1:0] host_fifo_rd_next;
  wire [PTR_W-1:0] host_fifo_wr_next;

  // pointer add modulo the depth, both operands below the depth
  function [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] base;
    input [1:0] step;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, base} + {{(PTR_W - 1) {1'b0}}, step};
      if (sum >= DEPTH_PTR) begin
        sum = sum - DEPTH_PTR;
      end
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  // The pop and the flush come from the APB address late in the cycle, so we
  // keep them off the data path. The accepted results are always the first
  // ones in producer order, so the k-th pushing producer goes to slot
  // wr_ptr + k whatever the pop and the flush do. Those two only decide how
  // many of the pushes are taken, and pick the slot write enables last from
  // three versions worked out on registered state.
  assign host_fifo_wr_plus1  = ptr_add(host_fifo_wr_ptr, 2'd1);
  assign host_fifo_wr_plus2  = ptr_add(host_fifo_wr_ptr, 2'd2);

  // The pushes arrive late from the producers' registers, so the slot and
  // free-space compares are done on the pointers alone and the pushes only
  // pick among them.
  assign host_fifo_ahead_one = host_fifo_push_rx ^ host_fifo_push_tx;
  assign host_fifo_ahead_two = host_fifo_push_rx & host_fifo_push_tx;

  // slots after the write pointer
  genvar slot;
  generate
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin : g_rank
      assign host_fifo_at_wr0[slot] = (host_fifo_wr_ptr == slot);
      assign host_fifo_at_wr1[slot] = (host_fifo_wr_plus1 == slot);
      assign host_fifo_at_wr2[slot] = (host_fifo_wr_plus2 == slot);
    end
  endgenerate

  // entries in pushing order
  assign host_fifo_first_entry = host_fifo_push_rx ? host_fifo_entry_rx :
      host_fifo_push_tx ? host_fifo_entry_tx : host_fifo_entry_trk;
  assign host_fifo_second_entry = host_fifo_ahead_two ? host_fifo_entry_tx : host_fifo_entry_trk;

  // free slots without a pop, with one and after a flush
  assign host_fifo_free_hold = DEPTH - {1'b0, host_fifo_count};
  assign host_fifo_free_pop = host_fifo_free_hold + {{(SUM_W - 1) {1'b0}}, ~host_fifo_empty};

  genvar acceptance;
  generate
    for (acceptance = 0; acceptance < CASES; acceptance = acceptance + 1) begin : g_case
      wire [SUM_W-1:0] free;
      wire [LEVEL_W-1:0] base;
      wire room_one;
      wire room_two;
      wire room_three;
      wire accept_rx;
      wire accept_tx;
      wire accept_trk;
      wire [LEVEL_W-1:0] count;

      if (acceptance == CASE_HOLD) begin : g_hold
        assign free = host_fifo_free_hold;
        assign base = host_fifo_count;
      end else if (acceptance == CASE_POP) begin : g_pop
        assign free = host_fifo_free_pop;
        assign base = host_fifo_count - {{(LEVEL_W - 1) {1'b0}}, ~host_fifo_empty};
      end else begin : g_flush
        assign free = DEPTH;
        assign base = {LEVEL_W{1'b0}};
      end

      // acceptance in producer order
      assign room_one = (free != {SUM_W{1'b0}});
      assign room_two = (free > {{(SUM_W - 1) {1'b0}}, 1'b1});
      assign room_three = (free > {{(SUM_W - 2) {1'b0}}, 2'd2});
      assign accept_rx = host_fifo_push_rx & room_one;
      assign accept_tx = host_fifo_push_tx & (host_fifo_push_rx ? room_two : room_one);
      assign accept_trk = host_fifo_push_trk &
          (host_fifo_ahead_two ? room_three : host_fifo_ahead_one ? room_two : room_one);
      assign host_fifo_case_accept_rx[acceptance] = accept_rx;
      assign host_fifo_case_accept_tx[acceptance] = accept_tx;
      assign host_fifo_case_accept_trk[acceptance] = accept_trk;

      // the accepted results are a prefix in pushing order, so their count
      // alone says which slots are written
      assign host_fifo_case_write[acceptance*FIFO_DEPTH+:FIFO_DEPTH] =
          (host_fifo_at_wr0 & {FIFO_DEPTH{accept_rx | accept_tx | accept_trk}}) |
          (host_fifo_at_wr1 & {FIFO_DEPTH{(accept_rx & accept_tx) | (accept_rx & accept_trk) |
          (accept_tx & accept_trk)}}) |
          (host_fifo_at_wr2 & {FIFO_DEPTH{accept_rx & accept_tx & accept_trk}});

      // level and flags after this case
      assign count = base + {{(LEVEL_W - 1) {1'b0}}, accept_rx} +
          {{(LEVEL_W - 1) {1'b0}}, accept_tx} + {{(LEVEL_W - 1) {1'b0}}, accept_trk};
      assign host_fifo_case_count[acceptance*LEVEL_W+:LEVEL_W] = count;
      assign host_fifo_case_empty[acceptance] = (count == {LEVEL_W{1'b0}});
      assign host_fifo_case_full[acceptance] = ({1'b0, count} == DEPTH);
    end
  endgenerate

  // late pick
  assign host_fifo_pop_taken = host_fifo_pop & ~host_fifo_empty & ~host_fifo_flush;
  assign host_fifo_accept_rx = host_fifo_flush ? host_fifo_case_accept_rx[CASE_FLUSH] :
      host_fifo_pop ? host_fifo_case_accept_rx[CASE_POP] : host_fifo_case_accept_rx[CASE_HOLD];
  assign host_fifo_accept_tx = host_fifo_flush ? host_fifo_case_accept_tx[CASE_FLUSH] :
      host_fifo_pop ? host_fifo_case_accept_tx[CASE_POP] : host_fifo_case_accept_tx[CASE_HOLD];
  assign host_fifo_accept_trk = host_fifo_flush ? host_fifo_case_accept_trk[CASE_FLUSH] :
      host_fifo_pop ? host_fifo_case_accept_trk[CASE_POP] : host_fifo_case_accept_trk[CASE_HOLD];
  assign host_fifo_write = host_fifo_flush ?
      host_fifo_case_write[CASE_FLUSH*FIFO_DEPTH+:FIFO_DEPTH] :
      host_fifo_case_write[CASE_HOLD*FIFO_DEPTH+:FIFO_DEPTH];

  assign host_fifo_count_next = host_fifo_flush ?
      host_fifo_case_count[CASE_FLUSH*LEVEL_W+:LEVEL_W] : host_fifo_pop ?
      host_fifo_case_count[CASE_POP*LEVEL_W+:LEVEL_W] :
      host_fifo_case_count[CASE_HOLD*LEVEL_W+:LEVEL_W];
  assign host_fifo_drop = (host_fifo_push_rx & ~host_fifo_accept_rx) |
      (host_fifo_push_tx & ~host_fifo_accept_tx) | (host_fifo_push_trk & ~host_fifo_accept_trk);
  assign host_fifo_accepted = {1'b0, host_fifo_accept_rx} + {1'b0, host_fifo_accept_tx} +
      {1'b0, host_fifo_accept_trk};

  assign host_fifo_wr_next = ptr_add(host_fifo_wr_ptr, host_fifo_accepted);
  assign host_fifo_rd_next = host_fifo_flush ? host_fifo_wr_ptr : ptr_add(
      host_fifo_rd_ptr, {1'b0, host_fifo_pop_taken}
  );

  // pointers, level and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fifo_rd_ptr <= {PTR_W{1'b0}};
      host_fifo_wr_ptr <= {PTR_W{1'b0}};
      host_fifo_count <= {LEVEL_W{1'b0}};
      host_fifo_empty <= 1'b1;
      host_fifo_full <= 1'b0;
      host_fifo_overflow <= 1'b0;
    end else begin
      host_fifo_rd_ptr <= host_fifo_rd_next;
      host_fifo_wr_ptr <= host_fifo_wr_next;
      host_fifo_count <= host_fifo_count_next;
      host_fifo_empty <= host_fifo_flush ? host_fifo_case_empty[CASE_FLUSH] :
          host_fifo_pop ? host_fifo_case_empty[CASE_POP] : host_fifo_case_empty[CASE_HOLD];
      host_fifo_full <= host_fifo_flush ? host_fifo_case_full[CASE_FLUSH] :
          host_fifo_pop ? host_fifo_case_full[CASE_POP] : host_fifo_case_full[CASE_HOLD];
      host_fifo_overflow <= (host_fifo_overflow & ~host_fifo_overflow_clear & ~host_fifo_flush) |
          host_fifo_drop;
    end
  end

  // Late write of the slot that only a pop frees
  // A pop lets at most one more push in, always into the slot of the head
  // that it removes. We store that entry a cycle later, so the storage
  // enables never wait for the pop, which comes from the APB ports late in
  // the cycle. The slot is then the newest entry and cannot be the head.
  assign host_fifo_extra_rx = host_fifo_case_accept_rx[CASE_POP] &
      ~host_fifo_case_accept_rx[CASE_HOLD];
  assign host_fifo_extra_tx = host_fifo_case_accept_tx[CASE_POP] &
      ~host_fifo_case_accept_tx[CASE_HOLD];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fifo_late_write <= {FIFO_DEPTH{1'b0}};
    end else begin
      host_fifo_late_write <= {FIFO_DEPTH{host_fifo_pop & ~host_fifo_flush}} &
          host_fifo_case_write[CASE_POP*FIFO_DEPTH+:FIFO_DEPTH] &
          ~host_fifo_case_write[CASE_HOLD*FIFO_DEPTH+:FIFO_DEPTH];
    end
  end

  always @(posedge clk) begin
    host_fifo_late_entry <= host_fifo_extra_rx ? host_fifo_entry_rx :
        host_fifo_extra_tx ? host_fifo_entry_tx : host_fifo_entry_trk;
  end

  // entry storage, data only
  // A slot picks its entry by its place after the write pointer, which is
  // known from registers, so the pushes reach the slots only through the
  // two shared entry muxes and the write enables.
  generate
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (host_fifo_write[slot]) begin
          if (host_fifo_at_wr0[slot]) begin
            host_fifo_mem[slot] <= host_fifo_first_entry;
          end else if (host_fifo_at_wr1[slot]) begin
            host_fifo_mem[slot] <= host_fifo_second_entry;
          end else begin
            host_fifo_mem[slot] <= host_fifo_entry_trk;
          end
        end else if (host_fifo_late_write[slot]) begin
          host_fifo_mem[slot] <= host_fifo_late_entry;
        end
      end
    end
  endgenerate

  // head register
  // The head is kept in its own register, so FIFO_DATA0 to FIFO_DATA3 reach
  // prdata without the pointer mux. It reads as zero while the FIFO is empty.
  // A pop takes the entry after the head, or the first push when the popped
  // entry was the last one. That entry is never one stored late, because
  // APB pops at most every second cycle.
  assign host_fifo_rd_plus1 = ptr_add(host_fifo_rd_ptr, 2'd1);

  // We build the head for a pop and for no pop from the first pushed entry,
  // which the slots share, and let the pop pick between them last. The pop
  // comes from psel late in the cycle and only drives that final mux.
  assign host_fifo_several = (host_fifo_count > {{(LEVEL_W - 1) {1'b0}}, 1'b1});
  assign host_fifo_fill = {ENTRY_W{host_fifo_push_rx | host_fifo_push_tx | host_fifo_push_trk}} &
      host_fifo_first_entry;
  assign host_fifo_pop_next = ~host_fifo_flush & host_fifo_several;
  assign host_fifo_pop_push = ~host_fifo_pop_next;
  assign host_fifo_hold_keep = ~host_fifo_flush & ~host_fifo_empty;
  assign host_fifo_hold_push = ~host_fifo_hold_keep;

  assign host_fifo_head_pop = ({ENTRY_W{host_fifo_pop_push}} & host_fifo_fill) |
      ({ENTRY_W{host_fifo_pop_next}} & host_fifo_mem[host_fifo_rd_plus1]);
  assign host_fifo_head_hold = ({ENTRY_W{host_fifo_hold_push}} & host_fifo_fill) |
      ({ENTRY_W{host_fifo_hold_keep}} & host_fifo_head);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fifo_head <= {ENTRY_W{1'b0}};
    end else begin
      host_fifo_head <= host_fifo_pop ? host_fifo_head_pop : host_fifo_head_hold;
    end
  end

  assign host_fifo_level = {{(FIFO_STATUS_LEVEL_W - LEVEL_W) {1'b0}}, host_fifo_count};

endmodule
