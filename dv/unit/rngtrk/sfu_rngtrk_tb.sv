// Unit testbench for the ranging unit and the tracker
`timescale 1ns / 1ps

module sfu_rngtrk_tb;
  parameter int CTRL_COUNT = 8;
  parameter int FFT_N = 1024;
  parameter int RANDOM_COMMANDS = 400;

  `include "rngtrk_model.svh"

  localparam int LATENCY_LIMIT = 190;
  localparam bit [31:0] LIMIT_LARGE = 32'h7FFF_FFFF;

  typedef struct {
    bit is_predict;
    bit [2:0] ctrl;
    bit [7:0] mask;
    bit [7:0] poll_tag;
    bit [7:0] reply_tag;
    bit [7:0] final_tag;
    bit [39:0] rx1;
    bit [39:0] tx2;
    bit [39:0] rx3;
    bit [39:0] tp;
    bit hit;
    bit [39:0] tx1;
    bit [39:0] rx2;
    bit [15:0] d2;
    bit [39:0] tx3;
    int accept_cycle;
    bit check_latency;
  } command_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [39:0] sys_time = '0;
  int cycle = 0;

  // host side
  logic host_cmd_valid = 1'b0;
  logic rng_cmd_ready;
  logic host_cmd_type = 1'b0;
  logic [2:0] host_cmd_ctrl = '0;
  logic [CTRL_COUNT-1:0] host_cmd_mask = '0;
  logic [7:0] host_cmd_poll_tag = '0;
  logic [7:0] host_cmd_reply_tag = '0;
  logic [7:0] host_cmd_final_tag = '0;
  logic [39:0] host_cmd_rx1 = '0;
  logic [39:0] host_cmd_tx2 = '0;
  logic [39:0] host_cmd_rx3 = '0;
  logic [39:0] host_cmd_tp = '0;
  logic [15:0] cfg_trk_alpha = '0;
  logic [15:0] cfg_trk_beta = '0;
  logic [31:0] cfg_trk_dt_limit = LIMIT_LARGE;
  logic [CTRL_COUNT-1:0] host_trk_clear = '0;

  // lookup stand-in
  logic rng_lookup_valid;
  logic [7:0] rng_lookup_tx1_tag;
  logic [7:0] rng_lookup_rx2_tag;
  logic [7:0] rng_lookup_tx3_tag;
  logic [39:0] tsu_lookup_tx1_time;
  logic tsu_lookup_tx1_hit;
  logic [39:0] tsu_lookup_rx2_time;
  logic [15:0] tsu_lookup_rx2_drift2;
  logic tsu_lookup_rx2_hit;
  logic [39:0] tsu_lookup_tx3_time;
  logic tsu_lookup_tx3_hit;

  // ranging to tracker
  logic rng_out_valid;
  logic trk_in_ready;
  logic rng_out_type;
  logic [3:0] rng_out_status;
  logic [2:0] rng_out_ctrl;
  logic [CTRL_COUNT-1:0] rng_out_mask;
  logic [7:0] rng_out_tag;
  logic [23:0] rng_out_tof;
  logic [39:0] rng_out_tk;
  logic [39:0] rng_out_tp;

  logic trk_result_valid;
  logic [127:0] trk_result_entry;
  logic trk_busy;

  bit [39:0] tx_table[256];
  bit tx_valid[256];
  bit [39:0] rx_table[256];
  bit [15:0] rx_drift[256];
  bit rx_valid[256];

  rngtrk_model model;
  command_t pending[$];
  bit [127:0] expected[$];
  int expected_cycle[$];
  bit expected_latency[$];
  int errors = 0;
  int checked = 0;
  int range_results = 0;
  int max_latency = 0;
  bit [7:0] next_tx_tag = 0;
  bit [7:0] next_rx_tag = 0;
  int last_accept = -100;
  int spacing = 10;
  bit send_now = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    sys_time <= sys_time + 40'd128;
  end

  // lookup answers one cycle after the request
  always @(posedge clk) begin
    if (rng_lookup_valid) begin
      tsu_lookup_tx1_time <= tx_table[rng_lookup_tx1_tag];
      tsu_lookup_tx1_hit <= tx_valid[rng_lookup_tx1_tag];
      tsu_lookup_rx2_time <= rx_table[rng_lookup_rx2_tag];
      tsu_lookup_rx2_drift2 <= rx_drift[rng_lookup_rx2_tag];
      tsu_lookup_rx2_hit <= rx_valid[rng_lookup_rx2_tag];
      tsu_lookup_tx3_time <= tx_table[rng_lookup_tx3_tag];
      tsu_lookup_tx3_hit <= tx_valid[rng_lookup_tx3_tag];
    end
  end

  sfu_rng #(
      .FFT_N(FFT_N),
      .CTRL_COUNT(CTRL_COUNT)
  ) u_rng (
      .clk(clk),
      .rst_n(rst_n),
      .host_cmd_valid(host_cmd_valid),
      .rng_cmd_ready(rng_cmd_ready),
      .host_cmd_type(host_cmd_type),
      .host_cmd_ctrl(host_cmd_ctrl),
      .host_cmd_mask(host_cmd_mask),
      .host_cmd_poll_tag(host_cmd_poll_tag),
      .host_cmd_reply_tag(host_cmd_reply_tag),
      .host_cmd_final_tag(host_cmd_final_tag),
      .host_cmd_rx1(host_cmd_rx1),
      .host_cmd_tx2(host_cmd_tx2),
      .host_cmd_rx3(host_cmd_rx3),
      .host_cmd_tp(host_cmd_tp),
      .rng_lookup_valid(rng_lookup_valid),
      .rng_lookup_tx1_tag(rng_lookup_tx1_tag),
      .rng_lookup_rx2_tag(rng_lookup_rx2_tag),
      .rng_lookup_tx3_tag(rng_lookup_tx3_tag),
      .tsu_lookup_tx1_time(tsu_lookup_tx1_time),
      .tsu_lookup_tx1_hit(tsu_lookup_tx1_hit),
      .tsu_lookup_rx2_time(tsu_lookup_rx2_time),
      .tsu_lookup_rx2_drift2(tsu_lookup_rx2_drift2),
      .tsu_lookup_rx2_hit(tsu_lookup_rx2_hit),
      .tsu_lookup_tx3_time(tsu_lookup_tx3_time),
      .tsu_lookup_tx3_hit(tsu_lookup_tx3_hit),
      .rng_out_valid(rng_out_valid),
      .trk_in_ready(trk_in_ready),
      .rng_out_type(rng_out_type),
      .rng_out_status(rng_out_status),
      .rng_out_ctrl(rng_out_ctrl),
      .rng_out_mask(rng_out_mask),
      .rng_out_tag(rng_out_tag),
      .rng_out_tof(rng_out_tof),
      .rng_out_tk(rng_out_tk),
      .rng_out_tp(rng_out_tp)
  );

  sfu_trk #(
      .CTRL_COUNT(CTRL_COUNT)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .sys_time(sys_time),
      .cfg_trk_alpha(cfg_trk_alpha),
      .cfg_trk_beta(cfg_trk_beta),
      .cfg_trk_dt_limit(cfg_trk_dt_limit),
      .host_trk_clear(host_trk_clear),
      .rng_out_valid(rng_out_valid),
      .trk_in_ready(trk_in_ready),
      .rng_out_type(rng_out_type),
      .rng_out_status(rng_out_status),
      .rng_out_ctrl(rng_out_ctrl),
      .rng_out_mask(rng_out_mask),
      .rng_out_tag(rng_out_tag),
      .rng_out_tof(rng_out_tof),
      .rng_out_tk(rng_out_tk),
      .rng_out_tp(rng_out_tp),
      .trk_result_valid(trk_result_valid),
      .trk_result_entry(trk_result_entry),
      .trk_busy(trk_busy)
  );

  // scoreboard
  function automatic void model_next();
    command_t cmd;
    bit [127:0] results[$];
    cmd = pending.pop_front();
    if (cmd.is_predict) begin
      model.predict_command(cmd.mask, cmd.tp, results);
    end else begin
      results.push_back(model.range_command(
                        cmd.ctrl,
                        cmd.reply_tag,
                        cmd.tp,
                        cmd.hit,
                        cmd.tx1,
                        cmd.rx2,
                        cmd.d2,
                        cmd.tx3,
                        cmd.rx1,
                        cmd.tx2,
                        cmd.rx3
                        ));
    end
    foreach (results[i]) begin
      expected.push_back(results[i]);
      expected_cycle.push_back(cmd.accept_cycle);
      expected_latency.push_back(!cmd.is_predict && cmd.check_latency);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && trk_result_valid) begin
      int accepted;
      bit [127:0] want;
      while (expected.size() == 0 && pending.size() != 0) model_next();
      if (expected.size() == 0) begin
        $error("unexpected result %h", trk_result_entry);
        errors++;
      end else begin
        want = expected.pop_front();
        accepted = expected_cycle.pop_front();
        checked++;
        if ($test$plusargs("verbose"))
          $display("%0d: result %h accepted %0d", cycle, trk_result_entry, accepted);
        if (trk_result_entry !== want) begin
          $error("result mismatch at cycle %0d: got %h, expected %h", cycle, trk_result_entry,
                 want);
          errors++;
        end
        if (expected_latency.pop_front()) begin
          range_results++;
          if (cycle - accepted > max_latency) max_latency = cycle - accepted;
          if (cycle - accepted > LATENCY_LIMIT) begin
            $error("range result after %0d cycles", cycle - accepted);
            errors++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rng_out_valid && trk_in_ready && $test$plusargs("verbose"))
      $display(
          "%0d: ranging out type %0d status %0d tag %h",
          cycle,
          rng_out_type,
          rng_out_status,
          rng_out_tag
      );
  end

  // host command transfer
  task automatic send(input command_t cmd);
    while (cycle < last_accept + spacing) @(posedge clk);
    if (send_now) send_now = 1'b0;
    else @(negedge clk);
    host_cmd_valid = 1'b1;
    host_cmd_type = cmd.is_predict;
    host_cmd_ctrl = cmd.ctrl;
    host_cmd_mask = cmd.mask[CTRL_COUNT-1:0];
    host_cmd_poll_tag = cmd.poll_tag;
    host_cmd_reply_tag = cmd.reply_tag;
    host_cmd_final_tag = cmd.final_tag;
    host_cmd_rx1 = cmd.rx1;
    host_cmd_tx2 = cmd.tx2;
    host_cmd_rx3 = cmd.rx3;
    host_cmd_tp = cmd.tp;
    do @(posedge clk); while (!rng_cmd_ready);
    cmd.accept_cycle = cycle;
    last_accept = cycle;
    cmd.hit = tx_valid[cmd.poll_tag] && rx_valid[cmd.reply_tag] && tx_valid[cmd.final_tag];
    cmd.tx1 = tx_table[cmd.poll_tag];
    cmd.rx2 = rx_table[cmd.reply_tag];
    cmd.d2 = rx_drift[cmd.reply_tag];
    cmd.tx3 = tx_table[cmd.final_tag];
    if (!cmd.is_predict) cmd.mask = cmd.mask & ((1 << CTRL_COUNT) - 1);
    pending.push_back(cmd);
    if ($test$plusargs("verbose"))
      $display(
          "%0d: accepted %s tag %h", cycle, cmd.is_predict ? "predict" : "range", cmd.reply_tag
      );
    @(negedge clk);
    host_cmd_valid = 1'b0;
  endtask

  // one exchange: anchor times from rx2, remote times from rx1
  task automatic exchange(input int ctrl, input longint ra, input longint da, input longint rb,
                          input longint db, input int d2, input bit [39:0] rx2, input bit [39:0] tp,
                          input int stale = 0, input bit check_latency = 1'b1);
    command_t cmd;
    bit [39:0] rx1;
    cmd = '{default: 0};
    cmd.ctrl = ctrl[2:0];
    cmd.mask = $urandom();
    cmd.poll_tag = next_tx_tag;
    cmd.final_tag = next_tx_tag + 8'd1;
    cmd.reply_tag = next_rx_tag;
    next_tx_tag += 8'd2;
    next_rx_tag += 8'd1;
    rx1 = {$urandom(), $urandom()};
    tx_table[cmd.poll_tag] = rx2 - 40'(ra);
    tx_table[cmd.final_tag] = rx2 + 40'(da);
    rx_table[cmd.reply_tag] = rx2;
    rx_drift[cmd.reply_tag] = d2[15:0];
    tx_valid[cmd.poll_tag] = stale != 1;
    rx_valid[cmd.reply_tag] = stale != 2;
    tx_valid[cmd.final_tag] = stale != 3;
    cmd.rx1 = rx1;
    cmd.tx2 = rx1 + 40'(db);
    cmd.rx3 = rx1 + 40'(db) + 40'(rb);
    cmd.tp = tp;
    cmd.check_latency = check_latency;
    send(cmd);
  endtask

  // a realistic exchange with a small time of flight
  task automatic normal_exchange(input int ctrl, input bit [39:0] rx2,
                                 input bit check_latency = 1'b1);
    longint flight;
    longint reply_remote;
    longint reply_local;
    flight = $urandom_range(20000);
    reply_remote = $urandom_range(1 << 22, 1 << 16);
    reply_local = $urandom_range(1 << 22, 1 << 16);
    exchange(ctrl, reply_remote + 2 * flight + $urandom_range(200) - 100, reply_local,
             reply_local + 2 * flight + $urandom_range(200) - 100, reply_remote, $urandom_range(400
             ) - 200, rx2, sys_time + $urandom_range(1 << 20), 0, check_latency);
  endtask

  task automatic predict(input bit [7:0] mask, input bit [39:0] tp, input bit check_latency = 1'b1);
    command_t cmd;
    cmd = '{default: 0};
    cmd.is_predict = 1'b1;
    cmd.mask = mask;
    cmd.tp = tp;
    cmd.check_latency = check_latency;
    send(cmd);
  endtask

  task automatic drain();
    int start;
    start = cycle;
    repeat (4) @(posedge clk);
    while ((trk_busy || rng_out_valid || !rng_cmd_ready || pending.size() != 0 || expected.size() != 0) &&
           cycle - start < 5000) begin
      @(posedge clk);
      while (expected.size() == 0 && pending.size() != 0 && pending[0].is_predict &&
             pending[0].mask[CTRL_COUNT-1:0] == 0)
      model_next();
    end
    repeat (2) @(posedge clk);
    if (pending.size() != 0 || expected.size() != 0) begin
      $error("drain timed out with %0d commands and %0d results outstanding", pending.size(),
             expected.size());
      errors++;
      pending.delete();
      expected.delete();
      expected_cycle.delete();
      expected_latency.delete();
    end
  endtask

  task automatic clear(input int ctrl);
    @(negedge clk);
    host_trk_clear = '0;
    host_trk_clear[ctrl] = 1'b1;
    if ($test$plusargs("verbose")) $display("%0d: clear %0d", cycle, ctrl);
    model.clear(ctrl);
    @(negedge clk);
    host_trk_clear = '0;
  endtask

  function automatic bit [39:0] past(input int amount);
    return sys_time - 40'(amount);
  endfunction

  function automatic int pick_ctrl();
    return $urandom_range(CTRL_COUNT - 1);
  endfunction

  // directed cases
  task automatic test_errors();
    bit [39:0] now;
    now = past(1000);
    exchange(0, 1000, 2000, 2000, 1000, 0, now, now, 1);
    exchange(1, 1000, 2000, 2000, 1000, 0, now, now, 2);
    exchange(2, 1000, 2000, 2000, 1000, 0, now, now, 3);
    exchange(0, -5, 2000, 2000, 1000, 0, now, now);
    exchange(0, 1000, -1, 2000, 1000, 0, now, now);
    exchange(0, 1000, 2000, 64'h1_0000_0000, 1000, 0, now, now);
    exchange(0, 1000, 2000, 2000, 64'hFFFF_FFFF, 0, now, now);
    exchange(0, 0, 0, 0, 0, 5, now, now);
    exchange(0, 1, 0, 0, 0, 0, now, now);
    drain();
  endtask

  task automatic test_first_and_dt();
    bit [39:0] base;
    cfg_trk_dt_limit = 32'd4000;
    model.dt_limit = cfg_trk_dt_limit;
    base = past(3000);
    // first measurement, then dt below 65536, zero and negative
    exchange(1, 300000, 200000, 200100, 299900, 3, base, sys_time + 1000);
    exchange(1, 300000, 200000, 200200, 299800, -3, base + 1000, sys_time + 2000);
    exchange(1, 300000, 200000, 200200, 299800, 0, base + 1000, sys_time + 2000);
    exchange(1, 300000, 200000, 200300, 299700, 0, base - 50, sys_time + 2000);
    drain();
    // dt above 65536, then exactly at and just over the limit
    base = past(1000);
    exchange(3, 300000, 200000, 200000, 300000, 0, base, sys_time);
    exchange(3, 300000, 200000, 200500, 299500, 0, base + 100000, sys_time + 100);
    exchange(3, 300000, 200000, 200900, 299100, 0, base + 100000 + 4000 * 128, sys_time + 200);
    exchange(3, 300000, 200000, 200000, 300000, 0, base + 100000 + 8000 * 128 + 1, sys_time + 300);
    drain();
    // future times age out, so let the tracker catch up before going on
    repeat (CTRL_COUNT + 20) @(posedge clk);
    model.age(sys_time);
    cfg_trk_dt_limit = LIMIT_LARGE;
    model.dt_limit   = cfg_trk_dt_limit;
  endtask

  task automatic test_saturation();
    bit [39:0] now;
    bit [15:0] alpha;
    bit [15:0] beta;
    alpha = cfg_trk_alpha;
    beta = cfg_trk_beta;
    cfg_trk_alpha = 16'hFFFF;
    cfg_trk_beta = 16'hFFFF;
    model.alpha = cfg_trk_alpha;
    model.beta = cfg_trk_beta;
    now = past(400000);
    exchange(2, 64'h8000_0000, 65536, 64'h8000_0000, 65536, 0, now, now);
    exchange(2, 65536, 64'h8000_0000, 65536, 64'h8000_0000, 0, now + 65536, now + 65536 * 4);
    exchange(2, 64'h8000_0000, 65536, 64'h8000_0000, 65536, 0, now + 65536 * 2, 40'h80_0000_0000);
    exchange(2, 65536, 64'h8000_0000, 65536, 64'h8000_0000, 0, now + 65536 * 3, now);
    exchange(4, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 64'hFFFF_FFFF, -32768, now, now);
    exchange(4, 64'hFFFF_FFFF, 0, 0, 64'hFFFF_FFFF, 32767, now + 10, now);
    drain();
    predict(8'h14, sys_time + 40'h7F_FFFF_FFFF);
    predict(8'h14, sys_time - 40'h7F_FFFF_FFFF);
    drain();
    cfg_trk_alpha = alpha;
    cfg_trk_beta = beta;
    model.alpha = alpha;
    model.beta = beta;
  endtask

  task automatic test_masks();
    predict(8'h00, sys_time);
    predict(8'hFF, sys_time + 100);
    predict(8'h81, sys_time + 200);
    predict(8'h00, sys_time);
    predict($urandom(), sys_time + 300);
    drain();
  endtask

  // eight commands ten cycles apart, several for one controller
  task automatic test_burst();
    int order[8] = '{0, 1, 0, 2, 3, 0, 4, 5};
    for (int i = 0; i < 8; i++) normal_exchange(order[i] % CTRL_COUNT, past(100));
    drain();
    for (int i = 0; i < 8; i++) normal_exchange(6 % CTRL_COUNT, past(100));
    drain();
    for (int i = 0; i < 8; i++) begin
      if (i % 2) predict(8'hFF, sys_time + 1000);
      else normal_exchange((i / 2) % 2, past(100));
    end
    drain();
  endtask

  task automatic test_clear();
    int c;
    c = 5 % CTRL_COUNT;
    normal_exchange(c, past(100));
    normal_exchange(c, past(50));
    drain();
    clear(c);
    predict(8'(1 << c), sys_time);
    normal_exchange(c, past(100));
    drain();
    // clear while the command is in the ranging unit, then in the tracker
    normal_exchange(c, past(100));
    repeat (30) @(posedge clk);
    clear(c);
    drain();
    normal_exchange(c, past(100));
    drain();
    normal_exchange(c, past(100));
    do @(posedge clk); while (!(rng_out_valid && trk_in_ready));
    repeat (20) @(posedge clk);
    clear(c);
    drain();
    predict(8'(1 << c), sys_time);
    normal_exchange(c, past(100));
    drain();
  endtask

  task automatic test_aging();
    int c;
    c = 4 % CTRL_COUNT;
    cfg_trk_dt_limit = 32'd300;
    model.dt_limit = cfg_trk_dt_limit;
    normal_exchange(c, past(100));
    drain();
    predict(8'(1 << c), sys_time);
    drain();
    // the state must read invalid within CTRL_COUNT + 5 cycles of the
    // first cycle whose age is over the limit
    begin
      int crossed;
      int gone;
      crossed = -1;
      gone = -1;
      while (gone < 0 && cycle < last_accept + 2000) begin
        @(negedge clk);
        if (crossed < 0 && rngtrk_model::s40(sys_time - model.state_t[c]) > 300 * 128)
          crossed = cycle;
        if (!u_trk.trk_state_valid[c]) gone = cycle;
      end
      if ($test$plusargs("verbose"))
        $display("aging: over the limit at %0d, invalid at %0d", crossed, gone);
      if (crossed < 0 || gone < crossed || gone - crossed > CTRL_COUNT + 5) begin
        $error("aging took from cycle %0d to %0d", crossed, gone);
        errors++;
      end
    end
    repeat (2) @(posedge clk);
    model.age(sys_time);
    predict(8'(1 << c), sys_time);
    drain();
    // a measurement time in the future gives a negative age
    normal_exchange(c, sys_time + 40'd5000);
    drain();
    repeat (CTRL_COUNT + 10) @(posedge clk);
    model.age(sys_time);
    predict(8'(1 << c), sys_time);
    drain();
    cfg_trk_dt_limit = LIMIT_LARGE;
    model.dt_limit   = cfg_trk_dt_limit;
  endtask

  // reset in mid-traffic, then a command in the first cycle after it
  task automatic test_reset();
    for (int i = 0; i < 6; i++) begin
      if (i % 3 == 2) predict(8'hFF, sys_time);
      else normal_exchange(pick_ctrl(), past(100));
    end
    repeat ($urandom_range(120, 20)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    expected.delete();
    expected_cycle.delete();
    expected_latency.delete();
    foreach (model.state_valid[c]) model.state_valid[c] = 0;
    repeat (3) @(negedge clk);
    if (rng_cmd_ready || trk_in_ready) begin
      $error("ready high in reset");
      errors++;
    end
    rst_n = 1'b1;
    last_accept = -100;
    send_now = 1'b1;
    normal_exchange(0, past(100));
    normal_exchange(0, past(50));
    predict(8'h01, sys_time);
    drain();
  endtask

  // random commands, also back to back to exercise ready and the spacing
  task automatic test_random(input int count, input int gap);
    int choice;
    spacing = gap;
    for (int i = 0; i < count; i++) begin
      choice = $urandom_range(99);
      if (choice < 60) normal_exchange(pick_ctrl(), past($urandom_range(300)));
      else if (choice < 85) predict($urandom(), sys_time + $urandom_range(1 << 24));
      else if (choice < 90)
        exchange(pick_ctrl(), {$urandom(), $urandom()}, {$urandom(), $urandom()}, $urandom(),
                 $urandom(), $urandom(), past(100), sys_time, 0);
      else if (choice < 95)
        exchange(pick_ctrl(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), past(100),
                 sys_time + {$urandom(), $urandom()}, 0);
      else
        exchange(pick_ctrl(), 1000, 1000, 1000, 1000, 0, past(100), sys_time, $urandom_range(3, 1));
      if ($urandom_range(49) == 0) repeat ($urandom_range(700)) @(posedge clk);
    end
    drain();
    spacing = 10;
  endtask

  initial begin
    int seed;
    model = new(CTRL_COUNT, FFT_N);
    cfg_trk_alpha = 16'($urandom_range(60000, 2000));
    cfg_trk_beta = 16'($urandom_range(20000, 100));
    model.alpha = cfg_trk_alpha;
    model.beta = cfg_trk_beta;
    model.dt_limit = cfg_trk_dt_limit;
    // start close to the wrap of system time
    sys_time = 40'hFF_FFFF_FFFF - 40'($urandom_range(400000));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    test_errors();
    test_first_and_dt();
    test_masks();
    test_burst();
    test_saturation();
    test_clear();
    test_aging();
    test_reset();
    test_random(RANDOM_COMMANDS, 10);
    test_random(RANDOM_COMMANDS / 4, 1);
    test_burst();
    test_reset();
    test_random(RANDOM_COMMANDS / 4, 10);

    if (errors == 0 && checked > 0) begin
      $display("rngtrk: %0d results checked, %0d range latencies, worst %0d cycles", checked,
               range_results, max_latency);
      $display("PASS");
      $finish;
    end else begin
      $display("rngtrk: %0d errors, %0d results checked", errors, checked);
      $display("FAIL");
      $fatal(1, "rngtrk unit test failed");
    end
  end

  initial begin
    #2000000;
    $fatal(1, "rngtrk unit test timed out");
  end
endmodule
