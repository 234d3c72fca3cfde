// First-path search over the window taps' sums, in one pass.
// We read the taps from the last to the first and mark each one that is above
// the noise threshold and above the peak fraction of the largest E read so
// far. The earliest marked tap is the first tap above the full threshold,
// because the strongest tap is marked whenever any tap passes and every tap
// before it is judged against the final peak. The path tap is then read once
// more for its sums.

module sfu_aoa_angle_search #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    search_start,
    search_abort,
    cfg_noise_factor,
    cfg_peak_frac,
    aoa_xprod_noise,

    aoa_angle_rd_tap,
    aoa_xprod_rd_p_re,
    aoa_xprod_rd_p_im,
    aoa_xprod_rd_e_a,
    aoa_xprod_rd_e_b,

    search_done,
    search_found,
    search_tap,
    search_p_re,
    search_p_im,
    search_e_a,
    search_e_b,
    search_energy
);

  // The shared size list also sizes the accumulator, which we never use.
  localparam ACC_WIDTH = 20;

  // The shared lists hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_angle.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire search_start;
  input wire search_abort;
  input wire [FACTOR_W-1:0] cfg_noise_factor;
  input wire [FACTOR_W-1:0] cfg_peak_frac;
  input wire [AOA_FLOOR_W-1:0] aoa_xprod_noise;

  output reg [AOA_TAP_INDEX_W-1:0] aoa_angle_rd_tap;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_re;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_p_im;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_a;
  input wire [AOA_SUM_W-1:0] aoa_xprod_rd_e_b;

  output reg search_done;
  output reg search_found;
  output reg [AOA_TAP_INDEX_W-1:0] search_tap;
  output reg [AOA_SUM_W-1:0] search_p_re;
  output reg [AOA_SUM_W-1:0] search_p_im;
  output reg [AOA_SUM_W-1:0] search_e_a;
  output reg [AOA_SUM_W-1:0] search_e_b;
  output reg [AOA_E_W-1:0] search_energy;

  localparam integer LAST_TAP_VALUE = WINDOW - 1;
  localparam [AOA_TAP_INDEX_W-1:0] LAST_TAP = LAST_TAP_VALUE[AOA_TAP_INDEX_W-1:0];
  localparam PRODUCT_W = AOA_FACTOR_PRODUCT_W;
  localparam LOW_W = AOA_FACTOR_LOW_W;
  localparam HIGH_W = AOA_E_W - LOW_W;
  localparam LOW_PRODUCT_W = LOW_W + FACTOR_W;
  localparam HIGH_PRODUCT_W = HIGH_W + FACTOR_W;

  // Read sequencer

  reg search_rd_scan;
  reg search_rd_last;
  reg search_rd_path;

  // the port's data belongs to the address of the cycle before
  reg search_port_scan;
  reg search_port_last;
  reg search_port_path;
  reg [AOA_TAP_INDEX_W-1:0] search_port_tap;

  // frame settings
  reg [FACTOR_W-1:0] search_noise_factor;
  reg [FACTOR_W-1:0] search_peak_frac;
  reg [AOA_FLOOR_W-1:0] search_noise;

  // candidate
  reg search_marked;
  reg [AOA_TAP_INDEX_W-1:0] search_candidate;

  // judgment of the scan's last tap, tap 0
  reg search_valid_s4;
  reg search_last_s4;
  reg search_mark_s4;
  reg [AOA_TAP_INDEX_W-1:0] search_tap_s4;

  wire search_path_known = search_valid_s4 && search_last_s4;
  wire search_path_any = search_marked || search_mark_s4;
  wire [AOA_TAP_INDEX_W-1:0] search_path_tap = search_mark_s4 ? search_tap_s4 : search_candidate;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_angle_rd_tap <= {AOA_TAP_INDEX_W{1'b0}};
      search_rd_scan <= 1'b0;
      search_rd_last <= 1'b0;
      search_rd_path <= 1'b0;
      search_port_scan <= 1'b0;
      search_port_last <= 1'b0;
      search_port_path <= 1'b0;
      search_port_tap <= {AOA_TAP_INDEX_W{1'b0}};
      search_noise_factor <= {FACTOR_W{1'b0}};
      search_peak_frac <= {FACTOR_W{1'b0}};
      search_noise <= {AOA_FLOOR_W{1'b0}};
      search_marked <= 1'b0;
      search_candidate <= {AOA_TAP_INDEX_W{1'b0}};
      search_done <= 1'b0;
      search_found <= 1'b0;
      search_tap <= {AOA_TAP_INDEX_W{1'b0}};
    end else begin
      search_done <= 1'b0;
      search_rd_last <= 1'b0;
      search_rd_path <= 1'b0;
      search_port_scan <= search_rd_scan && !search_abort;
      search_port_last <= search_rd_last;
      search_port_path <= search_rd_path && !search_abort;
      search_port_tap <= aoa_angle_rd_tap;

      if (search_abort) begin
        search_rd_scan <= 1'b0;
      end else if (search_start) begin
        // the scan runs from the last tap down to tap 0
        aoa_angle_rd_tap <= LAST_TAP;
        search_rd_scan <= 1'b1;
        search_noise_factor <= cfg_noise_factor;
        search_peak_frac <= cfg_peak_frac;
        search_noise <= aoa_xprod_noise;
        search_marked <= 1'b0;
      end else begin
        if (search_rd_scan) begin
          if (aoa_angle_rd_tap == {AOA_TAP_INDEX_W{1'b0}}) begin
            search_rd_scan <= 1'b0;
          end else begin
            aoa_angle_rd_tap <= aoa_angle_rd_tap - 1'b1;
            search_rd_last   <= (aoa_angle_rd_tap == {{(AOA_TAP_INDEX_W - 1) {1'b0}}, 1'b1});
          end
        end

        if (search_valid_s4 && search_mark_s4) begin
          search_marked <= 1'b1;
          search_candidate <= search_tap_s4;
        end

        // read the path tap again, or end without a path
        if (search_path_known) begin
          if (search_path_any) begin
            aoa_angle_rd_tap <= search_path_tap;
            search_rd_path   <= 1'b1;
          end else begin
            search_done  <= 1'b1;
            search_found <= 1'b0;
            search_tap   <= {AOA_TAP_INDEX_W{1'b0}};
          end
        end

        if (search_port_path) begin
          search_done  <= 1'b1;
          search_found <= 1'b1;
          search_tap   <= search_port_tap;
        end
      end
    end
  end

  // path sums
  always @(posedge clk) begin
    if (search_port_path) begin
      search_p_re <= aoa_xprod_rd_p_re;
      search_p_im <= aoa_xprod_rd_p_im;
      search_e_a <= aoa_xprod_rd_e_a;
      search_e_b <= aoa_xprod_rd_e_b;
      search_energy <= {1'b0, aoa_xprod_rd_e_a} + {1'b0, aoa_xprod_rd_e_b};
    end
  end

  // Noise threshold (q_n * F) >> 4, ready three cycles after the start

  reg [LOW_PRODUCT_W-1:4] search_noise_low;
  reg [HIGH_PRODUCT_W-1:0] search_noise_high;
  reg [AOA_NOISE_THRESHOLD_W-1:0] search_threshold;

  wire [HIGH_PRODUCT_W-1:0] search_noise_upper = search_noise_high +
      {{(HIGH_PRODUCT_W - FACTOR_W) {1'b0}}, search_noise_low[LOW_PRODUCT_W-1:LOW_W]};

  // the four bits below the shift are dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_PRODUCT_W-1:0] search_noise_low_product = search_noise_factor * search_noise[LOW_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    search_noise_low  <= search_noise_low_product[LOW_PRODUCT_W-1:4];
    search_noise_high <= search_noise_factor * search_noise[AOA_FLOOR_W-1:LOW_W];
    search_threshold  <= {search_noise_upper, search_noise_low[LOW_W-1:4]};
  end

  // Scan pipeline: E, q_p * E in two stages, then the judgment

  reg search_valid_s1;
  reg search_last_s1;
  reg [AOA_TAP_INDEX_W-1:0] search_tap_s1;
  reg [AOA_E_W-1:0] search_energy_s1;

  reg search_valid_s2;
  reg search_last_s2;
  reg [AOA_TAP_INDEX_W-1:0] search_tap_s2;
  reg [AOA_E_W-1:0] search_energy_s2;
  reg [LOW_PRODUCT_W-1:0] search_peak_low_s2;
  reg [HIGH_PRODUCT_W-1:0] search_peak_high_s2;

  reg search_valid_s3;
  reg search_last_s3;
  reg [AOA_TAP_INDEX_W-1:0] search_tap_s3;
  reg [AOA_E_W-1:0] search_energy_s3;
  reg [PRODUCT_W-1:0] search_peak_product_s3;

  // largest q_p * E of the taps judged so far
  reg [PRODUCT_W-1:0] search_peak;

  wire [HIGH_PRODUCT_W-1:0] search_peak_upper_s2 = search_peak_high_s2 +
      {{(HIGH_PRODUCT_W - FACTOR_W) {1'b0}}, search_peak_low_s2[LOW_PRODUCT_W-1:LOW_W]};
  wire [PRODUCT_W-1:0] search_energy_scaled_s3 = {search_energy_s3, {AOA_PEAK_SHIFT{1'b0}}};
  wire [AOA_NOISE_THRESHOLD_W-1:0] search_energy_wide_s3 = {
    {(AOA_NOISE_THRESHOLD_W - AOA_E_W) {1'b0}}, search_energy_s3
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_s1 <= 1'b0;
      search_valid_s2 <= 1'b0;
      search_valid_s3 <= 1'b0;
      search_valid_s4 <= 1'b0;
      search_last_s1 <= 1'b0;
      search_last_s2 <= 1'b0;
      search_last_s3 <= 1'b0;
      search_last_s4 <= 1'b0;
      search_mark_s4 <= 1'b0;
      search_tap_s4 <= {AOA_TAP_INDEX_W{1'b0}};
      search_peak <= {PRODUCT_W{1'b0}};
    end else begin
      search_valid_s1 <= search_port_scan && !search_abort;
      search_valid_s2 <= search_valid_s1 && !search_abort;
      search_valid_s3 <= search_valid_s2 && !search_abort;
      search_valid_s4 <= search_valid_s3 && !search_abort;
      search_last_s1 <= search_port_last;
      search_last_s2 <= search_last_s1;
      search_last_s3 <= search_last_s2;
      search_last_s4 <= search_last_s3;
      search_tap_s4 <= search_tap_s3;

      // 256 * E(k) > q_p * E(j) for every j after k
      search_mark_s4 <= (search_energy_wide_s3 > search_threshold) &&
          (search_energy_scaled_s3 > search_peak);
      if (search_start) begin
        search_peak <= {PRODUCT_W{1'b0}};
      end else if (search_valid_s3 && (search_peak_product_s3 > search_peak)) begin
        search_peak <= search_peak_product_s3;
      end
    end
  end

  always @(posedge clk) begin
    search_tap_s1 <= search_port_tap;
    search_energy_s1 <= {1'b0, aoa_xprod_rd_e_a} + {1'b0, aoa_xprod_rd_e_b};

    search_tap_s2 <= search_tap_s1;
    search_energy_s2 <= search_energy_s1;
    search_peak_low_s2 <= search_peak_frac * search_energy_s1[LOW_W-1:0];
    search_peak_high_s2 <= search_peak_frac * search_energy_s1[AOA_E_W-1:LOW_W];

    search_tap_s3 <= search_tap_s2;
    search_energy_s3 <= search_energy_s2;
    search_peak_product_s3 <= {search_peak_upper_s2, search_peak_low_s2[LOW_W-1:0]};
  end

endmodule
