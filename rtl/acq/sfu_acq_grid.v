// Read-side grid of the accumulator.
// We start grid symbol 0 when the b0 sample leaves the delay buffer, count
// symbols and predict the timing drift from the carrier step. Each time the
// predicted drift since b0 passes half a sample, the last cycle of a symbol
// drops or repeats one sample. After a marker the grid runs on to the next
// boundary, which fixes jm.

module sfu_acq_grid #(
    parameter FFT_N = 1024,
    parameter ACC_WIDTH = 20
) (
    clk,
    rst_n,
    acq_grid_restart,
    acq_grid_b0,
    acq_grid_stop,
    acq_grid_delay,
    acq_grid_step,
    acq_grid_acc_target,
    cfg_drift_ratio,
    acq_grid_drop,
    acq_grid_repeat,
    acq_grid_drop_next,
    acq_grid_repeat_next,
    acq_grid_acc_en,
    acq_grid_acc_first,
    acq_grid_acc_pos,
    acq_grid_end,
    acq_grid_jm,
    acq_grid_kused,
    acq_grid_slip_sum
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire acq_grid_restart;
  input wire acq_grid_b0;
  input wire acq_grid_stop;
  input wire [ACQ_DLY_CW-1:0] acq_grid_delay;
  input wire [ACQ_STEP_W-1:0] acq_grid_step;
  input wire [SYM_COUNT_W-1:0] acq_grid_acc_target;
  input wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output reg acq_grid_drop;
  output reg acq_grid_repeat;
  output wire acq_grid_drop_next;
  output wire acq_grid_repeat_next;
  output wire acq_grid_acc_en;
  output wire acq_grid_acc_first;
  output wire [ACQ_CYC_W-1:0] acq_grid_acc_pos;
  output reg acq_grid_end;
  output reg [SYM_COUNT_W-1:0] acq_grid_jm;
  output reg [SYM_COUNT_W-1:0] acq_grid_kused;
  output reg signed [SLIP_SUM_W-1:0] acq_grid_slip_sum;

  localparam [ACQ_CYC_W-1:0] LAST_POS = {ACQ_CYC_W{1'b1}};
  localparam signed [ACQ_DRIFT_W-1:0] HALF_SAMPLE = 1 <<< (ACQ_DRIFT_FRAC - 1);
  localparam signed [ACQ_DRIFT_W-1:0] ONE_SAMPLE = 1 <<< ACQ_DRIFT_FRAC;

  // drift per symbol, 2^-24 samples
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] acq_drift_product;
  reg signed [ACQ_DRIFT_W-1:0] acq_drift_per_symbol_s5;

  sfu_acq_mul #(
      .A_W(ACQ_STEP_W),
      .B_W(DRIFT_RATIO_W + 1)
  ) u_drift_mul (
      .clk(clk),
      .acq_mul_a(acq_grid_step),
      .acq_mul_b({1'b0, cfg_drift_ratio}),
      .acq_mul_product(acq_drift_product)
  );

  // Bits above the residual width are sign copies, since the drift is at most half a sample.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] acq_drift_scaled = acq_drift_product >>> ACQ_DRIFT_SHIFT;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    acq_drift_per_symbol_s5 <= acq_drift_scaled[ACQ_DRIFT_W-1:0];
  end

  // countdown to b0 and grid position
  reg acq_counting;
  reg [ACQ_DLY_CW-1:0] acq_countdown;
  reg acq_active;
  reg acq_stop_pending;
  reg [ACQ_CYC_W-1:0] acq_position;
  reg [SYM_COUNT_W-1:0] acq_symbol;
  reg acq_symbol_acc;
  reg [SYM_COUNT_W-1:0] acq_acc_count;
  reg signed [ACQ_DRIFT_W-1:0] acq_residual;
  reg signed [ACQ_DRIFT_W-1:0] acq_residual_s1;
  reg signed [ACQ_SLIP_W-1:0] acq_slip_now;
  reg [1:0] acq_slip_next;
  wire [ACQ_DRIFT_W-1:0] acq_residual_next;

  sfu_acq_add #(
      .WIDTH(ACQ_DRIFT_W)
  ) u_residual_sub (
      .acq_add_a(acq_residual),
      .acq_add_b(~acq_drift_per_symbol_s5),
      .acq_add_carry(1'b1),
      .acq_add_sum(acq_residual_next)
  );

  wire acq_boundary = (acq_counting && (acq_countdown == {ACQ_DLY_CW{1'b0}})) || (acq_active && (acq_position == LAST_POS));
  wire [SYM_COUNT_W-1:0] acq_next_symbol = acq_active ? acq_symbol + 1'b1 : {SYM_COUNT_W{1'b0}};
  wire acq_next_acc = acq_next_symbol < acq_grid_acc_target;
  wire signed [ACQ_SLIP_W-1:0] acq_slip_step = acq_slip_next[0] ? 1 : (acq_slip_next[1] ? -1 : 0);
  wire signed [ACQ_SLIP_W-1:0] acq_next_slip = acq_active ? acq_slip_now + acq_slip_step : {ACQ_SLIP_W{1'b0}};
  wire signed [SLIP_SUM_W-1:0] acq_next_slip_ext = {
    {(SLIP_SUM_W - ACQ_SLIP_W) {acq_next_slip[ACQ_SLIP_W-1]}}, acq_next_slip
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_counting <= 1'b0;
      acq_countdown <= {ACQ_DLY_CW{1'b0}};
      acq_active <= 1'b0;
      acq_stop_pending <= 1'b0;
      acq_position <= {ACQ_CYC_W{1'b0}};
      acq_symbol <= {SYM_COUNT_W{1'b0}};
      acq_symbol_acc <= 1'b0;
      acq_acc_count <= {SYM_COUNT_W{1'b0}};
      acq_residual <= {ACQ_DRIFT_W{1'b0}};
      acq_residual_s1 <= {ACQ_DRIFT_W{1'b0}};
      acq_slip_now <= {ACQ_SLIP_W{1'b0}};
      acq_slip_next <= 2'b00;
      acq_grid_end <= 1'b0;
      acq_grid_jm <= {SYM_COUNT_W{1'b0}};
      acq_grid_kused <= {SYM_COUNT_W{1'b0}};
      acq_grid_slip_sum <= {SLIP_SUM_W{1'b0}};
    end else begin
      acq_grid_end <= 1'b0;
      if (acq_grid_restart) begin
        acq_counting <= 1'b0;
        acq_active <= 1'b0;
        acq_stop_pending <= 1'b0;
        acq_symbol_acc <= 1'b0;
      end else if (acq_grid_b0) begin
        acq_counting <= 1'b1;
        acq_countdown <= acq_grid_delay - {{(ACQ_DLY_CW - 2) {1'b0}}, 2'd3};
        acq_active <= 1'b0;
        acq_stop_pending <= 1'b0;
        acq_acc_count <= {SYM_COUNT_W{1'b0}};
        acq_grid_slip_sum <= {SLIP_SUM_W{1'b0}};
        acq_residual <= {ACQ_DRIFT_W{1'b0}};
        acq_slip_now <= {ACQ_SLIP_W{1'b0}};
        acq_slip_next <= 2'b00;
      end else begin
        if (acq_grid_stop) begin
          acq_stop_pending <= 1'b1;
        end
        if (acq_counting && !acq_boundary) begin
          acq_countdown <= acq_countdown - 1'b1;
        end
        if (acq_active && !acq_boundary) begin
          acq_position <= acq_position + 1'b1;
        end

        // symbol boundary
        if (acq_boundary) begin
          acq_counting <= 1'b0;
          if (acq_stop_pending || acq_grid_stop) begin
            acq_active <= 1'b0;
            acq_symbol_acc <= 1'b0;
            acq_grid_end <= 1'b1;
            acq_grid_jm <= acq_next_symbol;
            acq_grid_kused <= acq_acc_count;
          end else begin
            acq_active <= 1'b1;
            acq_position <= {ACQ_CYC_W{1'b0}};
            acq_symbol <= acq_next_symbol;
            acq_symbol_acc <= acq_next_acc;
            acq_slip_now <= acq_next_slip;
            acq_slip_next <= 2'b00;
            if (acq_next_acc) begin
              acq_acc_count <= acq_acc_count + 1'b1;
              acq_grid_slip_sum <= acq_grid_slip_sum + acq_next_slip_ext;
            end
          end
        end

        // slip for the next boundary
        if (acq_active && (acq_position == {{(ACQ_CYC_W - 1) {1'b0}}, 1'b1})) begin
          acq_residual_s1 <= acq_residual_next;
        end
        if (acq_active && (acq_position == {{(ACQ_CYC_W - 2) {1'b0}}, 2'b10})) begin
          if (acq_residual_s1 > HALF_SAMPLE) begin
            acq_slip_next <= 2'b01;
            acq_residual  <= acq_residual_s1 - ONE_SAMPLE;
          end else if (acq_residual_s1 < -HALF_SAMPLE) begin
            acq_slip_next <= 2'b10;
            acq_residual  <= acq_residual_s1 + ONE_SAMPLE;
          end else begin
            acq_slip_next <= 2'b00;
            acq_residual  <= acq_residual_s1;
          end
        end
      end
    end
  end

  // slip strobes for the last cycle of a symbol
  // They are registered a cycle ahead because they steer the whole sample
  // queue of the delay buffer.
  wire acq_before_last = acq_active && (acq_position == LAST_POS - 1'b1) && !acq_grid_restart && !acq_grid_b0;
  assign acq_grid_drop_next   = acq_before_last && acq_slip_next[0];
  assign acq_grid_repeat_next = acq_before_last && acq_slip_next[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_grid_drop   <= 1'b0;
      acq_grid_repeat <= 1'b0;
    end else begin
      acq_grid_drop   <= acq_grid_drop_next;
      acq_grid_repeat <= acq_grid_repeat_next;
    end
  end
  assign acq_grid_acc_en = acq_active && acq_symbol_acc;
  assign acq_grid_acc_first = acq_symbol == {SYM_COUNT_W{1'b0}};
  assign acq_grid_acc_pos = acq_position;

endmodule
