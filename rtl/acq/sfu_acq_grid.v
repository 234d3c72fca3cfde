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
    grid_restart,
    grid_b0,
    grid_stop,
    grid_delay,
    grid_step,
    grid_acc_target,
    cfg_drift_ratio,
    grid_drop,
    grid_repeat,
    grid_acc_en,
    grid_acc_first,
    grid_acc_pos,
    grid_end,
    grid_jm,
    grid_kused,
    grid_slip_sum
);

  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_derived.vh"
  `include "sfu_acq.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire grid_restart;
  input wire grid_b0;
  input wire grid_stop;
  input wire [ACQ_DLY_CW-1:0] grid_delay;
  input wire [ACQ_STEP_W-1:0] grid_step;
  input wire [SYM_COUNT_W-1:0] grid_acc_target;
  input wire [DRIFT_RATIO_W-1:0] cfg_drift_ratio;
  output reg grid_drop;
  output reg grid_repeat;
  output wire grid_acc_en;
  output wire grid_acc_first;
  output wire [ACQ_CYC_W-1:0] grid_acc_pos;
  output reg grid_end;
  output reg [SYM_COUNT_W-1:0] grid_jm;
  output reg [SYM_COUNT_W-1:0] grid_kused;
  output reg signed [SLIP_SUM_W-1:0] grid_slip_sum;

  localparam [ACQ_CYC_W-1:0] LAST_POS = {ACQ_CYC_W{1'b1}};
  localparam signed [ACQ_DRIFT_W-1:0] HALF_SAMPLE = 1 <<< (ACQ_DRIFT_FRAC - 1);
  localparam signed [ACQ_DRIFT_W-1:0] ONE_SAMPLE = 1 <<< ACQ_DRIFT_FRAC;

  // drift per symbol, 2^-24 samples
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] drift_product;
  reg signed [ACQ_DRIFT_W-1:0] drift_per_symbol;

  sfu_acq_mul #(
      .A_W(ACQ_STEP_W),
      .B_W(DRIFT_RATIO_W + 1)
  ) u_drift_mul (
      .clk(clk),
      .mul_a(grid_step),
      .mul_b({1'b0, cfg_drift_ratio}),
      .mul_product(drift_product)
  );

  // Bits above the residual width are sign copies, since the drift is at most half a sample.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACQ_STEP_W+DRIFT_RATIO_W:0] drift_scaled = drift_product >>> ACQ_DRIFT_SHIFT;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    drift_per_symbol <= drift_scaled[ACQ_DRIFT_W-1:0];
  end

  // countdown to b0 and grid position
  reg counting;
  reg [ACQ_DLY_CW-1:0] countdown;
  reg active;
  reg stop_pending;
  reg [ACQ_CYC_W-1:0] position;
  reg [SYM_COUNT_W-1:0] symbol;
  reg symbol_acc;
  reg [SYM_COUNT_W-1:0] acc_count;
  reg signed [ACQ_DRIFT_W-1:0] residual;
  reg signed [ACQ_DRIFT_W-1:0] residual_s1;
  reg signed [ACQ_SLIP_W-1:0] slip_now;
  reg [1:0] slip_next;

  wire boundary = (counting && (countdown == {ACQ_DLY_CW{1'b0}})) || (active && (position == LAST_POS));
  wire [SYM_COUNT_W-1:0] next_symbol = active ? symbol + 1'b1 : {SYM_COUNT_W{1'b0}};
  wire next_acc = next_symbol < grid_acc_target;
  wire signed [ACQ_SLIP_W-1:0] slip_step = slip_next[0] ? 1 : (slip_next[1] ? -1 : 0);
  wire signed [ACQ_SLIP_W-1:0] next_slip = active ? slip_now + slip_step : {ACQ_SLIP_W{1'b0}};
  wire signed [SLIP_SUM_W-1:0] next_slip_ext = {
    {(SLIP_SUM_W - ACQ_SLIP_W) {next_slip[ACQ_SLIP_W-1]}}, next_slip
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= 1'b0;
      countdown <= {ACQ_DLY_CW{1'b0}};
      active <= 1'b0;
      stop_pending <= 1'b0;
      position <= {ACQ_CYC_W{1'b0}};
      symbol <= {SYM_COUNT_W{1'b0}};
      symbol_acc <= 1'b0;
      acc_count <= {SYM_COUNT_W{1'b0}};
      residual <= {ACQ_DRIFT_W{1'b0}};
      residual_s1 <= {ACQ_DRIFT_W{1'b0}};
      slip_now <= {ACQ_SLIP_W{1'b0}};
      slip_next <= 2'b00;
      grid_end <= 1'b0;
      grid_jm <= {SYM_COUNT_W{1'b0}};
      grid_kused <= {SYM_COUNT_W{1'b0}};
      grid_slip_sum <= {SLIP_SUM_W{1'b0}};
    end else begin
      grid_end <= 1'b0;
      if (grid_restart) begin
        counting <= 1'b0;
        active <= 1'b0;
        stop_pending <= 1'b0;
        symbol_acc <= 1'b0;
      end else if (grid_b0) begin
        counting <= 1'b1;
        countdown <= grid_delay - {{(ACQ_DLY_CW - 2) {1'b0}}, 2'd3};
        active <= 1'b0;
        stop_pending <= 1'b0;
        acc_count <= {SYM_COUNT_W{1'b0}};
        grid_slip_sum <= {SLIP_SUM_W{1'b0}};
        residual <= {ACQ_DRIFT_W{1'b0}};
        slip_now <= {ACQ_SLIP_W{1'b0}};
        slip_next <= 2'b00;
      end else begin
        if (grid_stop) begin
          stop_pending <= 1'b1;
        end
        if (counting && !boundary) begin
          countdown <= countdown - 1'b1;
        end
        if (active && !boundary) begin
          position <= position + 1'b1;
        end

        // symbol boundary
        if (boundary) begin
          counting <= 1'b0;
          if (stop_pending || grid_stop) begin
            active <= 1'b0;
            symbol_acc <= 1'b0;
            grid_end <= 1'b1;
            grid_jm <= next_symbol;
            grid_kused <= acc_count;
          end else begin
            active <= 1'b1;
            position <= {ACQ_CYC_W{1'b0}};
            symbol <= next_symbol;
            symbol_acc <= next_acc;
            slip_now <= next_slip;
            slip_next <= 2'b00;
            if (next_acc) begin
              acc_count <= acc_count + 1'b1;
              grid_slip_sum <= grid_slip_sum + next_slip_ext;
            end
          end
        end

        // slip for the next boundary
        if (active && (position == {{(ACQ_CYC_W - 1) {1'b0}}, 1'b1})) begin
          residual_s1 <= residual - drift_per_symbol;
        end
        if (active && (position == {{(ACQ_CYC_W - 2) {1'b0}}, 2'b10})) begin
          if (residual_s1 > HALF_SAMPLE) begin
            slip_next <= 2'b01;
            residual  <= residual_s1 - ONE_SAMPLE;
          end else if (residual_s1 < -HALF_SAMPLE) begin
            slip_next <= 2'b10;
            residual  <= residual_s1 + ONE_SAMPLE;
          end else begin
            slip_next <= 2'b00;
            residual  <= residual_s1;
          end
        end
      end
    end
  end

  // slip strobes for the last cycle of a symbol
  // They are registered a cycle ahead because they steer the whole sample
  // queue of the delay buffer.
  wire before_last = active && (position == LAST_POS - 1'b1) && !grid_restart && !grid_b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_drop   <= 1'b0;
      grid_repeat <= 1'b0;
    end else begin
      grid_drop   <= before_last && slip_next[0];
      grid_repeat <= before_last && slip_next[1];
    end
  end
  assign grid_acc_en = active && symbol_acc;
  assign grid_acc_first = symbol == {SYM_COUNT_W{1'b0}};
  assign grid_acc_pos = position;

endmodule
