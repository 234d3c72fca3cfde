// Tag-indexed TX and RX timestamp buffers with the ranging unit's lookups

module sfu_tsu_buffers #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    tsu_tx_result_valid,
    tsu_tx_result_entry,
    tsu_rx_result_valid,
    tsu_rx_result_entry,

    rng_lookup_valid,
    rng_lookup_tx1_tag,
    rng_lookup_rx2_tag,
    rng_lookup_tx3_tag,
    tsu_lookup_tx1_time,
    tsu_lookup_tx1_hit,
    tsu_lookup_rx2_time,
    tsu_lookup_rx2_drift2,
    tsu_lookup_rx2_hit,
    tsu_lookup_tx3_time,
    tsu_lookup_tx3_hit
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_tsu.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire tsu_tx_result_valid;
  input wire [ENTRY_W-1:0] tsu_tx_result_entry;
  input wire tsu_rx_result_valid;
  input wire [ENTRY_W-1:0] tsu_rx_result_entry;

  input wire rng_lookup_valid;
  input wire [TAG_W-1:0] rng_lookup_tx1_tag;
  input wire [TAG_W-1:0] rng_lookup_rx2_tag;
  input wire [TAG_W-1:0] rng_lookup_tx3_tag;
  output reg [TIME_W-1:0] tsu_lookup_tx1_time;
  output reg tsu_lookup_tx1_hit;
  output reg [TIME_W-1:0] tsu_lookup_rx2_time;
  output reg [DRIFT2_W-1:0] tsu_lookup_rx2_drift2;
  output reg tsu_lookup_rx2_hit;
  output reg [TIME_W-1:0] tsu_lookup_tx3_time;
  output reg tsu_lookup_tx3_hit;

  // Result fields that no buffer keeps.
  wire tsu_unused_fields;
  assign tsu_unused_fields = ^{
    tsu_tx_result_entry[ENTRY_W-1:ENTRY_TIME_LSB+TIME_W],
    tsu_tx_result_entry[ENTRY_STATUS_LSB-1:0],
    tsu_tx_result_entry[ENTRY_TIME_LSB-1:ENTRY_TAG_LSB+TAG_W],
    tsu_rx_result_entry[ENTRY_VALUE32_LSB+15:ENTRY_TIME_LSB+TIME_W],
    tsu_rx_result_entry[ENTRY_STATUS_LSB-1:0],
    tsu_rx_result_entry[ENTRY_TIME_LSB-1:ENTRY_TAG_LSB+TAG_W]
  };

  reg [TS_BUFFER_DEPTH-1:0] tsu_txbuf_valid;
  reg [TXBUF_W-1:0] tsu_txbuf_entry[0:TS_BUFFER_DEPTH-1];
  reg [TS_BUFFER_DEPTH-1:0] tsu_rxbuf_valid;
  reg [RXBUF_W-1:0] tsu_rxbuf_entry[0:TS_BUFFER_DEPTH-1];

  // Both buffers are written from the result registers, so an entry shows
  // up for lookups in the cycle after its result is valid.
  wire tsu_txbuf_write;
  wire tsu_rxbuf_write;
  wire [TAG_W-1:0] tsu_txbuf_wr_tag;
  wire [TAG_W-1:0] tsu_rxbuf_wr_tag;
  assign tsu_txbuf_write = tsu_tx_result_valid &&
      (tsu_tx_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] == ST_OK);
  assign tsu_rxbuf_write = tsu_rx_result_valid &&
      (tsu_rx_result_entry[ENTRY_STATUS_LSB+:RES_STATUS_W] == ST_OK);
  assign tsu_txbuf_wr_tag = tsu_tx_result_entry[ENTRY_TAG_LSB+:TAG_W];
  assign tsu_rxbuf_wr_tag = tsu_rx_result_entry[ENTRY_TAG_LSB+:TAG_W];

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_txbuf_valid <= {TS_BUFFER_DEPTH{1'b0}};
      tsu_rxbuf_valid <= {TS_BUFFER_DEPTH{1'b0}};
      for (entry = 0; entry < TS_BUFFER_DEPTH; entry = entry + 1) begin
        tsu_txbuf_entry[entry] <= {TXBUF_W{1'b0}};
        tsu_rxbuf_entry[entry] <= {RXBUF_W{1'b0}};
      end
    end else begin
      if (tsu_txbuf_write) begin
        tsu_txbuf_valid[tsu_txbuf_wr_tag[TAG_INDEX_W-1:0]] <= 1'b1;
        tsu_txbuf_entry[tsu_txbuf_wr_tag[TAG_INDEX_W-1:0]] <= {
          tsu_txbuf_wr_tag, tsu_tx_result_entry[ENTRY_TIME_LSB+:TIME_W]
        };
      end
      if (tsu_rxbuf_write) begin
        tsu_rxbuf_valid[tsu_rxbuf_wr_tag[TAG_INDEX_W-1:0]] <= 1'b1;
        tsu_rxbuf_entry[tsu_rxbuf_wr_tag[TAG_INDEX_W-1:0]] <= {
          tsu_rxbuf_wr_tag,
          tsu_rx_result_entry[ENTRY_TIME_LSB+:TIME_W],
          tsu_rx_result_entry[ENTRY_VALUE32_LSB+16+:DRIFT2_W]
        };
      end
    end
  end

  // lookup, one cycle, old entry on a same-cycle write
  wire [TXBUF_W-1:0] tsu_tx1_entry;
  wire [RXBUF_W-1:0] tsu_rx2_entry;
  wire [TXBUF_W-1:0] tsu_tx3_entry;
  assign tsu_tx1_entry = tsu_txbuf_entry[rng_lookup_tx1_tag[TAG_INDEX_W-1:0]];
  assign tsu_rx2_entry = tsu_rxbuf_entry[rng_lookup_rx2_tag[TAG_INDEX_W-1:0]];
  assign tsu_tx3_entry = tsu_txbuf_entry[rng_lookup_tx3_tag[TAG_INDEX_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_lookup_tx1_time <= {TIME_W{1'b0}};
      tsu_lookup_tx1_hit <= 1'b0;
      tsu_lookup_rx2_time <= {TIME_W{1'b0}};
      tsu_lookup_rx2_drift2 <= {DRIFT2_W{1'b0}};
      tsu_lookup_rx2_hit <= 1'b0;
      tsu_lookup_tx3_time <= {TIME_W{1'b0}};
      tsu_lookup_tx3_hit <= 1'b0;
    end else if (rng_lookup_valid) begin
      tsu_lookup_tx1_time <= tsu_tx1_entry[TIME_W-1:0];
      tsu_lookup_tx1_hit <= tsu_txbuf_valid[rng_lookup_tx1_tag[TAG_INDEX_W-1:0]] &&
          (tsu_tx1_entry[TXBUF_W-1:TIME_W] == rng_lookup_tx1_tag);
      tsu_lookup_rx2_time <= tsu_rx2_entry[DRIFT2_W+:TIME_W];
      tsu_lookup_rx2_drift2 <= tsu_rx2_entry[DRIFT2_W-1:0];
      tsu_lookup_rx2_hit <= tsu_rxbuf_valid[rng_lookup_rx2_tag[TAG_INDEX_W-1:0]] &&
          (tsu_rx2_entry[RXBUF_W-1:TIME_W+DRIFT2_W] == rng_lookup_rx2_tag);
      tsu_lookup_tx3_time <= tsu_tx3_entry[TIME_W-1:0];
      tsu_lookup_tx3_hit <= tsu_txbuf_valid[rng_lookup_tx3_tag[TAG_INDEX_W-1:0]] &&
          (tsu_tx3_entry[TXBUF_W-1:TIME_W] == rng_lookup_tx3_tag);
    end
  end

endmodule
