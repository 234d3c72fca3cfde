// Shared bench of the angle unit: the product unit's read port, acquisition's
// frame ends, the host's settings and a checker of every pushed entry

`include "aoa_angle_model.svh"

localparam int FRAME_TIMEOUT = 3000;
localparam int LATENCY_TARGET = 150;

logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

// host settings
logic [7:0] cfg_noise_factor = 8'h40;
logic [7:0] cfg_peak_frac = 8'h20;
logic [15:0] cfg_span_lo = 16'h8000;
logic [15:0] cfg_span_hi = 16'h7FFF;
logic [15:0] cfg_offset = '0;
logic [65*16-1:0] cfg_table = '0;
logic [15:0] cfg_cal_expect = '0;
logic [7:0] cfg_cal_frames = '0;
logic [7:0] host_tag = '0;
logic host_rx_reset = 1'b0;
logic host_cal_start = 1'b0;
logic host_cal_abort = 1'b0;

// acquisition
logic aoa_acq_end = 1'b0;
logic [3:0] aoa_acq_end_status = '0;
logic [10:0] aoa_acq_symbols = '0;
logic [39:0] aoa_acq_base_time = '0;
logic [39:0] aoa_acq_marker_time = '0;
logic [23:0] aoa_acq_drift = '0;
logic [7:0] aoa_acq_slip_start = '0;

// product unit
logic aoa_xprod_done = 1'b0;
logic aoa_xprod_sat = 1'b0;
logic [38:0] aoa_xprod_noise = '0;
wire [5:0] aoa_angle_rd_tap;
logic [37:0] aoa_xprod_rd_p_re = '0;
logic [37:0] aoa_xprod_rd_p_im = '0;
logic [37:0] aoa_xprod_rd_e_a = '0;
logic [37:0] aoa_xprod_rd_e_b = '0;

wire aoa_result_push;
wire [319:0] aoa_result_entry;
wire [1:0] aoa_cal_state;
wire [8:0] aoa_cal_count;
wire aoa_cal_done;
wire [15:0] aoa_cal_offset;

sfu_aoa_angle #(
    .FFT_N (FFT_N),
    .WINDOW(WINDOW)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_noise_factor(cfg_noise_factor),
    .cfg_peak_frac(cfg_peak_frac),
    .cfg_span_lo(cfg_span_lo),
    .cfg_span_hi(cfg_span_hi),
    .cfg_offset(cfg_offset),
    .cfg_table(cfg_table),
    .cfg_cal_expect(cfg_cal_expect),
    .cfg_cal_frames(cfg_cal_frames),
    .host_tag(host_tag),
    .host_rx_reset(host_rx_reset),
    .host_cal_start(host_cal_start),
    .host_cal_abort(host_cal_abort),
    .aoa_acq_end(aoa_acq_end),
    .aoa_acq_end_status(aoa_acq_end_status),
    .aoa_acq_symbols(aoa_acq_symbols),
    .aoa_acq_base_time(aoa_acq_base_time),
    .aoa_acq_marker_time(aoa_acq_marker_time),
    .aoa_acq_drift(aoa_acq_drift),
    .aoa_acq_slip_start(aoa_acq_slip_start),
    .aoa_xprod_done(aoa_xprod_done),
    .aoa_xprod_sat(aoa_xprod_sat),
    .aoa_xprod_noise(aoa_xprod_noise),
    .aoa_angle_rd_tap(aoa_angle_rd_tap),
    .aoa_xprod_rd_p_re(aoa_xprod_rd_p_re),
    .aoa_xprod_rd_p_im(aoa_xprod_rd_p_im),
    .aoa_xprod_rd_e_a(aoa_xprod_rd_e_a),
    .aoa_xprod_rd_e_b(aoa_xprod_rd_e_b),
    .aoa_result_push(aoa_result_push),
    .aoa_result_entry(aoa_result_entry),
    .aoa_cal_state(aoa_cal_state),
    .aoa_cal_count(aoa_cal_count),
    .aoa_cal_done(aoa_cal_done),
    .aoa_cal_offset(aoa_cal_offset)
);

int cycle = 0;
int errors = 0;
int pushes = 0;
int status_count[9];
int latency_max = 0;
int latency_min = 1 << 30;
int latency_frames = 0;
int push_cycle = 0;
int end_cycle = 0;

always @(posedge clk) cycle <= cycle + 1;

// The read port holds the sums of the frame on the port, one cycle late.
aoa_frame_sums port_sums;

always @(posedge clk) begin
  if (port_sums != null && aoa_angle_rd_tap < WINDOW) begin
    aoa_xprod_rd_p_re <= 38'(port_sums.p_re[aoa_angle_rd_tap]);
    aoa_xprod_rd_p_im <= 38'(port_sums.p_im[aoa_angle_rd_tap]);
    aoa_xprod_rd_e_a  <= 38'(port_sums.e_a[aoa_angle_rd_tap]);
    aoa_xprod_rd_e_b  <= 38'(port_sums.e_b[aoa_angle_rd_tap]);
  end else begin
    aoa_xprod_rd_p_re <= 'x;
    aoa_xprod_rd_p_im <= 'x;
    aoa_xprod_rd_e_a  <= 'x;
    aoa_xprod_rd_e_b  <= 'x;
  end
  if (rst_n && aoa_angle_rd_tap >= WINDOW) begin
    errors++;
    $error("read of tap %0d outside the window", aoa_angle_rd_tap);
  end
end

// expected entries in push order, the tag aside
typedef struct {
  bit [31:0] words[10];
  string name;
} entry_t;

entry_t expected[$];

always @(posedge clk) begin
  if (rst_n && aoa_result_push) begin
    entry_t want;
    bit [31:0] got;
    pushes++;
    push_cycle = cycle;
    if (expected.size() == 0) begin
      errors++;
      $error("push of an entry nobody expected, word 0 %h", aoa_result_entry[31:0]);
    end else begin
      want = expected.pop_front();
      if (want.words[0][3:0] < 9) status_count[want.words[0][3:0]]++;
      if (aoa_result_entry[15:8] !== host_tag) begin
        errors++;
        $error("%s: tag %h, the counter holds %h", want.name, aoa_result_entry[15:8], host_tag);
      end
      for (int w = 0; w < 10; w++) begin
        got = aoa_result_entry[32*w+:32];
        if (w == 0) got[15:8] = 8'h00;
        if (got !== want.words[w]) begin
          errors++;
          if (errors < 40)
            $error("%s: word %0d is %h, expected %h", want.name, w, got, want.words[w]);
        end
      end
    end
  end
end

// Settings and frame information, applied on the falling edge

task automatic apply_settings(aoa_frame_info info);
  @(negedge clk);
  cfg_noise_factor = 8'(info.noise_factor);
  cfg_peak_frac = 8'(info.peak_frac);
  cfg_span_lo = 16'(info.span_lo);
  cfg_span_hi = 16'(info.span_hi);
  cfg_offset = 16'(info.offset);
  for (int i = 0; i < 65; i++) cfg_table[16*i+:16] = 16'(info.table_entry[i]);
endtask

task automatic pulse_end(int status, aoa_frame_info info);
  @(negedge clk);
  end_cycle = cycle;
  aoa_acq_end = 1'b1;
  aoa_acq_end_status = 4'(status);
  aoa_acq_symbols = 11'(info.symbols);
  aoa_acq_base_time = 40'(info.base_time);
  aoa_acq_marker_time = 40'(info.marker_time);
  aoa_acq_drift = 24'(info.drift);
  aoa_acq_slip_start = 8'(info.slip_start);
  @(negedge clk);
  aoa_acq_end = 1'b0;
  aoa_acq_end_status = 4'($urandom);
endtask

task automatic pulse_done(aoa_frame_sums sums);
  @(negedge clk);
  port_sums = sums;
  aoa_xprod_done = 1'b1;
  aoa_xprod_sat = sums.saturated;
  aoa_xprod_noise = 39'(sums.noise);
  @(negedge clk);
  aoa_xprod_done = 1'b0;
endtask

task automatic wait_push(string name, output int at);
  int start = cycle;
  int seen = pushes;
  while (pushes == seen && cycle - start < FRAME_TIMEOUT) @(posedge clk);
  at = push_cycle;
  if (pushes == seen) begin
    errors++;
    $error("%s: no push", name);
  end
  @(negedge clk);
endtask

task automatic expect_entry(aoa_expected prediction, string name);
  entry_t item;
  item.words = prediction.words;
  item.name  = name;
  expected.push_back(item);
endtask

// One frame. The end comes before the products' done (mode 0), with it
// (mode 1) or some cycles after it (mode 2).
task automatic run_frame(aoa_frame_sums sums, aoa_frame_info info, int mode, string name,
                         output aoa_expected prediction);
  int done_cycle;
  int at;
  prediction = new();
  prediction.predict(sums, info);
  apply_settings(info);
  expect_entry(prediction, name);
  if (mode == 0) begin
    pulse_end(0, info);
    repeat ($urandom_range(0, 5)) @(negedge clk);
    pulse_done(sums);
    done_cycle = cycle - 1;
  end else if (mode == 1) begin
    @(negedge clk);
    port_sums = sums;
    aoa_xprod_done = 1'b1;
    aoa_xprod_sat = sums.saturated;
    aoa_xprod_noise = 39'(sums.noise);
    aoa_acq_end = 1'b1;
    aoa_acq_end_status = 4'd0;
    aoa_acq_symbols = 11'(info.symbols);
    aoa_acq_base_time = 40'(info.base_time);
    aoa_acq_marker_time = 40'(info.marker_time);
    aoa_acq_drift = 24'(info.drift);
    aoa_acq_slip_start = 8'(info.slip_start);
    done_cycle = cycle;
    @(negedge clk);
    aoa_xprod_done = 1'b0;
    aoa_acq_end = 1'b0;
  end else begin
    pulse_done(sums);
    done_cycle = cycle - 1;
    repeat ($urandom_range(0, 250)) @(negedge clk);
    pulse_end(0, info);
  end
  wait_push(name, at);
  if (mode != 2) begin
    latency_frames++;
    if (at - done_cycle > latency_max) latency_max = at - done_cycle;
    if (at - done_cycle < latency_min) latency_min = at - done_cycle;
  end
  repeat ($urandom_range(1, 4)) @(negedge clk);
endtask

// an error end with no frame in computation
task automatic run_error(int status, string name);
  aoa_expected prediction = new();
  aoa_frame_info info = new();
  int at;
  prediction.predict_error(status);
  expect_entry(prediction, name);
  info.symbols = $urandom;
  info.base_time = {$urandom, $urandom};
  info.marker_time = {$urandom, $urandom};
  info.drift = $urandom;
  info.slip_start = $urandom;
  pulse_end(status, info);
  wait_push(name, at);
  if (at - end_cycle != 1) begin
    errors++;
    $error("%s: error entry %0d cycles after its end", name, at - end_cycle);
  end
endtask

task automatic reset_block();
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (3) @(negedge clk);
endtask

// Random values

function automatic longint unsigned random_bits(int length);
  longint unsigned value = {$urandom, $urandom};
  if (length <= 0) return 0;
  if (length < 64) value = value & ((64'd1 << length) - 1);
  return value;
endfunction

// a value of a random bit length, with its top bit set
function automatic longint unsigned random_length(int length);
  if (length <= 0) return 0;
  return random_bits(length - 1) | (64'd1 << (length - 1));
endfunction

// a signed sum component of any size, the limits included
function automatic longint random_component();
  int pick = $urandom_range(0, 19);
  longint magnitude;
  if (pick == 0) return -(64'sd1 <<< 37);
  if (pick == 1) return (64'sd1 <<< 37) - 1;
  if (pick == 2) return 0;
  magnitude = longint'(random_length($urandom_range(0, 37)));
  return $urandom_range(1) ? -magnitude : magnitude;
endfunction

function automatic longint unsigned clip_energy(real value);
  if (value < 0.0) return 0;
  if (value >= 274877906943.0) return 64'd274877906943;
  return longint'(value);
endfunction

function automatic longint clip_component(real value);
  if (value >= 137438953471.0) return 64'sd137438953471;
  if (value <= -137438953472.0) return -64'sd137438953472;
  return longint'(value);
endfunction

function automatic aoa_frame_info random_info();
  aoa_frame_info info = new();
  info.noise_factor = $urandom_range(0, 255);
  info.peak_frac = $urandom_range(0, 255);
  info.span_lo = 16'h8000;
  info.span_hi = 16'h7FFF;
  if ($urandom_range(2) == 0) begin
    info.span_lo = $urandom_range(0, 65535);
    info.span_hi = $urandom_range(0, 65535);
    if (aoa_angle_model::to_signed16(
            info.span_lo
        ) > aoa_angle_model::to_signed16(
            info.span_hi
        ) && $urandom_range(
            3
        ) != 0) begin
      int swap = info.span_lo;
      info.span_lo = info.span_hi;
      info.span_hi = swap;
    end
  end
  info.offset = $urandom_range(0, 65535);
  if ($urandom_range(1)) begin
    // the table of two antennas half a wavelength apart
    for (int i = 0; i < 65; i++)
    info.table_entry[i] = $rtoi($floor(32768.0 / 3.14159265358979 * $asin((i - 32) / 32.0) + 0.5));
  end else begin
    for (int i = 0; i < 65; i++) info.table_entry[i] = int'($urandom_range(0, 65535)) - 32768;
  end
  info.symbols = $urandom_range(0, 2047);
  info.base_time = random_bits(40);
  info.marker_time = ($urandom_range(3) == 0) ? (64'hFF_FFFF_FFFF - $urandom_range(0, 5000)) :
      random_bits(40);
  info.drift = $urandom;
  info.slip_start = $urandom_range(0, 255);
  return info;
endfunction

// A clean path with a leading edge, an echo and a noise floor
function automatic aoa_frame_sums single_path(int peak, real amplitude, real phase,
                                              real ratio = 1.0, real coherence = 1.0);
  aoa_frame_sums sums = new(WINDOW);
  real shape[5] = '{0.05, 0.4, 1.0, 0.6, 0.2};
  for (int k = 0; k < WINDOW; k++) begin
    real e_a = amplitude * 1.0e-4 * ($urandom_range(0, 1000) / 1000.0);
    real e_b = e_a * ratio;
    real p = $sqrt(e_a * e_b) * coherence;
    real theta = $urandom_range(0, 6283) / 1000.0;
    int  offset = k - peak + 2;
    if (offset >= 0 && offset < 5) begin
      e_a = amplitude * shape[offset];
      e_b = e_a * ratio;
      p = $sqrt(e_a * e_b) * coherence;
      theta = phase + 0.02 * offset;
    end
    sums.e_a[k]  = clip_energy(e_a);
    sums.e_b[k]  = clip_energy(e_b);
    sums.p_re[k] = clip_component(p * $cos(theta));
    sums.p_im[k] = clip_component(p * $sin(theta));
  end
  sums.noise = clip_energy(amplitude * 4.0e-4);
  return sums;
endfunction

// every tap of any size
function automatic aoa_frame_sums random_sums();
  aoa_frame_sums sums = new(WINDOW);
  int top = $urandom_range(0, 38);
  for (int k = 0; k < WINDOW; k++) begin
    sums.e_a[k]  = random_length($urandom_range(0, top));
    sums.e_b[k]  = random_length($urandom_range(0, top));
    sums.p_re[k] = random_component();
    sums.p_im[k] = random_component();
  end
  sums.noise = random_length($urandom_range(0, 39));
  sums.saturated = ($urandom_range(7) == 0);
  return sums;
endfunction
