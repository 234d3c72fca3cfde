// Environment of the angle-of-arrival tests: agents, model mirror and scoreboard

class sfu_aoa_env;
  virtual clk_rst_if vclk;
  virtual apb_if vapb;
  virtual adc_if vadc_a;
  virtual adc_if vadc_b;
  virtual aoa_ctl_if vctl;

  int fft_n;
  int window;
  int fifo_depth;

  sfu_apb_driver apb;
  sfu_apb_driver top_apb;
  sfu_aoa_adc_driver adc;
  sfu_aoa_coverage coverage;
  sfu_aoa_scoreboard scoreboard;
  sfu_aoa_reader reader;

  // settings as written, mirrored into the model
  int dc_shift;
  int det_symbols;
  int estimate_symbols;
  int noise_factor;
  int peak_fraction;
  int span_lo;
  int span_hi;
  int offset;
  int table_values[65];
  int code_chips[];
  bit rx_enabled;

  // The push monitor clears IRQ_STATUS after every push it sees, so each push gives its
  // own rising edge of irq.
  bit irq_service;
  bit [3:0] irq_seen;

  function new(virtual clk_rst_if vclk, virtual apb_if vapb, virtual adc_if vadc_a,
               virtual adc_if vadc_b, virtual aoa_ctl_if vctl, int fft_n, int window,
               int fifo_depth);
    this.vclk = vclk;
    this.vapb = vapb;
    this.vadc_a = vadc_a;
    this.vadc_b = vadc_b;
    this.vctl = vctl;
    this.fft_n = fft_n;
    this.window = window;
    this.fifo_depth = fifo_depth;
    coverage = new(fft_n, window, fifo_depth);
    scoreboard = new(fft_n, window, coverage);
    apb = new(vapb, vclk);
    adc = new(vadc_a, vadc_b, vclk);
    reader = new(apb, scoreboard, vclk);
    code_chips = new[fft_n / 4];
    irq_service = 1;
    mirror_reset();
  endfunction

  task start();
    apb.idle();
    vctl.rx_suspend = 1'b0;

    // rst_n starts high so that its assertion is an edge
    vclk.rst_n = 1'b1;
    fork
      adc.run();
      watch_irq();
    join_none
  endtask

  // register values after rst_n, in the model as well
  function void mirror_reset();
    dc_shift = 10;
    det_symbols = 3;
    estimate_symbols = 8;
    noise_factor = 'h40;
    peak_fraction = 'h20;
    span_lo = -32768;
    span_hi = 32767;
    offset = 0;
    rx_enabled = 0;
    foreach (table_values[i]) table_values[i] = 0;
    foreach (code_chips[k]) code_chips[k] = 0;
    scoreboard.reset();
    sfu_aoa_ref_set_dc_shift(dc_shift);
    sfu_aoa_ref_set_angle_cfg(noise_factor, peak_fraction);
    sfu_aoa_ref_set_span(span_lo, span_hi);
    sfu_aoa_ref_set_offset(offset);
    for (int i = 0; i < 65; i++) sfu_aoa_ref_set_table(i, 0);
    for (int k = 0; k < fft_n / 4; k++) sfu_aoa_ref_set_chip(k, 0);
    sfu_aoa_ref_cal_abort();
    sfu_aoa_ref_dc_clear();
  endfunction

  task wait_cycles(int count);
    repeat (count) @(vclk.cb);
  endtask

  // asynchronous reset, asserted between clock edges
  task apply_reset(int cycles);
    #0.3;
    vclk.rst_n = 1'b0;
    wait_cycles(cycles);
    #0.3;
    vclk.rst_n = 1'b1;
    mirror_reset();
  endtask

  // register access
  task write_reg(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    apb.write(addr, data, err, strb);
    if (err) scoreboard.error($sformatf("write of 0x%08h to 0x%03h gave PSLVERR", data, addr));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) scoreboard.error($sformatf("read of 0x%03h gave PSLVERR", addr));
  endtask

  // system time of the ADC port, from a snapshot
  task learn_offset();
    bit [31:0] low;
    bit [31:0] high;
    longint cycle;
    read_reg(AOA_TIME_SNAP_LO, low);
    cycle = apb.last_access_cycle;
    read_reg(AOA_TIME_SNAP_HI, high);
    if (low[6:0] != 0) scoreboard.error($sformatf("TIME_SNAP_LO bits 6:0 read 0x%02h", low[6:0]));
    adc.time_offset = wrap40({high[7:0], low} - cycle * 128);
  endtask

  // Loads bits 39:7 and learns the new offset. The load pulse follows the access, and the
  // loaded time holds from the cycle after the pulse, which the model is told.
  task time_load(longint value);
    longint access_cycle;
    longint offset;
    write_reg(AOA_TIME_LOAD_LO, value[31:0]);
    write_reg(AOA_TIME_LOAD_HI, {24'h0, value[39:32]});
    write_reg(AOA_TIME_LOAD, 32'h1);
    access_cycle = apb.last_access_cycle;
    offset = adc.time_offset;
    learn_offset();
    if (adc.time_offset != wrap40({value[39:7], 7'h0} - (access_cycle + 2) * 128))
      scoreboard.error($sformatf("TIME_LOAD in cycle %0d: the snapshot is %0d units from the loaded time two cycles later",
                                 access_cycle, sdiff40(adc.time_offset,
                                                       {value[39:7], 7'h0} - (access_cycle + 2) * 128)));
    adc.time_offset = offset;
    adc.set_offset(wrap40({value[39:7], 7'h0} - (access_cycle + 2) * 128), access_cycle + 2);
  endtask

  function longint sys_now();
    return wrap40(vclk.cycle * 128 + adc.time_offset);
  endfunction

  function real sys_of_phys(real phys);
    real sys;
    sys = phys + real'(adc.time_offset);
    while (sys >= real'(TIME_MOD)) sys -= real'(TIME_MOD);
    return sys;
  endfunction

  // settings
  task set_rx_enable(bit enable);
    write_reg(AOA_CTRL, {31'h0, enable});
    rx_enabled = enable;
  endtask

  task set_dc_shift(int shift);
    write_reg(AOA_FE_CFG, shift);
    dc_shift = shift;
    scoreboard.dc_shift = shift;
    sfu_aoa_ref_set_dc_shift(shift);
  endtask

  task set_acq(int det_factor, int det, int estimate, int marker_fraction, int min_symbols);
    write_reg(AOA_ACQ_CFG0, {16'd10082, 4'(estimate), 4'(det), 8'(det_factor)});
    write_reg(AOA_ACQ_CFG1, {5'd0, 11'(min_symbols), 8'd0, 8'(marker_fraction)});
    det_symbols = (det == 0) ? 3 : det;
    estimate_symbols = (estimate == 0) ? 8 : estimate;
  endtask

  task set_angle_cfg(int noise, int peak);
    write_reg(AOA_ANGLE_CFG, {16'h0, 8'(peak), 8'(noise)});
    noise_factor = noise;
    peak_fraction = peak;
    sfu_aoa_ref_set_angle_cfg(noise, peak);
  endtask

  task set_span(int lo, int hi);
    write_reg(AOA_SPAN, {16'(hi), 16'(lo)});
    span_lo = lo;
    span_hi = hi;
    scoreboard.span_lo = lo;
    scoreboard.span_hi = hi;
    sfu_aoa_ref_set_span(lo, hi);
  endtask

  task set_offset(int value);
    write_reg(AOA_OFFSET, 16'(value));
    offset = value & 16'hFFFF;
    scoreboard.offset = offset;
    sfu_aoa_ref_set_offset(offset);
  endtask

  task set_tag(bit [7:0] tag);
    write_reg(AOA_TAG, tag);
    scoreboard.next_tag = tag;
  endtask

  task configure(sfu_aoa_config_item settings);
    set_dc_shift(settings.dc_removal ? settings.dc_shift : 0);
    set_acq(settings.det_factor, settings.det_symbols, settings.estimate_symbols,
            settings.marker_fraction, settings.min_symbols);
    set_angle_cfg(settings.noise_factor, settings.peak_fraction);
    if (settings.full_span) set_span(-32768, 32767);
    else set_span(-settings.span_half, settings.span_half);
  endtask

  // T_i = round(2^15/pi * asin((i - 32)/32)), 0 and 64 at -90 and +90 degrees
  function int ideal_entry(int i);
    real x;
    x = (i - 32) / 32.0;
    return int'($floor(32768.0 / 3.14159265358979 * $asin(x) + 0.5));
  endfunction

  task load_table(bit ideal = 1);
    for (int i = 0; i < 65; i++) begin
      table_values[i] = ideal ? ideal_entry(i) : $urandom_range(0, 65535) - 32768;
      if (ideal && table_values[i] != sfu_aoa_ref_ideal_table(i))
        scoreboard.error($sformatf("ideal table entry %0d: %0d here, %0d in the model", i,
                                   table_values[i], sfu_aoa_ref_ideal_table(i)));
      write_reg(AOA_TABLE_BASE + 12'(4 * i), 16'(table_values[i]));
      sfu_aoa_ref_set_table(i, table_values[i]);
    end
  endtask

  // Ternary codes with low periodic sidelobes, the same as the baseband's tests use.
  function string low_sidelobe_code();
    case (fft_n)
      256: return "-++++0-+++++-0----+-++--+---+0--+++--+-++-++-+0++++-+-++-+-0-+--";
      512:
      return {
        "+-0++00-+--+0++0++0+0-+++----+-+++0+--0+0--+--++0++0-+--+++---0-",
        "---+-+-0-0--0+++-++-+0+-0+++--++0+0+--+++--++0-0--+-+0+++0-0-++-"
      };
      default:
      return {
        "0--0+---+0---+---+0--++0+-0--+--0+0-0-0++-0--++++++-+-+---0++-++",
        "++0-+--+-++-++0-+0+++000---+0++-+-0--++++00-++--+000+---0--+-+0-",
        "--+-0---+0-00+-0+-++-+000-++-+++---++00+--0-++-0+--++-----+0---0",
        "+-++-0+----+0+++00+-+0--+-+-+0+-+0-+++0+0+-+---0-+--++-00-0++-0+"
      };
    endcase
  endfunction

  // code registers, the channel's copy and the model's, rotated and signed at random
  task load_code();
    bit [31:0] word;
    int shift;
    int sign;
    string chips;
    chips = low_sidelobe_code();
    shift = $urandom_range(0, fft_n / 4 - 1);
    sign  = $urandom_range(0, 1) ? 1 : -1;
    for (int k = 0; k < fft_n / 4; k++) begin
      case (chips[(k+shift)%(fft_n/4)])
        "+": code_chips[k] = sign;
        "-": code_chips[k] = -sign;
        default: code_chips[k] = 0;
      endcase
      sfu_model_set_chip(k, code_chips[k]);
      sfu_aoa_ref_set_chip(k, code_chips[k]);
    end
    scoreboard.code_chips = code_chips;
    for (int w = 0; w < fft_n / 64; w++) begin
      write_reg(AOA_CODE_BASE + 12'(4 * w), code_word(w));
    end
  endtask

  function bit [31:0] code_word(int w);
    bit [31:0] word;
    for (int i = 0; i < 16; i++)
    word[2*i+:2] = (code_chips[16*w+i] > 0) ? 2'b01 : (code_chips[16*w+i] < 0) ? 2'b11 : 2'b00;
    return word;
  endfunction

  // a working anchor: code, ideal table, DC removal off and the push monitor's interrupts
  // +DC_SHIFT=k turns DC removal on, and +ADC_DC=x gives both ADCs that offset in LSB.
  int adc_dc;

  task setup_anchor();
    int shift;
    load_code();
    load_table(1);
    if (!$value$plusargs("DC_SHIFT=%d", shift)) shift = 0;
    if (!$value$plusargs("ADC_DC=%d", adc_dc)) adc_dc = 0;
    set_dc_shift(shift);
    write_reg(AOA_IRQ_ENABLE, (1 << AOA_IRQ_PUSH) | (1 << AOA_IRQ_DROP));
  endtask

  // remote and channel for one frame
  function void setup_channel(sfu_aoa_frame_item frame);
    sfu_model_set_link(real'(frame.snr_db), frame.distance_cm / 100.0, 0.0, frame.ppm,
                       frame.remote_offset);
    sfu_model_clear_paths();
    case (frame.profile)
      AOA_PATH_LOS: sfu_model_set_los(0.0, frame.los_phase);
      AOA_PATH_ECHO: begin
        sfu_model_set_los(0.0, frame.los_phase);
        sfu_model_add_path(frame.second_delay_tenths_ns / 10.0, -real'(frame.second_below_db),
                           frame.second_phase);
      end
      AOA_PATH_REFLECTOR: begin
        sfu_model_set_los(-real'(frame.second_below_db), frame.los_phase);
        sfu_model_add_path(frame.second_delay_tenths_ns / 10.0, 0.0, frame.second_phase);
      end
    endcase
    sfu_model_set_path_angle(0, frame.angle_rad, 0.0);
    if (frame.profile != AOA_PATH_LOS) sfu_model_set_path_angle(1, frame.second_angle_rad, 0.0);
    sfu_model_set_antenna_b(frame.chain_phase_rad, frame.chain_gain_db, real'(adc_dc),
                            -real'(adc_dc));
    sfu_model_set_adc(real'(adc_dc), -real'(adc_dc), real'(frame.amplitude));
  endfunction

  // Schedules the frame with its first chip about lead_cycles from now and fills in the
  // truth of its line-of-sight path.
  function sfu_aoa_expect schedule(sfu_aoa_frame_item frame, string what, int status_mask);
    sfu_aoa_expect item;
    real start_phys;
    longint marker_remote;
    int lead;

    // With DC removal on, the model's bounds need 16 * 2^k cycles of samples before a frame.
    lead = frame.lead_cycles;
    if (dc_shift > 0 && lead < (16 << dc_shift) + 200) lead = (16 << dc_shift) + 200;

    // the first chip leaves when the remote clock reads its time at start_phys, so frames
    // of one geometry start at one sub-sample phase whatever their clock offset
    start_phys = real'(vclk.cycle + lead) * 128.0;
    if (frame.start_phys > start_phys) start_phys = frame.start_phys;
    marker_remote = wrap40(sfu_model_remote_time(longint'(start_phys)) + frame.preamble * fft_n * 64);
    item = schedule_marker(frame, marker_remote, what, status_mask);
    item.start_phys = start_phys;
    return item;
  endfunction

  // the frame whose marker leaves the remote at marker_remote, in remote time
  function sfu_aoa_expect schedule_marker(sfu_aoa_frame_item frame, longint marker_remote,
                                          string what, int status_mask);
    sfu_aoa_expect item;
    sfu_model_remote_tx(marker_remote, frame.preamble);

    item = new(what, status_mask);
    item.truth = 1;
    item.single_path = (frame.profile == AOA_PATH_LOS);
    item.second_delay_samples = item.single_path ? 0.0 : frame.second_delay_tenths_ns / 10.0;
    item.snr_db = frame.snr_db;
    item.ppm = frame.ppm;
    item.preamble = frame.preamble;
    item.arrival_sys = sys_of_phys(sfu_model_arrival_phys());
    item.marker_end_phys = sfu_model_marker_end_phys();
    item.angle_rad = sfu_model_path_angle(0, sfu_model_arrival_phys());
    item.raw_phase_rad = sfu_model_path_phase_b(0, sfu_model_arrival_phys()) + frame.chain_phase_rad;
    item.signal_power = sfu_model_signal_power();
    item.det_symbols = det_symbols;
    item.estimate_symbols = estimate_symbols;
    item.offset = offset;
    scoreboard.add(item);
    return item;
  endfunction

  // until the frame's last sample has passed the ADC port
  task wait_frame_end(sfu_aoa_expect item, int extra_cycles = 0);
    while (real'(vclk.cycle) * 128.0 < item.marker_end_phys + real'(extra_cycles) * 128.0)
      wait_cycles(64);
  endtask

  // push monitor
  task watch_irq();
    bit [31:0] status;
    longint cycle;
    bit was_high;
    was_high = 0;
    forever begin
      @(vctl.cb);
      if (vclk.cb.rst_n !== 1'b1 || vctl.cb.irq !== 1'b1) begin
        was_high = 0;
        continue;
      end
      if (was_high) continue;
      was_high = 1;
      cycle = vclk.cb.cycle;
      if (!irq_service) continue;
      scoreboard.irq_pending = 1;
      read_reg(AOA_IRQ_STATUS, status);
      irq_seen |= status[3:0];
      if (status[AOA_IRQ_PUSH]) push_seen(cycle, 0);
      if (status[AOA_IRQ_DROP]) push_seen(cycle, 1);
      scoreboard.irq_pending = 0;
      if (status[3:0] != 0) write_reg(AOA_IRQ_STATUS, status & 32'hF);

      // irq falls in the cycle after the clear
      wait_cycles(1);
      was_high = 0;
    end
  endtask

  // irq rises in the cycle after the push
  function void push_seen(longint irq_cycle, bit dropped);
    scoreboard.pushed(irq_cycle, dropped, wrap40((irq_cycle - 1) * 128 + adc.time_offset));
  endfunction

  // calibration
  task cal_start(int expected, int frames);
    write_reg(AOA_CAL_CFG, {8'h0, 8'(frames), 16'(expected)});
    write_reg(AOA_CAL_CTRL, 1 << AOA_CAL_START);
    sfu_aoa_ref_cal_start(expected, frames);
    scoreboard.cal_running = 1;
    scoreboard.cal_slack = -1;
  endtask

  task cal_abort();
    write_reg(AOA_CAL_CTRL, 1 << AOA_CAL_ABORT);
    sfu_aoa_ref_cal_abort();
    scoreboard.cal_running = 0;
  endtask

  task final_checks();
    int count;
    reader.drain(count);
    scoreboard.final_check();
  endtask
endclass
