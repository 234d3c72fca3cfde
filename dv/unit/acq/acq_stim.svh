// Frame generator and front-end stand-in for the acquisition testbench

class acq_frame;
  int n;
  int chips;
  int code[];
  real start;
  int preamble;
  bit marker;
  real ppm;
  real carrier;
  real amplitude;
  real noise;
  real phase0;
  real echo_delay;
  real echo_gain;
  real echo_phase;

  function new(int fft_n, int code_in[]);
    n = fft_n;
    chips = fft_n / 4;
    code = code_in;
    marker = 1;
    ppm = 0.0;
    amplitude = 100.0;
    noise = 0.0;
    phase0 = 0.3;
    echo_delay = 0.0;
    echo_gain = 0.0;
    echo_phase = 0.0;
  endfunction

  // cycles per sample of the carrier offset, with fs/fc = 10082 / 2^16
  function void set_ppm(real value);
    ppm = value;
    carrier = value * 1.0e-6 * 65536.0 / 10082.0;
  endfunction

  // local sample time of chip c, counted from the first preamble chip
  function real chip_time(longint c);
    return start + 4.0 * c / (1.0 + ppm * 1.0e-6);
  endfunction

  function int chip_value(longint c);
    longint symbol = c / chips;
    int k = int'(c % chips);
    if (c < 0) return 0;
    if (symbol < preamble) return code[k];
    if (marker && symbol == preamble) return -code[k];
    return 0;
  endfunction

  // marker start in local samples
  function real marker_time();
    return chip_time(longint'(preamble) * chips);
  endfunction

  // real pulse train at local time s, triangular 1-sample pulse
  function real envelope(real s);
    real u;
    longint c0;
    real amp;
    amp = 0.0;
    u   = (s - start) * (1.0 + ppm * 1.0e-6) / 4.0;
    c0  = longint'($floor(u));
    for (longint c = c0 - 1; c <= c0 + 1; c++) begin
      real t;
      real gap;
      int  v;
      v = chip_value(c);
      if (v != 0) begin
        t   = chip_time(c);
        gap = (s > t) ? s - t : t - s;
        if (gap < 1.0) amp += v * amplitude * (1.0 - gap);
      end
    end
    return amp;
  endfunction

  // clean complex sample at local index s, with the echo when it has a gain
  function void sample (longint s, output real re, output real im);
    real amp;
    real angle;
    real echo;
    amp   = envelope(real'(s));
    angle = 2.0 * 3.14159265358979 * (carrier * s + phase0);
    re    = amp * $cos(angle);
    im    = amp * $sin(angle);
    if (echo_gain != 0.0) begin
      echo  = echo_gain * envelope(real'(s) - echo_delay);
      angle = angle + 2.0 * 3.14159265358979 * echo_phase;
      re += echo * $cos(angle);
      im += echo * $sin(angle);
    end
  endfunction
endclass

// NCO derotation and 10-bit quantization as the front end does it
class acq_front_end;
  longint unsigned word;
  longint unsigned phase;
  int seed;
  real noise;

  function new(int seed_in);
    seed  = seed_in;
    word  = 0;
    phase = 0;
    noise = 0.0;
  endfunction

  function void clear();
    word  = 0;
    phase = 0;
  endfunction

  function void add(int step);
    word = (word + longint'(step)) & 64'hFFF_FFFF;
  endfunction

  function int quantize(real value);
    int q;
    q = int'($floor(value + 0.5));
    if (q > 511) q = 511;
    if (q < -512) q = -512;
    return q;
  endfunction

  function void process(real re, real im, output int qi, output int qq);
    real angle;
    real nre;
    real nim;
    angle = -2.0 * 3.14159265358979 * real'(phase) / 268435456.0;
    nre   = re * $cos(angle) - im * $sin(angle);
    nim   = re * $sin(angle) + im * $cos(angle);
    if (noise > 0.0) begin
      nre += noise * $dist_normal(seed, 0, 1000) / 1000.0;
      nim += noise * $dist_normal(seed, 0, 1000) / 1000.0;
    end
    qi = quantize(nre);
    qq = quantize(nim);
    phase = (phase + word) & 64'hFFF_FFFF;
  endfunction
endclass
