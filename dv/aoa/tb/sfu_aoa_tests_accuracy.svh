// Angle error over many frames, after the block's own calibration

class sfu_aoa_test_accuracy extends sfu_aoa_test_base;
  localparam real PI = 3.14159265358979;

  // The scoreboard's leading-edge bound against the channel is a rule of thumb, which a
  // drifting path whose edge tap sits at the threshold can miss by a few hundredths of a
  // sample, so only the angle is checked against the channel here. The model still checks
  // the tap and the path time.
  localparam int ANGLE_ONLY = 2;

  // run settings
  int frames;
  int snr;
  int preamble;
  int cal_frames;
  int cal_degrees;
  bit two_path;

  // one receive chain for the whole run
  int chain_phase_deg;
  int chain_gain_tenths_db;

  // frames drawn ahead, calibration first
  sfu_aoa_frame_item draws[$];

  // figures
  int counted;
  int not_ok;
  int missing;
  int dropped;
  int extremes;
  int status_count[16];
  int periods_low;
  int periods_high;
  real sum_square;
  real worst;
  string worst_what;
  int cal_error;

  function new(sfu_aoa_env env);
    super.new("aoa_accuracy", env);
  endfunction

  virtual task body();
    bit [31:0] data;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 10;
    if (!$value$plusargs("SNR_DB=%d", snr)) snr = 10;
    if (!$value$plusargs("PREAMBLE=%d", preamble)) preamble = 70;
    if (!$value$plusargs("CAL_FRAMES=%d", cal_frames)) cal_frames = 16;
    if (!$value$plusargs("CAL_DEG=%d", cal_degrees)) cal_degrees = 0;
    two_path = $test$plusargs("TWO_PATH");
    chain_phase_deg = $urandom_range(0, 359);
    chain_gain_tenths_db = $urandom_range(0, 20);

    counted = 0;
    not_ok = 0;
    missing = 0;
    dropped = 0;
    extremes = 0;
    foreach (status_count[i]) status_count[i] = 0;
    periods_low = 1 << 30;
    periods_high = 0;
    sum_square = 0.0;
    worst = 0.0;
    worst_what = "none";

    // Every frame is drawn up front, because the APB driver draws from the same generator
    // and its number of polls follows the block's latency.
    for (int i = 0; i <= cal_frames; i++) draws.push_back(draw_frame(cal_degrees * 10, 0));
    for (int i = 0; i < frames; i++)
      draws.push_back(draw_frame(int'($urandom_range(0, 1200)) - 600, two_path));

    env.setup_anchor();
    calibrate();
    for (int i = 0; i < frames; i++) measure(i);

    // a drop between pops would also leave its trace here
    env.read_reg(AOA_FIFO_STATUS, data);
    if (data[31:16] != 0) begin
      error($sformatf("FIFO_STATUS counts %0d dropped results", data[31:16]));
      if (data[31:16] > dropped) dropped = data[31:16];
    end
    report();
  endtask

  // A line-of-sight frame at the given angle, or the two-path channel around it. The clock
  // offset is uniform over +-20 ppm with each limit drawn one time in twenty.
  function sfu_aoa_frame_item draw_frame(int angle_tenths, bit reflector);
    sfu_aoa_frame_item frame;
    int side;
    int pick;
    frame = new_frame(preamble, preamble);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = snr;
    frame.angle_tenths = angle_tenths + 600;
    frame.chain_phase_deg = chain_phase_deg;
    frame.chain_gain_tenths_db = chain_gain_tenths_db;
    pick = $urandom_range(0, 19);
    frame.clock_code = (pick == 0) ? 0 : (pick == 1) ? 400 : $urandom_range(1, 399);

    // the reflector 40 degrees to one side, kept in front of the pair
    if (reflector) begin
      side = $urandom_range(0, 1) ? 400 : -400;
      if (angle_tenths + side > 900 || angle_tenths + side < -900) side = -side;
      frame.profile = AOA_PATH_REFLECTOR;
      frame.second_below_db = 6;
      frame.second_delay_tenths_ns = 20;
      frame.second_angle_tenths = side + 400;
    end
    frame.derive();
    return frame;
  endfunction

  function real units_to_degrees(real units);
    return units * 180.0 / 32768.0;
  endfunction

  // The sequence runs on the line of sight at a known angle with OFFSET at zero. The offset
  // it writes must match the model's sequence and the chain phase within its noise.
  task calibrate();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    bit [31:0] data;
    int expected;
    int difference;
    int chain;
    int psi_error;
    real unit;
    real bound;
    unit = PI / 32768.0;
    expected = sfu_aoa_ref_phase_units(PI * $sin(cal_degrees * PI / 180.0));
    env.set_offset(0);
    env.cal_start(expected, cal_frames);
    for (int i = 0; i < cal_frames; i++) begin
      frame = draws.pop_front();
      receive(frame, $sformatf("calibration %0d: %s", i, frame.sprint()), 1 << AOA_OK, item,
              ANGLE_ONLY);
    end
    check_cal(AOA_CAL_DONE, cal_frames, "calibration");

    // With DC removal on, the model's sums are nominal and the block's may lie anywhere
    // within the raw-phase bounds of the frames counted. The model then takes OFFSET as read.
    env.read_reg(AOA_OFFSET, data);
    difference = int'($signed(16'(data[15:0] - env.scoreboard.offset)));
    if ((env.dc_shift == 0 && difference != 0) || $abs(difference) > env.scoreboard.cal_slack + 1)
      error($sformatf("calibration: OFFSET %0d, the model's sequence gives %0d (slack %0d)",
                      data[15:0], env.scoreboard.offset, env.scoreboard.cal_slack));
    env.set_offset(data[15:0]);
    chain = sfu_aoa_ref_phase_units(frame.chain_phase_rad);
    cal_error = int'($signed(16'(data[15:0] - chain)));
    bound = 3.0;
    if (item.entry != null)
      bound += 5.0 * env.scoreboard.phase_sigma(item, item.entry.periods()) / unit /
          $sqrt(cal_frames);
    $display("calibration over %0d frames at %0d deg: OFFSET %0d, chain phase %0d deg (%0d units), error %0d of %0.1f units allowed",
             cal_frames, cal_degrees, data[15:0], chain_phase_deg - 180, chain, cal_error, bound);
    if ($abs(cal_error) > bound)
      error($sformatf("calibration: OFFSET %0d is %0d units from the chain phase %0d", data[15:0],
                      cal_error, chain));

    // The next frame at the same angle must give the expected phase. Its own noise adds to
    // the offset's, so the bound is the frame's phase bound on top of the offset's.
    frame = draws.pop_front();
    receive(frame, $sformatf("after the calibration: %s", frame.sprint()), 1 << AOA_OK, item,
              ANGLE_ONLY);
    if (item.entry == null) begin
      error("after the calibration: no entry");
      return;
    end
    psi_error = int'($signed(16'(item.entry.cal_phase() - expected)));
    bound += 5.0 * env.scoreboard.phase_sigma(item, item.entry.periods()) / unit;
    $display("after the calibration: phase %0d, expected %0d, error %0d of %0.1f units allowed",
             item.entry.cal_phase(), int'($signed(16'(expected))), psi_error, bound);
    if ($abs(psi_error) > bound)
      error($sformatf("after the calibration: phase %0d, expected %0d", item.entry.cal_phase(),
                      int'($signed(16'(expected)))));
  endtask

  // one frame at a uniform angle within +-60 degrees
  task measure(int index);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    string what;
    int statuses;
    real error_deg;
    frame = draws.pop_front();
    if (frame.clock_code == 0 || frame.clock_code == 400) extremes++;
    what = $sformatf("%s %0d: %s", two_path ? "two paths" : "line of sight", index,
                     frame.sprint());

    statuses = two_path ? angle_statuses() : (1 << AOA_OK);
    receive(frame, what, statuses, item, ANGLE_ONLY);
    if (item.dropped) dropped++;
    if (item.entry == null) begin
      missing++;
      error($sformatf("%s: no entry", what));
      return;
    end
    status_count[item.entry.status()]++;
    if (item.entry.status() != AOA_OK) not_ok++;
    if (!item.entry.has_angle()) begin
      missing++;
      error($sformatf("%s: entry without an angle: %s", what, item.entry.sprint()));
      return;
    end
    if (item.entry.periods() < periods_low) periods_low = item.entry.periods();
    if (item.entry.periods() > periods_high) periods_high = item.entry.periods();

    // against the channel's true angle
    error_deg = units_to_degrees(item.entry.angle() - item.angle_rad * 32768.0 / PI);
    $display("%s: error %0.3f deg", what, error_deg);
    sum_square += error_deg * error_deg;
    counted++;
    if ($abs(error_deg) > worst) begin
      worst = $abs(error_deg);
      worst_what = $sformatf("%s, %s", what, item.entry.sprint());
    end
  endtask

  task report();
    string statuses;
    statuses = "";
    foreach (status_count[i])
    if (status_count[i] != 0)
      statuses = {statuses, $sformatf(" %s=%0d", aoa_status_name(i), status_count[i])};
    $display("statuses:%s", statuses);
    $display("worst: %0.3f deg in %s", worst, worst_what);
    $display("ACCURACY_AOA channel=%s frames=%0d angles=%0d not_ok=%0d missing=%0d dropped=%0d sum_square_deg2=%0.6f worst_deg=%0.4f rms_deg=%0.4f periods=%0d-%0d extremes=%0d cal_error_units=%0d",
             two_path ? "two_path" : "los", frames, counted, not_ok, missing, dropped, sum_square,
             worst, (counted > 0) ? $sqrt(sum_square / counted) : 0.0,
             (counted > 0) ? periods_low : 0, periods_high, extremes, cal_error);
    if (!two_path && not_ok != 0) error($sformatf("%0d frames without status OK", not_ok));
    if (counted != frames) error($sformatf("%0d angles of %0d frames", counted, frames));
  endtask
endclass
