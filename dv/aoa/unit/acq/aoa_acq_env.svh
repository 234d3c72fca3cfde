// Tap unit stand-in, result stand-in and cycle monitor of the acquisition testbench

// unit outputs of one cycle
typedef struct {
  bit period_start;
  bit period_lane;
  bit [1:0] slip;
  bit stop;
  bit judge;
  int judge_period;
  bit judge_last;
  bit end_pulse;
  int end_status;
  int symbols;
  longint base_time;
  longint marker_time;
  int drift;
  int slip_start;
  bit busy;
  int state;
  bit dc_freeze;
} aoa_acq_view;

// Counts the samples of each period from the period start, takes the slip 8
// cycles ahead of each boundary and closes a period a set number of cycles
// after its last sample left the front end.
class aoa_taps_model;
  int n;
  int close_delay;
  bit active;
  int period;
  longint base;
  bit slip_taken;
  int slip_value;
  bit [1:0] slip_code;
  longint slip_cycle;
  longint boundary;
  longint bounds[$];
  int slips[$];
  longint close_seen[$];
  longint due_cycle[$];
  int due_period[$];
  int errors;

  function new(int fft_n);
    n = fft_n;
    close_delay = 0;
    active = 0;
    errors = 0;
  endfunction

  // forget the periods of the last frame
  function void forget();
    active = 0;
    bounds.delete();
    slips.delete();
    close_seen.delete();
    due_cycle.delete();
    due_period.delete();
  endfunction

  function void start(longint sample);
    active = 1;
    period = 0;
    base = sample;
    slip_taken = 0;
    bounds.delete();
    slips.delete();
    close_seen.delete();
    due_cycle.delete();
    due_period.delete();
    bounds.push_back(sample);
    slip_cycle = (base + n - 1) / 2 - 8;
  endfunction

  // one cycle with pair `cycle` at the front end's output, returns the close
  // to drive for the next cycle
  function void clock(longint cycle, aoa_acq_view view, output bit close, output int close_period);
    close = 0;
    close_period = 0;
    if (view.stop) begin
      active = 0;
      due_cycle.delete();
      due_period.delete();
    end
    if (view.period_start) start(2 * cycle + view.period_lane);
    if (active) begin
      if (cycle == slip_cycle) begin
        slip_code = view.slip;
        slip_value = (view.slip == 2'b01) ? 1 : ((view.slip == 2'b11) ? -1 : 0);
        slip_taken = 1;
        boundary = base + n + slip_value;
      end else if (slip_taken && view.slip != slip_code) begin
        $error("taps: slip for boundary %0d changed from %b to %b %0d cycles before it", period + 1,
               slip_code, view.slip, boundary / 2 - cycle);
        errors++;
      end
      if (slip_taken && cycle == (boundary - 1) / 2) begin
        due_cycle.push_back(cycle + close_delay);
        due_period.push_back(period);
      end
      if (slip_taken && cycle == boundary / 2) begin
        base = boundary;
        period++;
        bounds.push_back(base);
        slips.push_back(slip_value);
        slip_taken = 0;
        slip_cycle = (base + n - 1) / 2 - 8;
      end
    end
    if (due_cycle.size() > 0 && due_cycle[0] == cycle) begin
      close = 1;
      close_period = due_period[0];
      close_seen.push_back(cycle + 1);
      void'(due_cycle.pop_front());
      void'(due_period.pop_front());
    end
  endfunction
endclass

// Pushes the result of each ended frame, an error at once and an OK result
// after a delay that stands for the angle computation.
class aoa_result_stub;
  longint push_cycle;
  bit pending;
  int ok_delay_min;
  int ok_delay_max;

  function new();
    pending = 0;
    ok_delay_min = 20;
    ok_delay_max = 600;
  endfunction

  function bit clock(longint cycle, aoa_acq_view view);
    if (view.end_pulse) begin
      pending = 1;
      if (view.end_status == AOA_ST_OK) push_cycle = cycle + $urandom_range(ok_delay_min, ok_delay_max);
      else push_cycle = cycle + $urandom_range(1, 3);
    end
    if (pending && cycle == push_cycle) begin
      pending = 0;
      return 1;
    end
    return 0;
  endfunction
endclass

// Watches every cycle: judgments against the closes, the frame end and its
// outputs, busy and state around the push.
class aoa_acq_monitor;
  int judge_limit;
  aoa_taps_model taps;
  int next_judge;
  longint judge_seen[$];
  bit last_judged;
  bit ended;
  int end_count;
  aoa_acq_view end_view;
  longint end_cycle;
  bit pushed;
  longint push_seen;
  bit start_seen;
  longint start_cycle;
  int late_reported;
  int latency_min;
  int latency_max;
  int frame_min;
  int frame_max;
  int after_bound_min;
  int after_bound_max;
  int errors;
  bit prev_push;

  function new(aoa_taps_model taps_in, int limit);
    taps = taps_in;
    judge_limit = limit;
    latency_min = 1 << 30;
    latency_max = 0;
    after_bound_min = 1 << 30;
    after_bound_max = 0;
    errors = 0;
    prev_push = 0;
    clear();
  endfunction

  function void clear();
    next_judge = 0;
    judge_seen.delete();
    last_judged = 0;
    ended = 0;
    end_count = 0;
    pushed = 0;
    start_seen = 0;
    late_reported = 0;
    frame_min = 1 << 30;
    frame_max = 0;
  endfunction

  function void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function void clock(longint cycle, aoa_acq_view view, bit push, bit rx_on);
    if (view.dc_freeze != view.busy) fail("dc_freeze differs from busy");
    if (prev_push && view.busy) fail("busy still high the cycle after the push");
    if (prev_push && rx_on && view.state != AOA_ACQ_SEARCH) begin
      fail($sformatf("state %0d the cycle after the push, search expected", view.state));
    end
    prev_push = push;
    if (ended && !pushed && (!view.busy || view.state != AOA_ACQ_RESULT)) begin
      fail($sformatf("busy %0d state %0d between the end and the push", view.busy, view.state));
    end
    if (view.period_start) begin
      if (start_seen && !ended) fail("second period start in one frame");
      start_seen  = 1;
      start_cycle = cycle;
    end
    if (view.judge) begin
      int latency;
      if (ended) fail("judgment after the frame end");
      if (view.judge_period != next_judge) begin
        fail($sformatf("judged period %0d, expected %0d", view.judge_period, next_judge));
      end
      if (view.judge_period >= taps.close_seen.size()) begin
        fail($sformatf("period %0d judged before its close", view.judge_period));
      end else begin
        latency = int'(cycle - taps.close_seen[view.judge_period]);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency < frame_min) frame_min = latency;
        if (latency > frame_max) frame_max = latency;
        if (latency < 1 || latency > judge_limit) begin
          fail($sformatf("period %0d judged %0d cycles after its close, limit %0d", view.judge_period,
                         latency, judge_limit));
        end
      end
      // against the cycle whose pair holds the first sample of the next period
      if (view.judge_period + 1 < taps.bounds.size()) begin
        int after = int'(cycle - taps.bounds[view.judge_period+1] / 2);
        if (after < after_bound_min) after_bound_min = after;
        if (after > after_bound_max) after_bound_max = after;
      end
      judge_seen.push_back(cycle);
      next_judge = view.judge_period + 1;
      if (view.judge_last) last_judged = 1;
    end
    // a closed period must be judged in time while the frame runs
    if (!ended && !view.end_pulse && next_judge < taps.close_seen.size() && late_reported == 0 &&
        cycle - taps.close_seen[next_judge] > judge_limit) begin
      fail($sformatf("period %0d not judged %0d cycles after its close", next_judge, judge_limit));
      late_reported = 1;
    end
    if (view.end_pulse) begin
      if (ended && end_view.end_status != AOA_ST_OK) fail("second end after an error end");
      if (view.end_status == AOA_ST_OK && !(view.judge && view.judge_last)) begin
        fail("OK end without the marker period's judgment");
      end
      if (!view.stop) fail("end without stop");
      ended = 1;
      end_count++;
      end_view = view;
      end_cycle = cycle;
    end else if (view.stop) begin
      fail("stop without an end");
    end
    if (push) begin
      if (!ended) fail("push without an end");
      pushed = 1;
      push_seen = cycle;
    end
  endfunction
endclass

// A random ternary code of N/4 chips, the best of a few draws by peak over the
// largest periodic sidelobe.
function automatic void aoa_draw_code(int chips, ref int code[]);
  int trial[];
  real best;
  best  = 0.0;
  trial = new[chips];
  code  = new[chips];
  for (int draw = 0; draw < 32; draw++) begin
    int peak;
    int worst;
    peak  = 0;
    worst = 1;
    foreach (trial[k]) begin
      int r = $urandom_range(0, 3);
      trial[k] = (r == 0) ? 0 : ((r == 1) ? -1 : 1);
      peak += trial[k] * trial[k];
    end
    for (int lag = 1; lag < chips; lag++) begin
      int sum = 0;
      foreach (trial[k]) sum += trial[k] * trial[(k+lag)%chips];
      if (sum < 0) sum = -sum;
      if (sum > worst) worst = sum;
    end
    if (real'(peak) / worst > best) begin
      best = real'(peak) / worst;
      code = trial;
    end
  end
endfunction
