// Result FIFO, code guard, suspension and resets

class sfu_aoa_test_fifo extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_fifo", env);
  endfunction

  // One chain phase and OFFSET serve every frame, since results wait in the FIFO while
  // later frames arrive.
  int chain_phase;

  virtual task body();
    env.setup_anchor();
    chain_phase = $urandom_range(0, 359);
    calibrate_apb();
    overflow();
    flush();
    pop_at_push();
    flush_at_push();
  endtask

  // A flush acts in the cycle after its write and, in the cycle of a push, keeps the
  // pushed result. Each try leaves one older entry in the FIFO, flushes around the next
  // push, and judges the level by the push cycle that irq shows.
  task flush_at_push();
    sfu_aoa_expect item;
    longint end_cycle;
    longint target;
    longint access_cycle;
    longint flush_cycle;
    longint push_cycle;
    int push_delay;
    int delta;
    int offsets[8];
    int level;
    bit [31:0] status;
    bit [31:0] unused;
    bit err;
    bit hit;
    offsets = '{0, 1, -1, 0, 2, -2, 1, 0};
    frame_unread("before the flush tries", item);
    push_delay = int'(item.push_cycle - 1 -
                      longint'($floor((item.marker_end_phys - 64.0) / 128.0)));
    hit = 0;
    for (int t = 0; t < 8 && !hit; t++) begin
      env.reader.level(level, status);
      if (level == 0) frame_unread($sformatf("entry before flush try %0d", t), item);
      frame_start(item, $sformatf("push at a flush, try %0d", t));
      end_cycle = longint'($floor((item.marker_end_phys - 64.0) / 128.0));
      target = end_cycle + push_delay + offsets[t] - 1;
      access_at(target, 1, AOA_SOFT_RESET, 1 << AOA_SRST_FIFO, unused, err, access_cycle);
      flush_cycle = access_cycle + 1;
      while (item.push_cycle < 0 && env.vclk.cycle < access_cycle + 700) env.wait_cycles(8);
      if (item.push_cycle < 0) begin
        error($sformatf("flush try %0d: no push seen", t));
        continue;
      end
      push_cycle = item.push_cycle - 1;
      push_delay = int'(push_cycle - end_cycle);
      delta = int'(flush_cycle - push_cycle);
      env.reader.level(level, status);
      $display("flush try %0d: flush in cycle %0d, push in %0d (%0d), level %0d after", t,
               flush_cycle, push_cycle, delta, level);

      // the flushed entries go, and the pushed one stays unless the flush came after it
      env.scoreboard.flushed_except(delta <= 0 ? item : null);
      if (level != ((delta <= 0) ? 1 : 0))
        error($sformatf("flush try %0d: flush %0d cycles after the push left level %0d", t,
                        delta, level));
      if (delta == 0 && level == 1) begin
        hit = 1;
        env.coverage.sample_push(3);
      end
    end
    if (!hit) error("no flush acted in the cycle of a push");
  endtask

  // one clean frame, left in the FIFO
  task frame_unread(string what, output sfu_aoa_expect item);
    sfu_aoa_frame_item frame;
    frame = new_frame(24, 32);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    frame.chain_phase_deg = chain_phase;
    frame.derive();
    env.setup_channel(frame);
    if (!env.rx_enabled) env.set_rx_enable(1);
    if (env.offset != chain_offset(frame)) env.set_offset(chain_offset(frame));
    item = env.schedule(frame, what, 1 << AOA_OK);
    env.wait_frame_end(item, 700);
  endtask

  task check_fifo(int level, int drops, string what);
    bit [31:0] data;
    int count;
    env.reader.level(count, data);
    if (count != level || data[8] != (level == 0) || data[9] != (level == env.fifo_depth) ||
        data[31:16] != drops)
      error($sformatf("%s: FIFO_STATUS 0x%08h, expected level %0d and %0d drops", what, data,
                      level, drops));
  endtask

  // two more frames than the FIFO holds
  task overflow();
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    env.irq_seen = 0;
    for (int i = 0; i < env.fifo_depth + 2; i++) frame_unread($sformatf("overflow frame %0d", i), item);
    check_fifo(env.fifo_depth, 2, "after two drops");
    if (!env.irq_seen[AOA_IRQ_DROP]) error("no drop interrupt");
    if (!item.dropped) error("the last frame's result was not dropped");
    env.coverage.sample_push(1);
    env.reader.collect(env.fifo_depth, 100, entries);
    check_fifo(0, 2, "drained after the drops");
  endtask

  task flush();
    sfu_aoa_expect item;
    int waits;
    bit [31:0] data;
    bit err;
    frame_unread("flushed frame 0", item);
    frame_unread("flushed frame 1", item);
    check_fifo(2, 2, "before the flush");
    env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_FIFO);
    raw_access(0, AOA_FIFO_STATUS, 0, data, err, waits);
    if (waits != 0 || err)
      error($sformatf("access right after the flush: %0d waits, PSLVERR %0d", waits, err));
    if (data[7:0] != 0 || data[31:16] != 0)
      error($sformatf("FIFO_STATUS 0x%08h right after the flush", data));
    env.scoreboard.flushed();
    env.coverage.sample_reset(2, AOA_RX_SEARCH);
    check_fifo(0, 0, "after the flush");
  endtask

  // A FIFO_DATA9 read in the cycle of a push into the full FIFO keeps the push. The read
  // is timed from the push latency seen so far, and each try is judged by the push cycle
  // that irq shows afterwards.
  task pop_at_push();
    sfu_aoa_expect item;
    sfu_aoa_entry head;
    longint end_cycle;
    longint target;
    longint access_cycle;
    longint push_cycle;
    int push_delay;
    int delta;
    int offsets[10];
    bit hit;
    bit after_seen;
    int level;
    bit [31:0] status;
    bit err;
    offsets = '{0, 1, -1, 0, 2, -2, 1, 0, 3, -3};

    // fill the FIFO, and learn the push delay from the end of the marker symbol
    for (int i = 0; i < env.fifo_depth; i++) frame_unread($sformatf("fill %0d", i), item);
    push_delay = item.latency - 1;
    hit = 0;
    after_seen = 0;
    for (int t = 0; t < 10 && !(hit && after_seen); t++) begin
      env.reader.level(level, status);
      while (level < env.fifo_depth) begin
        frame_unread($sformatf("refill before try %0d", t), item);
        env.reader.level(level, status);
      end

      frame_start(item, $sformatf("push into a full FIFO, try %0d", t));
      end_cycle = longint'($floor((item.marker_end_phys - 64.0) / 128.0));
      target = end_cycle + push_delay + offsets[t];

      // words 0 to 8 of the head early, word 9 in the target cycle
      head = new();
      for (int w = 0; w < AOA_WORDS - 1; w++) env.reader.read(AOA_FIFO_DATA0 + 12'(4 * w), head.words[w]);
      access_at(target, 0, AOA_FIFO_DATA9, 0, head.words[9], err, access_cycle);
      env.scoreboard.check(head);
      while (item.push_cycle < 0 && env.vclk.cycle < access_cycle + 700) env.wait_cycles(8);
      if (item.push_cycle < 0) begin
        error($sformatf("try %0d: no push seen", t));
        continue;
      end
      push_cycle = item.push_cycle - 1;
      delta = int'(access_cycle - push_cycle);
      $display("try %0d: FIFO_DATA9 read in cycle %0d, push in %0d (%0d), result %s", t,
               access_cycle, push_cycle, delta, item.dropped ? "dropped" : "kept");
      if (item.dropped == (delta <= 0))
        error($sformatf("try %0d: read %0d cycles after the push, but the result was %s", t, delta,
                        item.dropped ? "dropped" : "kept"));
      if (delta == 0 && !item.dropped) begin
        hit = 1;
        env.coverage.sample_push(2);
      end
      if (delta == 1 && item.dropped) after_seen = 1;
      push_delay = int'(push_cycle - end_cycle);
    end
    if (!hit) error("no try read FIFO_DATA9 in the cycle of a push into a full FIFO");
    else if (!after_seen) $display("no try read one cycle after the push");
  endtask

  // schedules a clean frame without waiting for it
  task frame_start(output sfu_aoa_expect item, input string what);
    sfu_aoa_frame_item frame;
    frame = new_frame(24, 32);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    frame.chain_phase_deg = chain_phase;
    frame.derive();
    env.setup_channel(frame);
    item = env.schedule(frame, what, 1 << AOA_OK);
  endtask
endclass

class sfu_aoa_test_code_guard extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_code_guard", env);
  endfunction

  virtual task body();
    bit [31:0] word;
    bit [31:0] status;
    env.setup_anchor();

    // accepted with the receiver off
    code_write(0, 1, "receiver off");

    // refused while enabled and searching
    env.set_rx_enable(1);
    env.read_reg(AOA_STATUS, status);
    if (!status[AOA_STATUS_GUARD]) error("STATUS shows no code guard with RX_ENABLE set");
    code_write(1, 0, "receiver enabled");
    env.coverage.sample_guard(1);

    in_flight();
    after_disable();
    env.set_rx_enable(0);
    code_write(2, 1, "receiver off again");
  endtask

  // a new value into CODE[w], accepted or refused; a refused write leaves the old value
  task code_write(int w, bit accept, string what);
    bit [31:0] old_word;
    bit [31:0] new_word;
    bit [31:0] reread;
    bit err;
    env.read_reg(AOA_CODE_BASE + 12'(4 * w), old_word);
    new_word = ~old_word;
    env.apb.write(AOA_CODE_BASE + 12'(4 * w), new_word, err);
    env.read_reg(AOA_CODE_BASE + 12'(4 * w), reread);
    if (err == accept || reread != (accept ? new_word : old_word))
      error($sformatf("%s: CODE[%0d] write gave PSLVERR %0d and reads 0x%08h (was 0x%08h)", what, w,
                      err, reread, old_word));
    if (accept) env.write_reg(AOA_CODE_BASE + 12'(4 * w), old_word);
  endtask

  // refused in the summing of a frame
  task in_flight();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    int state;
    bit flight;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    item = env.schedule(frame, "frame with a refused code write", 1 << AOA_OK);
    wait_state(AOA_RX_SUMMING, frame.preamble * env.fft_n, "frame in flight");
    rx_state(state, flight);
    if (!flight) error("STATUS shows no frame in flight in the summing");
    code_write(3, 0, "frame in flight");
    env.coverage.sample_guard(2);
    env.wait_frame_end(item);
    env.reader.collect(1, 2000, entries);
  endtask

  // RX_ENABLE cleared in the summing ends the frame with ABORTED, and the guard holds
  // until that result is pushed
  task after_disable();
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    bit [31:0] old_word;
    bit [31:0] reread;
    bit err;
    longint cycles[$];
    bit refused[$];
    longint push_cycle;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    item = env.schedule(frame, "frame cut by RX_ENABLE", 1 << AOA_ABORTED);
    item.truth = 0;
    wait_state(AOA_RX_SUMMING, frame.preamble * env.fft_n, "frame before RX_ENABLE is cleared");
    env.read_reg(AOA_CODE_BASE + 12'(4 * 0), old_word);
    env.set_rx_enable(0);
    do begin
      env.apb.write(AOA_CODE_BASE + 12'(4 * 0), ~old_word, err);
      cycles.push_back(env.apb.last_access_cycle);
      refused.push_back(err);
    end while (err && cycles.size() < 200);
    env.read_reg(AOA_CODE_BASE + 12'(4 * 0), reread);
    if (reread != ~old_word) error("CODE write after the ABORTED push did not land");
    env.write_reg(AOA_CODE_BASE + 12'(4 * 0), old_word);
    env.wait_cycles(50);
    push_cycle = item.push_cycle - 1;
    if (item.push_cycle < 0) error("no push of the ABORTED result seen");
    else
      foreach (cycles[i]) begin
        if (cycles[i] < push_cycle && !refused[i])
          error($sformatf("code write in cycle %0d accepted before the ABORTED push in %0d",
                          cycles[i], push_cycle));
        if (cycles[i] > push_cycle + 1 && refused[i])
          error($sformatf("code write in cycle %0d refused after the ABORTED push in %0d",
                          cycles[i], push_cycle));
      end
    $display("RX_ENABLE cleared: %0d code writes refused, ABORTED pushed in cycle %0d", cycles.size() - 1,
             push_cycle);
    env.wait_frame_end(item, 200);
    env.reader.collect(1, 2000, entries);
  endtask
endclass

class sfu_aoa_test_resets extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_resets", env);
  endfunction

  virtual task body();
    env.setup_anchor();
    suspend();
    rx_reset();
    pin_reset();
    good_frame("frame after the resets");
    for (int kind = 1; kind <= 3; kind++)
      for (int state = AOA_RX_IDLE; state <= AOA_RX_RESULT; state++) reset_in_state(kind, state);
    pin_in_state(AOA_RX_ESTIMATE);
    pin_in_state(AOA_RX_RESULT);
    good_frame("frame after the resets in every state");
  endtask

  // Brings the receiver to a state: idle with RX_ENABLE clear, searching, or a frame in
  // its estimate, summing or result computation. Returns the frame's expectation, if any.
  task reach_state(int state, int status_mask, string what, output sfu_aoa_expect item);
    sfu_aoa_frame_item frame;
    item = null;
    if (state == AOA_RX_IDLE) begin
      env.set_rx_enable(0);
      return;
    end
    if (!env.rx_enabled) env.set_rx_enable(1);
    if (state == AOA_RX_SEARCH) return;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    item = env.schedule(frame, what, status_mask);
    item.truth = 0;
    if (state == AOA_RX_RESULT) begin
      env.wait_frame_end(item);
      wait_state(AOA_RX_RESULT, 600, what);
    end else begin
      wait_state(state, frame.preamble * env.fft_n, what);
    end
  endtask

  // 1 receive-path reset, 2 FIFO flush, 3 rx_suspend for 100 cycles
  task reset_in_state(int kind, int state);
    sfu_aoa_expect item;
    int status_mask;
    int now;
    bit flight;
    string what;
    what = $sformatf("%s in state %0d", (kind == 1) ? "receive-path reset" : (kind == 2) ?
                     "FIFO flush" : "suspension", state);

    // A flush leaves the frame alone; the other two abort it past detection, and a
    // suspension in the result computation may also let it finish.
    status_mask = (kind == 2) ? 1 << AOA_OK : (kind == 3 && state == AOA_RX_RESULT) ?
        (1 << AOA_OK) | (1 << AOA_ABORTED) : 1 << AOA_ABORTED;
    reach_state(state, status_mask, what, item);
    rx_state(now, flight);
    env.coverage.sample_reset(kind, now);
    case (kind)
      1: env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_RX);
      2: begin
        env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_FIFO);
        env.scoreboard.flushed();
      end
      default: begin
        env.vctl.cb.rx_suspend <= 1'b1;
        env.wait_cycles(100);
        env.vctl.cb.rx_suspend <= 1'b0;
      end
    endcase

    // the rest of a cut preamble would be found again
    if (item != null && kind != 2) env.set_rx_enable(0);
    if (item != null) begin
      env.wait_frame_end(item, 700);
      drain();
    end
  endtask

  task drain();
    int count;
    env.reader.drain(count);
  endtask

  // rst_n with a frame in its estimate or result computation
  task pin_in_state(int state);
    sfu_aoa_expect item;
    int now;
    bit flight;
    reach_state(state, 0, $sformatf("rst_n in state %0d", state), item);
    rx_state(now, flight);
    env.coverage.sample_reset(0, now);
    env.scoreboard.forget(item);
    env.apply_reset(3);
    env.learn_offset();
    env.wait_frame_end(item, 700);
    env.setup_anchor();
  endtask

  task good_frame(string what);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    env.set_offset(chain_offset(frame));
    receive(frame, what, 1 << AOA_OK, item);
  endtask

  // a frame stopped in the summing, for each way to stop it
  task frame_to_summing(string what, int status_mask, output sfu_aoa_expect item);
    sfu_aoa_frame_item frame;
    frame = new_frame();
    frame.profile = AOA_PATH_LOS;
    env.setup_channel(frame);
    env.set_offset(chain_offset(frame));
    if (!env.rx_enabled) env.set_rx_enable(1);
    item = env.schedule(frame, what, status_mask);
    item.truth = 0;
    wait_state(AOA_RX_SUMMING, frame.preamble * env.fft_n, what);
  endtask

  // rx_suspend in the summing: ABORTED, idle while high, and a frame after it
  task suspend();
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    int state;
    bit flight;
    frame_to_summing("frame cut by rx_suspend", 1 << AOA_ABORTED, item);
    env.coverage.sample_reset(3, AOA_RX_SUMMING);
    env.vctl.cb.rx_suspend <= 1'b1;
    env.wait_cycles(20);
    rx_state(state, flight);
    if (state != AOA_RX_IDLE || flight)
      error($sformatf("receive state %0d, in flight %0d while suspended", state, flight));
    env.wait_frame_end(item, 100);
    rx_state(state, flight);
    if (state != AOA_RX_IDLE) error($sformatf("receive state %0d while suspended", state));
    env.vctl.cb.rx_suspend <= 1'b0;
    env.wait_cycles(20);
    rx_state(state, flight);
    if (state != AOA_RX_SEARCH)
      error($sformatf("receive state %0d after the suspension ended", state));
    env.reader.collect(1, 100, entries);
    good_frame("frame after the suspension");
  endtask

  // receive-path reset in the summing: ABORTED, settings kept, no wait in the next access
  task rx_reset();
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    bit [31:0] values_before[4];
    bit [31:0] values_after[4];
    bit [11:0] kept[4];
    bit [31:0] data;
    bit err;
    int waits;
    kept = '{AOA_ANGLE_CFG, AOA_OFFSET, AOA_TABLE_BASE + 12'(4 * 40), AOA_CODE_BASE + 12'(4 * 2)};
    frame_to_summing("frame cut by the receive-path reset", 1 << AOA_ABORTED, item);
    foreach (kept[i]) env.read_reg(kept[i], values_before[i]);
    env.coverage.sample_reset(1, AOA_RX_SUMMING);
    env.write_reg(AOA_SOFT_RESET, 1 << AOA_SRST_RX);
    raw_access(0, AOA_CTRL, 0, data, err, waits);
    if (waits != 0 || err || data[0] != 1)
      error($sformatf("access right after the receive-path reset: %0d waits, PSLVERR %0d, CTRL 0x%08h",
                      waits, err, data));

    // the rest of the preamble would be found again
    env.set_rx_enable(0);
    foreach (kept[i]) begin
      env.read_reg(kept[i], values_after[i]);
      if (values_after[i] != values_before[i])
        error($sformatf("receive-path reset changed 0x%03h from 0x%08h to 0x%08h", kept[i],
                        values_before[i], values_after[i]));
    end
    env.wait_frame_end(item, 100);
    env.reader.collect(1, 100, entries);
    good_frame("frame after the receive-path reset");
  endtask

  // rst_n in the summing: no result, every register at reset, the first access waits
  task pin_reset();
    sfu_aoa_expect item;
    bit [31:0] data;
    bit err;
    int waits;
    frame_to_summing("frame cut by rst_n", 0, item);
    env.coverage.sample_reset(0, AOA_RX_SUMMING);
    env.scoreboard.forget(item);
    #0.3;
    env.vclk.rst_n = 1'b0;
    env.wait_cycles(5);
    env.mirror_reset();

    // the setup phase in the cycle of the release
    @(env.vclk.cb);
    #0.3;
    env.vclk.rst_n = 1'b1;
    raw_access(0, AOA_ID, 0, data, err, waits, 1);
    $display("first access after rst_n: %0d wait states", waits);
    if (data != AOA_ID_VALUE || err) error($sformatf("first read after rst_n: 0x%08h, PSLVERR %0d", data, err));
    if (waits < 1 || waits > 2) error($sformatf("first access after rst_n took %0d wait states", waits));
    env.learn_offset();
    check_reg(AOA_CTRL, 0, '1, "CTRL after rst_n");
    check_reg(AOA_FIFO_STATUS, 32'h100, '1, "FIFO_STATUS after rst_n");
    check_reg(AOA_OFFSET, 0, '1, "OFFSET after rst_n");
    check_reg(AOA_TAG, 0, '1, "TAG after rst_n");
    check_reg(AOA_TABLE_BASE + 12'(4 * 40), 0, '1, "table after rst_n");
    check_reg(AOA_CODE_BASE, 0, '1, "code after rst_n");
    env.wait_frame_end(item, 100);
    env.setup_anchor();
  endtask
endclass

// The code guard across the end of a frame. RX_ENABLE is cleared in a chosen cycle near the
// end of acquisition, so that from the cycle after it only the frame in flight holds the
// guard, and then CODE is written, or STATUS read, in every access slot until the push has
// passed. An access up to the push cycle must be refused, with STATUS showing the guard and
// the frame in flight, and the first one after it taken. The clear is walked over the end of
// acquisition, which turns the frame's own end into ABORTED, and each place is tried with
// the first access one cycle apart, so that together the tries reach every cycle around the
// push. The walk is made on clean frames, whose push follows the marker period's close, its
// products and the angle, and on SHORT_PREAMBLE frames, whose push follows the end at once.
// A receive-path reset after the clear ends a clean frame again in its result computation.
class sfu_aoa_test_guard_handover extends sfu_aoa_test_base;
  function new(sfu_aoa_env env);
    super.new("aoa_guard_handover", env);
  endfunction

  int chain_phase;
  int own_clean_k;
  int tries;
  int own_ends;
  int aborted_ends;
  bit probed_push;
  bit probed_after;
  bit status_push;
  bit status_after;

  virtual task body();
    env.setup_anchor();
    chain_phase = $urandom_range(0, 359);
    calibrate_apb();
    walk(0);
    walk(1);
    for (int lead = 0; lead < 2; lead++) reset_in_result(lead);
    $display("%0d tries: %0d frames ended as their own, %0d ABORTED", tries, own_ends,
             aborted_ends);
    if (own_ends == 0 || aborted_ends == 0)
      error("the clear of RX_ENABLE never crossed the end of acquisition");
    if (!probed_push || !probed_after)
      error($sformatf("no CODE write in the push cycle (%0d) or in the cycle after it (%0d)",
                      probed_push, probed_after));
    if (!status_push || !status_after)
      error($sformatf("no STATUS read in the push cycle (%0d) or in the cycle after it (%0d)",
                      status_push, status_after));
  endtask

  // Walks the clear over the end of acquisition: outward from a guess until the outcome
  // differs, then halving the step, and then both leads and both kinds of access on each
  // side of the place found.
  task walk(bit short_frames);
    int k;
    int step;
    int aborted_k;
    int own_k;
    bit aborted;
    bit seen_aborted;
    bit seen_own;
    k = 28;
    step = 16;
    seen_aborted = 0;
    seen_own = 0;
    for (int t = 0; t < 12 && !(seen_aborted && seen_own && own_k - aborted_k <= 1); t++) begin
      try_clear(short_frames, k, t % 2, t % 4 >= 2, 0, aborted);
      if (aborted) begin
        seen_aborted = 1;
        aborted_k = k;
      end else begin
        seen_own = 1;
        own_k = k;
      end
      if (seen_aborted && seen_own) begin
        step = (own_k - aborted_k) / 2;
        if (step < 1) step = 1;
        k = aborted_k + step;
      end else begin
        k += aborted ? step : -step;
      end
    end
    if (!(seen_aborted && seen_own)) begin
      error($sformatf("%s frames: the clear of RX_ENABLE did not cross the end of acquisition",
                      short_frames ? "SHORT_PREAMBLE" : "clean"));
      return;
    end
    $display("%s frames: ABORTED with the clear %0d cycles after the end of the marker symbol, not at %0d",
             short_frames ? "SHORT_PREAMBLE" : "clean", aborted_k, own_k);
    if (!short_frames) own_clean_k = own_k;
    for (int i = 0; i < 8; i++)
      try_clear(short_frames, (i < 4) ? aborted_k : own_k, i % 2, i % 4 >= 2, 0, aborted);
  endtask

  // a clean frame, RX_ENABLE cleared after its acquisition has ended and a receive-path reset
  // right after that
  task reset_in_result(int lead);
    bit aborted;
    try_clear(0, own_clean_k + 2, lead, 0, 1, aborted);
    if (!aborted) error("the receive-path reset in the result computation did not give ABORTED");
  endtask

  // One frame with RX_ENABLE cleared in access cycle E + k, E the cycle that ends the marker
  // symbol at the ADC port, and the accesses from the cycle after it plus lead.
  task try_clear(bit short_frame, int k, int lead, bit status_reads, bit rx_reset,
                 output bit aborted);
    sfu_aoa_frame_item frame;
    sfu_aoa_expect item;
    sfu_aoa_entry entries[$];
    longint end_cycle;
    longint clear_cycle;
    longint irq_cycle;
    longint push_cycle;
    longint cycles[$];
    bit [31:0] values[$];
    bit refused[$];
    bit [31:0] old_word;
    bit [31:0] new_word;
    bit [31:0] data;
    bit [31:0] unused;
    bit err;
    bit taken;
    int waits;
    int w;
    int status_mask;
    string what;
    tries++;
    w = $urandom_range(0, env.fft_n / 64 - 1);
    frame = new_frame(24, 32);
    frame.profile = AOA_PATH_LOS;
    frame.snr_db = 20;
    frame.chain_phase_deg = chain_phase;
    frame.derive();
    env.setup_channel(frame);
    if (env.offset != chain_offset(frame)) env.set_offset(chain_offset(frame));
    if (short_frame) env.set_acq('h40, 3, 8, 'h80, frame.preamble + 8);
    if (!env.rx_enabled) env.set_rx_enable(1);
    what = $sformatf("%s frame, RX_ENABLE cleared at %0d%s, %s from %0d cycles after",
                     short_frame ? "SHORT_PREAMBLE" : "clean", k,
                     rx_reset ? " with a receive-path reset" : "",
                     status_reads ? "STATUS read" : "CODE written", lead + (rx_reset ? 4 : 2));
    status_mask = (1 << AOA_ABORTED) | (short_frame ? (1 << AOA_SHORT_PREAMBLE) : angle_statuses());
    item = env.schedule(frame, what, status_mask);
    item.truth = 0;
    env.read_reg(AOA_CODE_BASE + 12'(4 * w), old_word);
    new_word = ~old_word;
    end_cycle = longint'($floor((item.marker_end_phys - 64.0) / 128.0));

    // from the clear on, the test alone drives the bus and watches irq
    do @(env.vclk.cb); while (env.vclk.cb.cycle + apb_lead < end_cycle + k - 16);
    env.irq_service = 0;
    while (env.apb.busy) @(env.vclk.cb);
    if (env.vctl.cb.irq === 1'b1) error($sformatf("%s: irq high before the clear", what));
    irq_cycle = -1;
    fork
      begin
        while (irq_cycle < 0) begin
          @(env.vctl.cb);
          if (env.vctl.cb.irq === 1'b1) irq_cycle = env.vclk.cb.cycle;
        end
      end
    join_none
    access_at(end_cycle + k, 1, AOA_CTRL, 0, unused, err, clear_cycle);
    env.rx_enabled = 0;
    if (err) error($sformatf("%s: the clear of RX_ENABLE gave PSLVERR", what));
    if (rx_reset) raw_access(1, AOA_SOFT_RESET, 1 << AOA_SRST_RX, unused, err, waits);
    if (lead) @(env.vapb.cb);

    // accesses back to back until one write is taken, or until reads have passed the push
    taken = 0;
    while (!taken && cycles.size() < 1000 &&
           !(status_reads && irq_cycle >= 0 && env.apb.last_access_cycle > irq_cycle + 1)) begin
      if (status_reads) raw_access(0, AOA_STATUS, 0, data, err, waits);
      else raw_access(1, AOA_CODE_BASE + 12'(4 * w), new_word, data, err, waits);
      cycles.push_back(env.apb.last_access_cycle);
      values.push_back(data);
      refused.push_back(err);
      taken = !status_reads && !err;
    end
    while (irq_cycle < 0 && env.vclk.cycle < clear_cycle + 1000) @(env.vclk.cb);
    if (irq_cycle < 0) begin
      error($sformatf("%s: no push within 1000 cycles of the clear", what));
      env.irq_service = 1;
      return;
    end

    // the push, serviced as the monitor would have done
    push_cycle = irq_cycle - 1;
    env.scoreboard.irq_pending = 1;
    env.read_reg(AOA_IRQ_STATUS, data);
    env.irq_seen |= data[3:0];
    if (data[AOA_IRQ_PUSH]) env.push_seen(irq_cycle, 0);
    if (data[AOA_IRQ_DROP]) env.push_seen(irq_cycle, 1);
    env.scoreboard.irq_pending = 0;
    env.write_reg(AOA_IRQ_STATUS, data & 32'hF);
    env.wait_cycles(2);
    env.irq_service = 1;
    if (item.push_cycle != irq_cycle) begin
      $display("%s: the push in cycle %0d was not this frame's, try not judged", what, push_cycle);
      env.wait_frame_end(item, 700);
      env.reader.collect(1, 2000, entries);
      aborted = 1;
      return;
    end

    // refused up to the push cycle, whose busy still holds the guard, and taken after it
    foreach (cycles[i]) begin
      bit guarded;
      guarded = cycles[i] <= push_cycle;
      if (status_reads) begin
        if (refused[i] || values[i][AOA_STATUS_GUARD] != guarded ||
            values[i][AOA_STATUS_IN_FLIGHT] != guarded)
          error($sformatf("%s: STATUS 0x%08h (PSLVERR %0d) in cycle %0d, push in %0d", what,
                          values[i], refused[i], cycles[i], push_cycle));
        if (cycles[i] == push_cycle) status_push = 1;
        if (cycles[i] == push_cycle + 1) status_after = 1;
      end else begin
        if (refused[i] != guarded)
          error($sformatf("%s: CODE write in cycle %0d %s, push in %0d", what, cycles[i],
                          refused[i] ? "refused" : "taken", push_cycle));
        if (cycles[i] == push_cycle && refused[i]) probed_push = 1;
        if (cycles[i] == push_cycle + 1 && !refused[i]) probed_after = 1;
      end
    end
    if (!status_reads && !taken) error($sformatf("%s: no CODE write taken", what));
    $display("%s: clear in cycle %0d, push in %0d, %0d accesses from %0d to %0d", what,
             clear_cycle, push_cycle, cycles.size(), cycles[0], cycles[cycles.size()-1]);

    // the taken write landed, and the old word goes back before the next frame
    env.read_reg(AOA_CODE_BASE + 12'(4 * w), data);
    if (data != (taken ? new_word : old_word))
      error($sformatf("%s: CODE[%0d] reads 0x%08h after the writes", what, w, data));
    if (taken) env.write_reg(AOA_CODE_BASE + 12'(4 * w), old_word);
    if (short_frame) env.set_acq('h40, 3, 8, 'h80, 1);

    // the entry against the model, which was given the old code
    env.reader.collect(1, 2000, entries);
    aborted = entries.size() > 0 && entries[0].status() == AOA_ABORTED;
    if (aborted) aborted_ends++;
    else own_ends++;
  endtask
endclass
