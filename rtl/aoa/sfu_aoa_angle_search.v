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

  // The path's sums hold from done until the next search, and E from two
  // cycles after done.
  output reg search_done;
  output reg search_found;
  output reg [AOA_TAP_INDEX_W-1:0] search_tap;
  output reg [AOA_SUM_W-1:0] search_p_re;
  output reg [AOA_SUM_W-1:0] search_p_im;
  output wire [AOA_SUM_W-1:0] search_e_a;
  output wire [AOA_SUM_W-1:0] search_e_b;
  output reg [AOA_E_W-1:0] search_energy;

  localparam integer LAST_TAP_VALUE = WINDOW - 1;
  localparam [AOA_TAP_INDEX_W-1:0] LAST_TAP = LAST_TAP_VALUE[AOA_TAP_INDEX_W-1:0];
  localparam PRODUCT_W = AOA_FACTOR_PRODUCT_W;
  localparam SCAN_STAGES = 7;

  // Read sequencer

  reg search_rd_scan;
  reg search_rd_last;
  reg search_rd_path;

  // the port's data belongs to the address of the cycle before
  reg search_port_scan;
  reg search_port_last;
  reg search_port_path;
  reg [AOA_TAP_INDEX_W-1:0] search_port_tap;
  reg search_path_s2;
  reg search_path_s3;

  // frame settings
  reg [FACTOR_W-1:0] search_noise_factor;
  reg [FACTOR_W-1:0] search_peak_frac;
  reg [AOA_FLOOR_W-1:0] search_noise;

  // candidate
  reg search_marked;
  reg [AOA_TAP_INDEX_W-1:0] search_candidate;

  // scan pipeline: port data at s1, E at s3, q_p * E at s6, the mark at s7
  reg [SCAN_STAGES:1] search_scan_valid;
  reg [SCAN_STAGES:1] search_scan_last;
  reg [AOA_TAP_INDEX_W-1:0] search_scan_tap[1:SCAN_STAGES];
  reg [AOA_SUM_W-1:0] search_e_a_s1;
  reg [AOA_SUM_W-1:0] search_e_b_s1;
  wire [AOA_E_W-1:0] search_energy_s3;
  reg [AOA_E_W-1:0] search_energy_s4;
  reg [AOA_E_W-1:0] search_energy_s5;
  reg [AOA_E_W-1:0] search_energy_s6;
  wire [PRODUCT_W-1:0] search_peak_product_s6;
  reg search_mark_s7;

  // largest q_p * E of the taps judged so far
  reg [PRODUCT_W-1:0] search_peak;

  // (q_n * F) >> 4, ready five cycles after the start
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] search_noise_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AOA_NOISE_THRESHOLD_W-1:0] search_threshold = search_noise_product[PRODUCT_W-1:4];

  wire search_valid_s7 = search_scan_valid[SCAN_STAGES];
  wire search_last_s7 = search_scan_last[SCAN_STAGES];
  wire [AOA_TAP_INDEX_W-1:0] search_tap_s7 = search_scan_tap[SCAN_STAGES];
  wire search_path_known = search_valid_s7 && search_last_s7;
  wire search_path_any = search_marked || search_mark_s7;
  wire [AOA_TAP_INDEX_W-1:0] search_path_tap = search_mark_s7 ? search_tap_s7 : search_candidate;

  assign search_e_a = search_e_a_s1;
  assign search_e_b = search_e_b_s1;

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
      search_path_s2 <= 1'b0;
      search_path_s3 <= 1'b0;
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
      search_path_s2 <= search_done && search_found;
      search_path_s3 <= search_path_s2;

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

        if (search_valid_s7 && search_mark_s7) begin
          search_marked <= 1'b1;
          search_candidate <= search_tap_s7;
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

  // Port data, every read

  always @(posedge clk) begin
    search_e_a_s1 <= aoa_xprod_rd_e_a;
    search_e_b_s1 <= aoa_xprod_rd_e_b;
    if (search_port_path) begin
      search_p_re <= aoa_xprod_rd_p_re;
      search_p_im <= aoa_xprod_rd_p_im;
    end
    if (search_path_s3) begin
      search_energy <= search_energy_s3;
    end
  end

  // E in two stages

  sfu_aoa_add #(
      .WIDTH(AOA_E_W)
  ) u_energy (
      .clk(clk),
      .aoa_add_a({1'b0, search_e_a_s1}),
      .aoa_add_b({1'b0, search_e_b_s1}),
      .aoa_add_sum(search_energy_s3)
  );

  // q_p * E and q_n * F in three stages

  sfu_aoa_factor_mul #(
      .VALUE_W(AOA_E_W)
  ) u_peak_product (
      .clk(clk),
      .aoa_factor(search_peak_frac),
      .aoa_factor_value(search_energy_s3),
      .aoa_factor_product(search_peak_product_s6)
  );

  sfu_aoa_factor_mul #(
      .VALUE_W(AOA_FLOOR_W)
  ) u_noise_product (
      .clk(clk),
      .aoa_factor(search_noise_factor),
      .aoa_factor_value(search_noise),
      .aoa_factor_product(search_noise_product)
  );

  // Judgment: 256 * E(k) > q_p * E(j) for every j after k

  wire [PRODUCT_W-1:0] search_energy_scaled_s6 = {search_energy_s6, {AOA_PEAK_SHIFT{1'b0}}};
  wire [AOA_NOISE_THRESHOLD_W-1:0] search_energy_wide_s6 = {
    {(AOA_NOISE_THRESHOLD_W - AOA_E_W) {1'b0}}, search_energy_s6
  };

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_scan_valid <= {SCAN_STAGES{1'b0}};
      search_scan_last <= {SCAN_STAGES{1'b0}};
      search_mark_s7 <= 1'b0;
      search_peak <= {PRODUCT_W{1'b0}};
    end else begin
      search_scan_valid <= {search_scan_valid[SCAN_STAGES-1:1], search_port_scan} &
          {SCAN_STAGES{!search_abort}};
      search_scan_last <= {search_scan_last[SCAN_STAGES-1:1], search_port_last};
      search_mark_s7 <= (search_energy_wide_s6 > search_threshold) &&
          (search_energy_scaled_s6 > search_peak);
      if (search_start) begin
        search_peak <= {PRODUCT_W{1'b0}};
      end else if (search_scan_valid[SCAN_STAGES-1] && (search_peak_product_s6 > search_peak)) begin
        search_peak <= search_peak_product_s6;
      end
    end
  end

  always @(posedge clk) begin
    search_scan_tap[1] <= search_port_tap;
    for (s = 2; s <= SCAN_STAGES; s = s + 1) begin
      search_scan_tap[s] <= search_scan_tap[s-1];
    end
    search_energy_s4 <= search_energy_s3;
    search_energy_s5 <= search_energy_s4;
    search_energy_s6 <= search_energy_s5;
  end

endmodule
