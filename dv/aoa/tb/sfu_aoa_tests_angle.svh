// Angle tests: line of sight, two paths, clock offsets, the marker and a time wrap

class sfu_aoa_test_los extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_los", env);
  endfunction

  // evenly spaced angles from -60 to +60 degrees
  virtual task body();
    int frames;
    int snr;
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 9;
    if (!$value$plusargs("SNR_DB=%d", snr)) snr = 20;
    env.setup_anchor();
    for (int i = 0; i < frames; i++) begin
      frame = new_frame();
      frame.profile = AOA_PATH_LOS;
      frame.snr_db = snr;
      frame.set_angle(-60.0 + 120.0 * i / ((frames > 1) ? frames - 1 : 1));
      env.set_offset(chain_offset(frame));
      receive(frame, $sformatf("line of sight %0d: %s", i, frame.sprint()), 1 << AOA_OK, item);
    end
  endtask
endclass
