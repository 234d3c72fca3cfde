// Accumulator saturation flag in the RX result and the CIR header

// Largest ADC code in either component over the middle preamble symbol of the last scheduled
// frame, from the model's noiseless signal
function automatic real model_peak_code(int preamble_symbols, int fft_n);
  longint first;
  real re;
  real im;
  real peak;
  first = longint'($ceil(
      (sfu_model_frame_start_phys() + real'(preamble_symbols / 2) * fft_n * 64) / 64.0));
  peak = 0.0;
  for (int k = 0; k < fft_n; k++) begin
    sfu_model_signal(real'((first + k) * 64), re, im);
    if (re > peak) peak = re;
    if (-re > peak) peak = -re;
    if (im > peak) peak = im;
    if (-im > peak) peak = -im;
  end
  return peak;
endfunction

class sfu_test_acc_saturation extends sfu_test_rx_base;
  localparam real FrontEndGain = 4.0;
  localparam int LongestAccumulation = 1000;

  real loud_amplitude;
  int clipped_frames;
  int clean_frames;

  function new(sfu_env env);
    super.new("acc_saturation", env);
    loud_amplitude = 120.0;
    snr_db = 40.0;
  endfunction

  virtual task body();
    int long_count;
    int short_count;
    real quiet_amplitude;
    real top;

    setup_anchor(0, 0);

    // DC removal bypassed, so a sample is exactly four times its ADC code
    env.write_reg(REG_FE_CFG, 32'h0000_4000);
    env.setup_channel(snr_db, 3.0, 0.0, {$urandom(), $urandom()} & TIME_MASK, loud_amplitude);
    env.axis.ready_percent = 80;
    env.keep_capture = 1;

    // A loud pulse peaks at no less than 0.46 of its amplitude in one component of some
    // sample (sub-sample phase and carrier phase at their worst), so this count clips with
    // room to spare wherever the accumulator can clip at all.
    top = real'(longint'(1) << (env.acc_width - 1));
    long_count = int'($ceil(2.2 * top / (FrontEndGain * 0.46 * loud_amplitude)));
    if (long_count > LongestAccumulation) long_count = LongestAccumulation;
    short_count = 1 << (env.acc_width - 10);
    if (short_count > long_count / 2) short_count = long_count / 2;
    quiet_amplitude = top / (3.0 * long_count * FrontEndGain * $sqrt(2.0));
    if (quiet_amplitude > 40.0) quiet_amplitude = 40.0;
    if (quiet_amplitude < 8.0) quiet_amplitude = 8.0;
    $display("ACC_WIDTH %0d: loud frames of %0d symbols at %0.0f LSB, quiet at %0.1f LSB",
             env.acc_width, long_count, loud_amplitude, quiet_amplitude);

    // alternate, so a clean frame follows a clipped one
    frame("loud long frame", long_count, loud_amplitude);
    frame("quiet long frame", long_count, quiet_amplitude);
    frame("loud short frame", short_count, loud_amplitude);
    frame("second loud long frame", long_count, loud_amplitude);
    frame("second quiet long frame", long_count, quiet_amplitude);

    // Below 20 bits the loud long frame must clip. At 20 bits no frame can, since 1,024
    // symbols of -512 just fit.
    if (env.acc_width < 20 && clipped_frames != 2)
      error($sformatf("%0d frames predicted to clip, 2 expected", clipped_frames));
    if (clean_frames != 5 - ((env.acc_width < 20) ? 2 : 0))
      error($sformatf("%0d frames predicted clean", clean_frames));
    $display("accumulator saturation: %0d clipped and %0d clean frames, %0d CIR headers checked",
             clipped_frames, clean_frames, env.scoreboard.cir_headers_checked);
  endtask

  task frame(string what, int count, real amplitude);
    sfu_result rx;
    sfu_cir_packet packet;
    int checked_before;
    int flag;
    real sigma;
    real peak;
    real magnitude;

    acc_symbols = count;
    reply_symbols = count + 20;
    env.configure_rx(acc_symbols, 1);
    sfu_model_set_adc(0.0, 0.0, amplitude);
    schedule_frame(reply_symbols, 2);

    // Bounds from the model's own samples: any component is at most the complex magnitude
    // of its ADC pair, and the peak component adds coherently at 0 ppm.
    sigma = $sqrt(sfu_model_noise_power() / 2.0);
    peak = model_peak_code(reply_symbols, env.fft_n);
    magnitude = $sqrt(2.0) * (amplitude + 6.0 * sigma + 0.5);
    env.tlm.sample_bound = int'($ceil(FrontEndGain * magnitude)) + 3;
    env.tlm.coherent_peak = 0.8 * FrontEndGain * (peak - 0.5);
    flag = env.tlm.acc_sat_reckon(count, count);
    $display("%s: %0d symbols, peak code %0.1f, sample bound %0d, expected saturation %0d", what,
             count, peak, env.tlm.sample_bound, flag);
    if (flag < 0) error($sformatf("%s: neither clearly clipped nor clearly clean", what));
    else if (flag == 1) clipped_frames++;
    else clean_frames++;

    checked_before = env.scoreboard.cir_headers_checked;
    env.set_rx_enable(1);
    receive(0.0, (reply_symbols + 10) * env.fft_n / 2 + 4000, what, rx);
    env.set_rx_enable(0);
    if (rx == null || rx.status != ST_OK) begin
      error($sformatf("%s: no good RX result", what));
      return;
    end
    take_packet(packet, 8 * env.fft_n + 4000, what);
    if (packet != null && env.scoreboard.cir_headers_checked != checked_before + 1)
      error($sformatf("%s: CIR header saturation bit not checked", what));
    env.tlm.sample_bound = 512;
    env.tlm.coherent_peak = 0.0;
  endtask

  task take_packet(output sfu_cir_packet packet, input int max_cycles, input string what);
    packet = null;
    for (int i = 0; i < max_cycles && env.axis.packets.size() == 0; i++) @(env.vclk.cb);
    if (env.axis.packets.size() == 0) begin
      error($sformatf("%s: no CIR packet", what));
      return;
    end
    packet = env.axis.packets.pop_front();
    $display("%s: CIR header 0x%016h", what, packet.beats[0]);
  endtask
endclass
