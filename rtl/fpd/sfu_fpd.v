// First-path detector.
// We read the CIR through the group port. The first pass finds the peak
// magnitude and the mean magnitude of the noise window, which set the
// threshold. The second pass re-reads the search-back window that ends at
// the peak and takes the earliest sample above the threshold as the leading
// edge. A third read fetches the six samples from one before the edge to
// four after it for the interpolation core, which places the first path to
// 1/64 sample.

module sfu_fpd #(
    parameter FFT_N = 1024
) (
    clk,
    rst_n,

    cfg_noise_factor,
    cfg_peak_frac,
    cfg_search_back,
    host_rx_reset,

    fft_cir_done,
    fpd_cir_rd_en,
    fpd_cir_rd_group,
    cir_rd_data,

    fpd_busy,
    fpd_done,
    fpd_found,
    fpd_first_path,
    fpd_peak_mag,
    fpd_peak_index
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_fpd.vh"
  `include "sfu_fpd_interp.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [FACTOR_W-1:0] cfg_noise_factor;
  input wire [FACTOR_W-1:0] cfg_peak_frac;
  input wire [INDEX_W-1:0] cfg_search_back;
  input wire host_rx_reset;

  input wire fft_cir_done;
  output reg fpd_cir_rd_en;
  output reg [GROUP_W-1:0] fpd_cir_rd_group;
  input wire [BANKS*CIR_WORD_W-1:0] cir_rd_data;

  output wire fpd_busy;
  output reg fpd_done;
  output reg fpd_found;
  output reg [POS_W-1:0] fpd_first_path;
  output reg [PEAK_W-1:0] fpd_peak_mag;
  output reg [INDEX_W-1:0] fpd_peak_index;

  localparam META_W = GROUP_W + 3;
  localparam TREE_NODES = 2 * LANES - 1;

  // Sequencer

  reg [FPD_STATE_W-1:0] fpd_state;
  reg [DRAIN_W-1:0] fpd_drain;
  reg [READS_W-1:0] fpd_reads_left;
  reg [GROUP_W-1:0] fpd_next_group;
  reg fpd_first_read;
  reg [FACTOR_W-1:0] fpd_noise_factor;
  reg [FACTOR_W-1:0] fpd_peak_frac;
  reg [INDEX_W-1:0] fpd_search_back;

  // window of the second pass
  reg [GROUP_W-1:0] fpd_start_group;
  reg [LANE_W-1:0] fpd_start_lane;
  reg [READS_W-1:0] fpd_search_reads;

  // port-side read tags: pass, first and last read of the window, group
  reg fpd_rd_search;
  reg fpd_rd_first;
  reg fpd_rd_last;
  reg fpd_rd_window;

  // results
  reg [MAG_W-1:0] fpd_peak;
  reg [INDEX_W-1:0] fpd_peak_at;
  reg fpd_edge_found;
  reg [INDEX_W-1:0] fpd_edge_at;
  reg fpd_raw_second;
  reg fpd_interp_start;

  wire fpd_interp_busy;
  wire fpd_interp_done;
  wire [POS_W-1:0] fpd_interp_position;

  // the third read starts one sample before the edge
  wire [INDEX_W-1:0] fpd_window_first;
  wire [GROUP_W-1:0] fpd_window_group;
  wire [LANE_W-1:0] fpd_window_lane;
  assign fpd_window_first = fpd_edge_at - 1'b1;
  assign fpd_window_group = fpd_window_first[INDEX_W-1:LANE_W];
  assign fpd_window_lane  = fpd_window_first[LANE_W-1:0];

  wire fpd_abort;
  wire fpd_issue_last;
  assign fpd_abort = host_rx_reset && (fpd_state != FPD_IDLE);
  assign fpd_issue_last = (fpd_reads_left == {{(READS_W - 1) {1'b0}}, 1'b1});
  assign fpd_busy = (fpd_state != FPD_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_state <= FPD_IDLE;
      fpd_drain <= {DRAIN_W{1'b0}};
      fpd_reads_left <= {READS_W{1'b0}};
      fpd_next_group <= {GROUP_W{1'b0}};
      fpd_first_read <= 1'b0;
      fpd_noise_factor <= {FACTOR_W{1'b0}};
      fpd_peak_frac <= {FACTOR_W{1'b0}};
      fpd_search_back <= {INDEX_W{1'b0}};
      fpd_cir_rd_en <= 1'b0;
      fpd_cir_rd_group <= {GROUP_W{1'b0}};
      fpd_rd_search <= 1'b0;
      fpd_rd_first <= 1'b0;
      fpd_rd_last <= 1'b0;
      fpd_done <= 1'b0;
      fpd_found <= 1'b0;
      fpd_first_path <= {POS_W{1'b0}};
      fpd_peak_mag <= {PEAK_W{1'b0}};
      fpd_peak_index <= {INDEX_W{1'b0}};
    end else begin
      fpd_done <= 1'b0;
      fpd_cir_rd_en <= 1'b0;
      fpd_rd_first <= 1'b0;
      fpd_rd_last <= 1'b0;

      if (fpd_abort) begin
        fpd_state <= FPD_IDLE;
      end else begin
        case (fpd_state)
          FPD_IDLE: begin
            if (fft_cir_done) begin
              fpd_state <= FPD_STATS;
              fpd_next_group <= {GROUP_W{1'b0}};
              fpd_reads_left <= GROUPS[READS_W-1:0];
              fpd_noise_factor <= cfg_noise_factor;
              fpd_peak_frac <= cfg_peak_frac;
              fpd_search_back <= cfg_search_back;
            end
          end

          // every group once
          FPD_STATS: begin
            fpd_cir_rd_en <= 1'b1;
            fpd_cir_rd_group <= fpd_next_group;
            fpd_rd_search <= 1'b0;
            fpd_next_group <= fpd_next_group + 1'b1;
            fpd_reads_left <= fpd_reads_left - 1'b1;
            if (fpd_issue_last) begin
              fpd_state <= FPD_STATS_DRAIN;
              fpd_drain <= STATS_DRAIN[DRAIN_W-1:0];
            end
          end

          FPD_STATS_DRAIN: begin
            fpd_drain <= fpd_drain - 1'b1;
            if (fpd_drain == {DRAIN_W{1'b0}}) begin
              fpd_state <= FPD_THRESH;
              fpd_drain <= THRESH_CYCLES[DRAIN_W-1:0] - 1'b1;
            end
          end

          FPD_THRESH: begin
            fpd_drain <= fpd_drain - 1'b1;
            if (fpd_drain == {DRAIN_W{1'b0}}) begin
              fpd_state <= FPD_SEARCH;
              fpd_next_group <= fpd_start_group;
              fpd_reads_left <= fpd_search_reads;
              fpd_first_read <= 1'b1;
            end
          end

          // the window's groups in time order
          FPD_SEARCH: begin
            fpd_cir_rd_en <= 1'b1;
            fpd_cir_rd_group <= fpd_next_group;
            fpd_rd_search <= 1'b1;
            fpd_rd_first <= fpd_first_read;
            fpd_rd_last <= fpd_issue_last;
            fpd_first_read <= 1'b0;
            fpd_next_group <= fpd_next_group + 1'b1;
            fpd_reads_left <= fpd_reads_left - 1'b1;
            if (fpd_issue_last) begin
              fpd_state <= FPD_SEARCH_DRAIN;
              fpd_drain <= SEARCH_DRAIN[DRAIN_W-1:0];
            end
          end

          FPD_SEARCH_DRAIN: begin
            fpd_drain <= fpd_drain - 1'b1;
            if ((fpd_drain == {DRAIN_W{1'b0}}) && fpd_edge_found) begin
              fpd_state <= FPD_WINDOW;
              fpd_next_group <= fpd_window_group;
              fpd_reads_left <= {{(READS_W - 2) {1'b0}}, 2'd2};
            end else if (fpd_drain == {DRAIN_W{1'b0}}) begin
              fpd_state <= FPD_IDLE;
              fpd_done <= 1'b1;
              fpd_found <= 1'b0;
              fpd_first_path <= {POS_W{1'b0}};
              fpd_peak_mag <= fpd_peak[MAG_W-1:PEAK_SHIFT];
              fpd_peak_index <= fpd_peak_at;
            end
          end

          // Two groups around the edge. The core may still finish a run
          // cut short by a receive reset, so we wait until it is free.
          FPD_WINDOW: begin
            if (!fpd_interp_busy) begin
              fpd_cir_rd_en <= 1'b1;
              fpd_cir_rd_group <= fpd_next_group;
              fpd_rd_search <= 1'b0;
              fpd_next_group <= fpd_next_group + 1'b1;
              fpd_reads_left <= fpd_reads_left - 1'b1;
              if (fpd_issue_last) begin
                fpd_state <= FPD_INTERP;
              end
            end
          end

          FPD_INTERP: begin
            if (fpd_interp_done) begin
              fpd_state <= FPD_IDLE;
              fpd_done <= 1'b1;
              fpd_found <= 1'b1;
              fpd_first_path <= fpd_interp_position;
              fpd_peak_mag <= fpd_peak[MAG_W-1:PEAK_SHIFT];
              fpd_peak_index <= fpd_peak_at;
            end
          end

          default: begin
            fpd_state <= FPD_IDLE;
          end
        endcase
      end
    end
  end

  // Magnitudes and read tags, aligned

  wire [LANES*MAG_W-1:0] fpd_mag;

  sfu_fpd_mag #(
      .FFT_N(FFT_N)
  ) u_mag (
      .clk(clk),
      .fpd_cir_data(cir_rd_data),
      .fpd_mag_s4(fpd_mag)
  );

  // The tags follow the port by the read latency plus the magnitude stages.
  reg [META_LAT-1:0] fpd_meta_valid;
  reg [META_LAT*META_W-1:0] fpd_meta;

  wire fpd_mag_valid;
  wire fpd_mag_search;
  wire fpd_mag_first;
  wire fpd_mag_last;
  wire [GROUP_W-1:0] fpd_mag_group;
  assign fpd_mag_valid = fpd_meta_valid[META_LAT-1];
  assign {fpd_mag_search, fpd_mag_first, fpd_mag_last, fpd_mag_group} =
      fpd_meta[(META_LAT-1)*META_W+:META_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_meta_valid <= {META_LAT{1'b0}};
      fpd_meta <= {(META_LAT * META_W) {1'b0}};
    end else begin
      fpd_meta_valid <= {
        fpd_meta_valid[META_LAT-2:0], fpd_cir_rd_en && !fpd_rd_window && !fpd_abort
      };
      fpd_meta <= {
        fpd_meta[(META_LAT-1)*META_W-1:0],
        fpd_rd_search,
        fpd_rd_first,
        fpd_rd_last,
        fpd_cir_rd_group
      };
      if (fpd_abort) begin
        fpd_meta_valid <= {META_LAT{1'b0}};
      end
    end
  end

  // First pass, peak and noise trees

  // Nodes 0 to 15 are the lanes, level L starts at node 32 - 32 / 2^L and
  // every level is one register stage. The noise sum runs as two trees, one
  // on the low 16 bits of the magnitudes and one on the rest, so that no add
  // of the tree is wider than 20 bits.
  wire [TREE_NODES*MAG_W-1:0] fpd_node_mag;
  wire [TREE_NODES*LANE_W-1:0] fpd_node_lane;
  wire [TREE_NODES*SUM_LOW_W-1:0] fpd_node_sum_low;
  wire [TREE_NODES*SUM_HIGH_W-1:0] fpd_node_sum_high;

  genvar lane;
  genvar level;
  genvar node;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_leaf
      assign fpd_node_mag[lane*MAG_W+:MAG_W] = fpd_mag[lane*MAG_W+:MAG_W];
      assign fpd_node_lane[lane*LANE_W+:LANE_W] = lane;
      assign fpd_node_sum_low[lane*SUM_LOW_W+:SUM_LOW_W] = {
        {LANE_W{1'b0}}, fpd_mag[lane*MAG_W+:NOISE_LO_W]
      };
      assign fpd_node_sum_high[lane*SUM_HIGH_W+:SUM_HIGH_W] = {
        {LANE_W{1'b0}}, fpd_mag[lane*MAG_W+NOISE_LO_W+:MAG_W-NOISE_LO_W]
      };
    end

    for (level = 1; level <= LANE_W; level = level + 1) begin : g_level
      for (node = 0; node < (LANES >> level); node = node + 1) begin : g_node
        localparam SELF = 2 * LANES - ((2 * LANES) >> level) + node;
        localparam LEFT = 2 * LANES - ((4 * LANES) >> level) + 2 * node;
        localparam RIGHT = LEFT + 1;

        reg [MAG_W-1:0] fpd_tree_mag;
        reg [LANE_W-1:0] fpd_tree_lane;
        reg [SUM_LOW_W-1:0] fpd_tree_sum_low;
        reg [SUM_HIGH_W-1:0] fpd_tree_sum_high;
        wire fpd_right_wins;

        // the lower index wins a tie
        assign fpd_right_wins = (fpd_node_mag[RIGHT*MAG_W+:MAG_W] > fpd_node_mag[LEFT*MAG_W+:MAG_W]);

        always @(posedge clk) begin
          fpd_tree_mag <= fpd_right_wins ? fpd_node_mag[RIGHT*MAG_W+:MAG_W] :
              fpd_node_mag[LEFT*MAG_W+:MAG_W];
          fpd_tree_lane <= fpd_right_wins ? fpd_node_lane[RIGHT*LANE_W+:LANE_W] :
              fpd_node_lane[LEFT*LANE_W+:LANE_W];
          fpd_tree_sum_low <= fpd_node_sum_low[LEFT*SUM_LOW_W+:SUM_LOW_W] +
              fpd_node_sum_low[RIGHT*SUM_LOW_W+:SUM_LOW_W];
          fpd_tree_sum_high <= fpd_node_sum_high[LEFT*SUM_HIGH_W+:SUM_HIGH_W] +
              fpd_node_sum_high[RIGHT*SUM_HIGH_W+:SUM_HIGH_W];
        end

        assign fpd_node_mag[SELF*MAG_W+:MAG_W] = fpd_tree_mag;
        assign fpd_node_lane[SELF*LANE_W+:LANE_W] = fpd_tree_lane;
        assign fpd_node_sum_low[SELF*SUM_LOW_W+:SUM_LOW_W] = fpd_tree_sum_low;
        assign fpd_node_sum_high[SELF*SUM_HIGH_W+:SUM_HIGH_W] = fpd_tree_sum_high;
      end
    end
  endgenerate

  localparam ROOT = TREE_NODES - 1;

  wire [MAG_W-1:0] fpd_group_peak;
  wire [LANE_W-1:0] fpd_group_peak_lane;
  wire [SUM_LOW_W-1:0] fpd_group_sum_low;
  wire [SUM_HIGH_W-1:0] fpd_group_sum_high;
  assign fpd_group_peak = fpd_node_mag[ROOT*MAG_W+:MAG_W];
  assign fpd_group_peak_lane = fpd_node_lane[ROOT*LANE_W+:LANE_W];
  assign fpd_group_sum_low = fpd_node_sum_low[ROOT*SUM_LOW_W+:SUM_LOW_W];
  assign fpd_group_sum_high = fpd_node_sum_high[ROOT*SUM_HIGH_W+:SUM_HIGH_W];

  // tags through the trees
  reg [TREE_LAT-1:0] fpd_tree_valid;
  reg [TREE_LAT*GROUP_W-1:0] fpd_tree_group;

  wire fpd_root_valid;
  wire [GROUP_W-1:0] fpd_root_group;
  wire fpd_root_noise;
  assign fpd_root_valid = fpd_tree_valid[TREE_LAT-1];
  assign fpd_root_group = fpd_tree_group[(TREE_LAT-1)*GROUP_W+:GROUP_W];
  assign fpd_root_noise = (fpd_root_group >= NOISE_FIRST_GROUP[GROUP_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_tree_valid <= {TREE_LAT{1'b0}};
      fpd_tree_group <= {(TREE_LAT * GROUP_W) {1'b0}};
    end else begin
      fpd_tree_valid <= {
        fpd_tree_valid[TREE_LAT-2:0], fpd_mag_valid && !fpd_mag_search && !fpd_abort
      };
      fpd_tree_group <= {fpd_tree_group[(TREE_LAT-1)*GROUP_W-1:0], fpd_mag_group};
      if (fpd_abort) begin
        fpd_tree_valid <= {TREE_LAT{1'b0}};
      end
    end
  end

  // Running peak and noise sum. The noise sum is wider than 32 bits, so
  // the carries of its low half cross into the upper half a cycle later.
  reg [NOISE_LO_W-1:0] fpd_noise_lo;
  reg [NOISE_CARRY_W-1:0] fpd_noise_carry;
  reg [NOISE_HI_W-1:0] fpd_noise_hi;

  wire [NOISE_LO_W+NOISE_CARRY_W-1:0] fpd_noise_lo_sum;
  wire fpd_noise_add;
  assign fpd_noise_add = fpd_root_valid && fpd_root_noise;
  assign fpd_noise_lo_sum = {{NOISE_CARRY_W{1'b0}}, fpd_noise_lo} +
      {1'b0, fpd_noise_add ? fpd_group_sum_low : {SUM_LOW_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_peak <= {MAG_W{1'b0}};
      fpd_peak_at <= {INDEX_W{1'b0}};
      fpd_noise_lo <= {NOISE_LO_W{1'b0}};
      fpd_noise_carry <= {NOISE_CARRY_W{1'b0}};
      fpd_noise_hi <= {NOISE_HI_W{1'b0}};
    end else if ((fpd_state == FPD_IDLE) && fft_cir_done) begin
      fpd_peak <= {MAG_W{1'b0}};
      fpd_peak_at <= {INDEX_W{1'b0}};
      fpd_noise_lo <= {NOISE_LO_W{1'b0}};
      fpd_noise_carry <= {NOISE_CARRY_W{1'b0}};
      fpd_noise_hi <= {NOISE_HI_W{1'b0}};
    end else begin
      if (fpd_root_valid && (fpd_group_peak > fpd_peak)) begin
        fpd_peak <= fpd_group_peak;
        fpd_peak_at <= {fpd_root_group, fpd_group_peak_lane};
      end

      fpd_noise_lo <= fpd_noise_lo_sum[NOISE_LO_W-1:0];
      fpd_noise_carry <= fpd_noise_lo_sum[NOISE_LO_W+:NOISE_CARRY_W];
      fpd_noise_hi <= fpd_noise_hi +
          {{(NOISE_HI_W - SUM_HIGH_W) {1'b0}},
           fpd_noise_add ? fpd_group_sum_high : {SUM_HIGH_W{1'b0}}} +
          {{(NOISE_HI_W - NOISE_CARRY_W) {1'b0}}, fpd_noise_carry};
    end
  end

  // Threshold and window

  // mean of the N/4 noise samples
  wire [NOISE_SUM_W-1:0] fpd_noise_sum;
  wire [MAG_W-1:0] fpd_noise_mean;
  assign fpd_noise_sum  = {fpd_noise_hi, fpd_noise_lo};
  assign fpd_noise_mean = fpd_noise_sum[NOISE_SUM_W-1:NOISE_SHIFT];

  // the bits below the mean are dropped on purpose
  wire fpd_unused_noise_bits;
  assign fpd_unused_noise_bits = ^fpd_noise_sum[NOISE_SHIFT-1:0];

  // The levels take five cycles. Each operand is split at bit 13 and each
  // factor into four 2-bit slices, whose products are registered first. The
  // slices are summed into nibble products and then into byte products of
  // each half, the halves are joined and scaled, and the larger level is the
  // threshold. No add in this chain is wider than 21 bits.
  reg [FACTOR_SLICES*LEVEL_SLICE_LOW_W-1:0] fpd_noise_slice_low_s1;
  reg [FACTOR_SLICES*LEVEL_SLICE_HIGH_W-1:0] fpd_noise_slice_high_s1;
  reg [FACTOR_SLICES*LEVEL_SLICE_LOW_W-1:0] fpd_peak_slice_low_s1;
  reg [FACTOR_SLICES*LEVEL_SLICE_HIGH_W-1:0] fpd_peak_slice_high_s1;
  reg [2*LEVEL_NIBBLE_LOW_W-1:0] fpd_noise_nibble_low_s2;
  reg [2*LEVEL_NIBBLE_HIGH_W-1:0] fpd_noise_nibble_high_s2;
  reg [2*LEVEL_NIBBLE_LOW_W-1:0] fpd_peak_nibble_low_s2;
  reg [2*LEVEL_NIBBLE_HIGH_W-1:0] fpd_peak_nibble_high_s2;
  // the scaling drops the low bits of the low bytes
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEVEL_BYTE_LOW_W-1:0] fpd_noise_byte_low_s3;
  reg [LEVEL_BYTE_LOW_W-1:0] fpd_peak_byte_low_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEVEL_BYTE_HIGH_W-1:0] fpd_noise_byte_high_s3;
  reg [LEVEL_BYTE_HIGH_W-1:0] fpd_peak_byte_high_s3;
  reg [THRESH_W-1:0] fpd_noise_level_s4;
  reg [THRESH_W-1:0] fpd_peak_level_s4;
  reg [THRESH_W-1:0] fpd_threshold;

  // floor(x * f / 16) and floor(x * f / 256) from the byte products
  wire [THRESH_W-1:0] fpd_noise_level;
  wire [THRESH_W-1:0] fpd_peak_level;
  assign fpd_noise_level = {fpd_noise_byte_high_s3, {(LEVEL_LOW_W - FACTOR_HALF_W) {1'b0}}} +
      {{(THRESH_W - LEVEL_BYTE_LOW_W + FACTOR_HALF_W) {1'b0}},
       fpd_noise_byte_low_s3[LEVEL_BYTE_LOW_W-1:FACTOR_HALF_W]};
  assign fpd_peak_level = {
    {FACTOR_HALF_W{1'b0}}, fpd_peak_byte_high_s3, {(LEVEL_LOW_W - FACTOR_W) {1'b0}}
  } + {{(THRESH_W - LEVEL_BYTE_LOW_W + FACTOR_W) {1'b0}},
       fpd_peak_byte_low_s3[LEVEL_BYTE_LOW_W-1:FACTOR_W]};

  // search-back window, 0 means N/8
  wire [INDEX_W-1:0] fpd_window;
  wire [INDEX_W-1:0] fpd_window_start;
  wire [GROUP_W-1:0] fpd_peak_group;
  wire [LANE_W-1:0] fpd_peak_lane;
  wire [GROUP_W-1:0] fpd_window_span;
  wire fpd_window_wraps;
  assign fpd_window = (fpd_search_back == {INDEX_W{1'b0}}) ? SEARCH_BACK_DEFAULT[INDEX_W-1:0] :
      fpd_search_back;
  assign fpd_window_start = fpd_peak_at - fpd_window;
  assign fpd_peak_group = fpd_peak_at[INDEX_W-1:LANE_W];
  assign fpd_peak_lane = fpd_peak_at[LANE_W-1:0];
  assign fpd_window_span = fpd_peak_group - fpd_window_start[INDEX_W-1:LANE_W];
  assign fpd_window_wraps = (fpd_window_span == {GROUP_W{1'b0}}) &&
      (fpd_window_start[LANE_W-1:0] > fpd_peak_lane);

  integer slice;
  integer pair;

  always @(posedge clk) begin
    if (fpd_state == FPD_THRESH) begin
      for (slice = 0; slice < FACTOR_SLICES; slice = slice + 1) begin
        fpd_noise_slice_low_s1[slice*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W] <=
            fpd_noise_mean[0+:LEVEL_LOW_W] * fpd_noise_factor[slice*FACTOR_SLICE_W+:FACTOR_SLICE_W];
        fpd_noise_slice_high_s1[slice*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W] <=
            fpd_noise_mean[LEVEL_LOW_W+:LEVEL_HIGH_W] *
            fpd_noise_factor[slice*FACTOR_SLICE_W+:FACTOR_SLICE_W];
        fpd_peak_slice_low_s1[slice*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W] <=
            fpd_peak[0+:LEVEL_LOW_W] * fpd_peak_frac[slice*FACTOR_SLICE_W+:FACTOR_SLICE_W];
        fpd_peak_slice_high_s1[slice*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W] <=
            fpd_peak[LEVEL_LOW_W+:LEVEL_HIGH_W] *
            fpd_peak_frac[slice*FACTOR_SLICE_W+:FACTOR_SLICE_W];
      end

      for (pair = 0; pair < 2; pair = pair + 1) begin
        fpd_noise_nibble_low_s2[pair*LEVEL_NIBBLE_LOW_W+:LEVEL_NIBBLE_LOW_W] <=
            {{FACTOR_SLICE_W{1'b0}}, fpd_noise_slice_low_s1[2*pair*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W]} +
            {fpd_noise_slice_low_s1[(2*pair+1)*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W], {FACTOR_SLICE_W{1'b0}}};
        fpd_noise_nibble_high_s2[pair*LEVEL_NIBBLE_HIGH_W+:LEVEL_NIBBLE_HIGH_W] <=
            {{FACTOR_SLICE_W{1'b0}}, fpd_noise_slice_high_s1[2*pair*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W]} +
            {fpd_noise_slice_high_s1[(2*pair+1)*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W], {FACTOR_SLICE_W{1'b0}}};
        fpd_peak_nibble_low_s2[pair*LEVEL_NIBBLE_LOW_W+:LEVEL_NIBBLE_LOW_W] <=
            {{FACTOR_SLICE_W{1'b0}}, fpd_peak_slice_low_s1[2*pair*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W]} +
            {fpd_peak_slice_low_s1[(2*pair+1)*LEVEL_SLICE_LOW_W+:LEVEL_SLICE_LOW_W], {FACTOR_SLICE_W{1'b0}}};
        fpd_peak_nibble_high_s2[pair*LEVEL_NIBBLE_HIGH_W+:LEVEL_NIBBLE_HIGH_W] <=
            {{FACTOR_SLICE_W{1'b0}}, fpd_peak_slice_high_s1[2*pair*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W]} +
            {fpd_peak_slice_high_s1[(2*pair+1)*LEVEL_SLICE_HIGH_W+:LEVEL_SLICE_HIGH_W], {FACTOR_SLICE_W{1'b0}}};
      end

      fpd_noise_byte_low_s3 <= {{FACTOR_HALF_W{1'b0}}, fpd_noise_nibble_low_s2[0+:LEVEL_NIBBLE_LOW_W]} +
          {fpd_noise_nibble_low_s2[LEVEL_NIBBLE_LOW_W+:LEVEL_NIBBLE_LOW_W], {FACTOR_HALF_W{1'b0}}};
      fpd_noise_byte_high_s3 <= {{FACTOR_HALF_W{1'b0}}, fpd_noise_nibble_high_s2[0+:LEVEL_NIBBLE_HIGH_W]} +
          {fpd_noise_nibble_high_s2[LEVEL_NIBBLE_HIGH_W+:LEVEL_NIBBLE_HIGH_W], {FACTOR_HALF_W{1'b0}}};
      fpd_peak_byte_low_s3 <= {{FACTOR_HALF_W{1'b0}}, fpd_peak_nibble_low_s2[0+:LEVEL_NIBBLE_LOW_W]} +
          {fpd_peak_nibble_low_s2[LEVEL_NIBBLE_LOW_W+:LEVEL_NIBBLE_LOW_W], {FACTOR_HALF_W{1'b0}}};
      fpd_peak_byte_high_s3 <= {{FACTOR_HALF_W{1'b0}}, fpd_peak_nibble_high_s2[0+:LEVEL_NIBBLE_HIGH_W]} +
          {fpd_peak_nibble_high_s2[LEVEL_NIBBLE_HIGH_W+:LEVEL_NIBBLE_HIGH_W], {FACTOR_HALF_W{1'b0}}};

      fpd_noise_level_s4 <= fpd_noise_level;
      fpd_peak_level_s4 <= fpd_peak_level;
      fpd_threshold <= (fpd_noise_level_s4 > fpd_peak_level_s4) ? fpd_noise_level_s4 :
          fpd_peak_level_s4;

      fpd_start_group <= fpd_window_start[INDEX_W-1:LANE_W];
      fpd_start_lane <= fpd_window_start[LANE_W-1:0];
      fpd_search_reads <= {2'b00, fpd_window_span} + 1'b1 +
          (fpd_window_wraps ? GROUPS[READS_W-1:0] : {READS_W{1'b0}});
    end
  end

  // Second pass, leading edge

  // lane flags: inside the window and above the threshold
  wire [LANES-1:0] fpd_first_mask;
  wire [LANES-1:0] fpd_last_mask;
  wire [LANES-1:0] fpd_above;
  assign fpd_first_mask = fpd_mag_first ? ({LANES{1'b1}} << fpd_start_lane) : {LANES{1'b1}};
  assign fpd_last_mask = fpd_mag_last ? ({LANES{1'b1}} >> (LANES - 1 - fpd_peak_lane)) :
      {LANES{1'b1}};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_flags
      assign fpd_above[lane] = fpd_first_mask[lane] && fpd_last_mask[lane] &&
          ({{(THRESH_W - MAG_W) {1'b0}}, fpd_mag[lane*MAG_W+:MAG_W]} > fpd_threshold);
    end
  endgenerate

  reg fpd_flags_valid;
  reg [GROUP_W-1:0] fpd_flags_group;
  reg [LANES-1:0] fpd_flags_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_flags_valid <= 1'b0;
      fpd_flags_group <= {GROUP_W{1'b0}};
      fpd_flags_above <= {LANES{1'b0}};
    end else begin
      fpd_flags_valid <= fpd_mag_valid && fpd_mag_search && !fpd_abort;
      fpd_flags_group <= fpd_mag_group;
      fpd_flags_above <= fpd_above;
    end
  end

  // priority encoder on the lowest set lane
  function [LANE_W-1:0] fpd_encode;
    input [LANES-1:0] one_hot;
    integer bit_index;
    begin
      fpd_encode = {LANE_W{1'b0}};
      for (bit_index = 0; bit_index < LANES; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) fpd_encode = bit_index[LANE_W-1:0];
      end
    end
  endfunction

  wire [LANES-1:0] fpd_edge_hot;
  assign fpd_edge_hot = fpd_flags_above & (~fpd_flags_above + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_edge_found <= 1'b0;
      fpd_edge_at <= {INDEX_W{1'b0}};
    end else if ((fpd_state == FPD_IDLE) && fft_cir_done) begin
      fpd_edge_found <= 1'b0;
    end else if (fpd_flags_valid && !fpd_edge_found && (fpd_flags_above != {LANES{1'b0}})) begin
      fpd_edge_found <= 1'b1;
      fpd_edge_at <= {fpd_flags_group, fpd_encode(fpd_edge_hot)};
    end
  end

  // Third read and interpolation

  // The window read is the only one whose data go to the interpolator raw.
  reg [CIR_RD_LAT-1:0] fpd_raw_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_rd_window <= 1'b0;
      fpd_raw_valid <= {CIR_RD_LAT{1'b0}};
      fpd_raw_second <= 1'b0;
      fpd_interp_start <= 1'b0;
    end else begin
      fpd_rd_window <= (fpd_state == FPD_WINDOW) && !fpd_abort;
      fpd_raw_valid <= {
        fpd_raw_valid[CIR_RD_LAT-2:0], fpd_cir_rd_en && fpd_rd_window && !fpd_abort
      };
      fpd_interp_start <= fpd_raw_valid[CIR_RD_LAT-1] && fpd_raw_second && !fpd_abort;
      if (fpd_raw_valid[CIR_RD_LAT-1]) begin
        fpd_raw_second <= !fpd_raw_second;
      end
      if (fpd_abort) begin
        fpd_raw_valid  <= {CIR_RD_LAT{1'b0}};
        fpd_raw_second <= 1'b0;
      end
    end
  end

  // Sample k of the window is e - 1 + k. It comes from the first group when
  // its lane does not wrap past 15, else from the second.
  reg [INTERP_TAPS*CIR_WORD_W-1:0] fpd_interp_samples;

  genvar sample;
  generate
    for (sample = 0; sample < INTERP_TAPS; sample = sample + 1) begin : g_window
      wire [LANE_W:0] fpd_pick;
      wire fpd_pick_late;
      assign fpd_pick = {1'b0, fpd_window_lane} + sample;
      assign fpd_pick_late = fpd_pick[LANE_W];

      always @(posedge clk) begin
        if (fpd_raw_valid[CIR_RD_LAT-1] && (fpd_raw_second == fpd_pick_late)) begin
          fpd_interp_samples[sample*CIR_WORD_W+:CIR_WORD_W] <=
              cir_rd_data[fpd_pick[LANE_W-1:0]*CIR_WORD_W+:CIR_WORD_W];
        end
      end
    end
  endgenerate

  // The core has no abort. After a receive reset it finishes on its own,
  // and its done is then ignored.

  sfu_fpd_interp_core #(
      .FFT_N(FFT_N)
  ) u_interp (
      .clk(clk),
      .rst_n(rst_n),
      .fpd_interp_start(fpd_interp_start),
      .fpd_interp_edge_index(fpd_edge_at),
      .fpd_interp_samples(fpd_interp_samples),
      .fpd_interp_busy(fpd_interp_busy),
      .fpd_interp_done(fpd_interp_done),
      .fpd_interp_first_path(fpd_interp_position)
  );

endmodule
