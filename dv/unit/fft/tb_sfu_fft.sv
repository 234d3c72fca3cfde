// Correlation engine unit testbench

module tb_sfu_fft;

  `include "sfu_defs.vh"

  parameter FFT_N = 1024;
  parameter ACC_WIDTH = 20;
  parameter string CASES = "cases.txt";
  parameter real SQNR_MIN_DB = 45.0;
  parameter int CYCLE_LIMIT = 1600;

  localparam LOG2N = $clog2(FFT_N);
  localparam BANK_AW = LOG2N - 4;
  localparam GROUP_W = LOG2N - 4;
  localparam GROUPS = FFT_N / 16;
  localparam CHIPS = FFT_N / 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  logic [FFT_N/2-1:0] host_code = '0;
  logic host_code_commit = 1'b0;
  logic host_rx_reset = 1'b0;
  logic acq_acc_ready = 1'b0;
  logic [10:0] acq_acc_count = 11'd1;
  wire fft_acc_rd_en;
  wire [16*BANK_AW-1:0] fft_acc_rd_addr;
  logic [32*ACC_WIDTH-1:0] acq_acc_rd_data;
  wire fft_acc_release;
  logic fpd_busy = 1'b0;
  logic host_readout_busy = 1'b0;
  wire fft_busy;
  wire fft_spectrum_busy;
  wire fft_mem_request;
  wire fft_cir_done;
  wire [4:0] fft_cir_scale;
  wire fft_cir_sat;
  logic cir_rd_en = 1'b0;
  logic [GROUP_W-1:0] cir_rd_group = '0;
  wire [16*48-1:0] cir_rd_data;

  sfu_fft #(
      .FFT_N(FFT_N),
      .ACC_WIDTH(ACC_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_code(host_code),
      .host_code_commit(host_code_commit),
      .host_rx_reset(host_rx_reset),
      .acq_acc_ready(acq_acc_ready),
      .acq_acc_count(acq_acc_count),
      .fft_acc_rd_en(fft_acc_rd_en),
      .fft_acc_rd_addr(fft_acc_rd_addr),
      .acq_acc_rd_data(acq_acc_rd_data),
      .fft_acc_release(fft_acc_release),
      .fpd_busy(fpd_busy),
      .host_readout_busy(host_readout_busy),
      .fft_busy(fft_busy),
      .fft_spectrum_busy(fft_spectrum_busy),
      .fft_mem_request(fft_mem_request),
      .fft_cir_done(fft_cir_done),
      .fft_cir_scale(fft_cir_scale),
      .fft_cir_sat(fft_cir_sat),
      .cir_rd_en(cir_rd_en),
      .cir_rd_group(cir_rd_group),
      .cir_rd_data(cir_rd_data)
  );

  // accumulator stand-in, index n in bank xor-of-digits at n >> 4
  logic signed [ACC_WIDTH-1:0] acc_i[FFT_N];
  logic signed [ACC_WIDTH-1:0] acc_q[FFT_N];
  int acc_reads[FFT_N];
  int acc_read_cycles = 0;
  int first_read_cycle = 0;
  int last_read_cycle = 0;

  function automatic int digit_xor(int value);
    int result = 0;
    while (value != 0) begin
      result ^= value & 15;
      value >>= 4;
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (fft_acc_rd_en) begin
      for (int b = 0; b < 16; b++) begin
        automatic int addr = fft_acc_rd_addr[b*BANK_AW+:BANK_AW];
        automatic int n = (addr << 4) | (b ^ digit_xor(addr));
        acq_acc_rd_data[b*2*ACC_WIDTH+:ACC_WIDTH] <= acc_i[n];
        acq_acc_rd_data[b*2*ACC_WIDTH+ACC_WIDTH+:ACC_WIDTH] <= acc_q[n];
        acc_reads[n]++;
      end
      if (acc_read_cycles == 0) first_read_cycle <= cycle_count;
      acc_read_cycles++;
      last_read_cycle <= cycle_count;
    end else begin
      acq_acc_rd_data <= 'x;
    end
  end

  always @(posedge clk) begin
    if (fft_acc_release) acq_acc_ready <= 1'b0;
  end

  // one stimulus case with its reference
  class fft_case;
    int  count;
    int  scale;
    bit  saturates;
    int  chips [];
    int  acc_re[];
    int  acc_im[];
    real ref_re[];
    real ref_im[];

    function new();
      chips  = new[CHIPS];
      acc_re = new[FFT_N];
      acc_im = new[FFT_N];
      ref_re = new[FFT_N];
      ref_im = new[FFT_N];
    endfunction

    function void read(int fd);
      int code;
      int sat;
      code = $fscanf(fd, "%d %d %d", count, scale, sat);
      if (code != 3) $fatal(1, "case header unreadable");
      saturates = (sat != 0);
      foreach (chips[k]) begin
        code = $fscanf(fd, "%d", chips[k]);
        if (code != 1) $fatal(1, "case file ends in the chips");
      end
      foreach (acc_re[n]) begin
        code = $fscanf(fd, "%d %d", acc_re[n], acc_im[n]);
        if (code != 2) $fatal(1, "case file ends in the accumulator words");
      end
      foreach (ref_re[n]) begin
        code = $fscanf(fd, "%f %f", ref_re[n], ref_im[n]);
        if (code != 2) $fatal(1, "case file ends in the reference");
      end
    endfunction
  endclass

  // CIR comparison against the floating-point reference
  class cir_scoreboard;
    real signal_energy;
    real error_energy;
    int  failures;

    function void clear();
      signal_energy = 0.0;
      error_energy  = 0.0;
    endfunction

    function void add(real got_re, real got_im, real want_re, real want_im);
      signal_energy += want_re * want_re + want_im * want_im;
      error_energy += (got_re - want_re) ** 2 + (got_im - want_im) ** 2;
    endfunction

    function real sqnr_db();
      return 10.0 * $log10(signal_energy / (error_energy + 1.0e-30));
    endfunction
  endclass

  fft_case current;
  cir_scoreboard scoreboard = new();
  int total_failures = 0;
  int frame_cycles;

  task automatic commit_code(fft_case c);
    int start;
    for (int k = 0; k < CHIPS; k++) host_code[2*k+:2] = c.chips[k][1:0];
    @(posedge clk);
    host_code_commit <= 1'b1;
    @(posedge clk);
    host_code_commit <= 1'b0;
    start = cycle_count;
    @(posedge clk);
    while (fft_spectrum_busy) @(posedge clk);
    $display("fft spectrum N=%0d cycles %0d (commit to idle)", FFT_N, cycle_count - start);
  endtask

  task automatic load_acc(fft_case c);
    for (int n = 0; n < FFT_N; n++) begin
      acc_i[n] = c.acc_re[n];
      acc_q[n] = c.acc_im[n];
    end
    acq_acc_count = c.count[10:0];
  endtask

  // run one frame, optionally holding the memory for a while first
  task automatic run_frame(int hold_cycles, bit hold_by_readout, output int cycles);
    int start;
    int release_cycle;
    int wrong_reads;
    foreach (acc_reads[n]) acc_reads[n] = 0;
    acc_read_cycles = 0;
    if (hold_cycles > 0) begin
      if (hold_by_readout) host_readout_busy <= 1'b1;
      else fpd_busy <= 1'b1;
    end
    @(posedge clk);
    acq_acc_ready <= 1'b1;
    repeat (hold_cycles) @(posedge clk);
    if (hold_cycles > 0) begin
      if (!fft_mem_request) begin
        $error("no memory request while the memory is held");
        total_failures++;
      end
      fpd_busy <= 1'b0;
      host_readout_busy <= 1'b0;
    end
    while (!fft_busy) @(posedge clk);
    start = cycle_count;
    while (!fft_acc_release) @(posedge clk);
    release_cycle = cycle_count;
    while (!fft_cir_done) @(posedge clk);
    cycles = cycle_count - start;

    // every accumulator word read once in back-to-back cycles, released right after
    wrong_reads = 0;
    foreach (acc_reads[n]) if (acc_reads[n] != 1) wrong_reads++;
    if (wrong_reads != 0 || acc_read_cycles != FFT_N / 16 ||
        last_read_cycle - first_read_cycle + 1 != FFT_N / 16) begin
      $error("%0d accumulator words not read exactly once, %0d read cycles over %0d", wrong_reads,
             acc_read_cycles, last_read_cycle - first_read_cycle + 1);
      total_failures++;
    end
    if (release_cycle != last_read_cycle + 1) begin
      $error("accumulator released %0d cycles after its last read", release_cycle - last_read_cycle);
      total_failures++;
    end
  endtask

  // read the CIR in a random group order, one group per cycle
  task automatic check_cir(fft_case c, string name);
    int order [];
    int scale;
    order = new[GROUPS];
    foreach (order[g]) order[g] = g;
    order.shuffle();
    scale = $signed(fft_cir_scale);
    scoreboard.clear();
    fork
      begin
        foreach (order[g]) begin
          @(posedge clk);
          cir_rd_en <= 1'b1;
          cir_rd_group <= order[g][GROUP_W-1:0];
        end
        @(posedge clk);
        cir_rd_en <= 1'b0;
      end
      begin
        repeat (CIR_RD_LAT + 1) @(posedge clk);
        foreach (order[g]) begin
          @(negedge clk);
          for (int k = 0; k < 16; k++) begin
            automatic int  n = 16 * order[g] + k;
            automatic real got_re = real'($signed(cir_rd_data[k*48+:24])) * (2.0 ** scale);
            automatic real got_im = real'($signed(cir_rd_data[k*48+24+:24])) * (2.0 ** scale);
            scoreboard.add(got_re, got_im, c.ref_re[n], c.ref_im[n]);
          end
        end
      end
    join
    $display("fft %s N=%0d count=%0d scale=%0d sat=%0d SQNR %.1f dB", name, FFT_N, c.count, scale,
             fft_cir_sat, scoreboard.sqnr_db());
    if (scale != c.scale) begin
      $error("scale %0d, the schedule gives %0d", scale, c.scale);
      total_failures++;
    end
    if (fft_cir_sat != c.saturates) begin
      $error("saturation flag %0d, the schedule model predicts %0d", fft_cir_sat, c.saturates);
      total_failures++;
    end
    if (scoreboard.sqnr_db() < SQNR_MIN_DB) begin
      $error("SQNR %.1f dB below %.1f dB", scoreboard.sqnr_db(), SQNR_MIN_DB);
      total_failures++;
    end
  endtask

  initial begin
    int fd;
    int file_n;
    int file_width;
    int cases;
    int code;
    fd = $fopen(CASES, "r");
    if (fd == 0) $fatal(1, "cannot open %s", CASES);

    // comment lines name the generator
    forever begin
      string line;
      code = $fgetc(fd);
      if (code != "#") begin
        code = $ungetc(code, fd);
        break;
      end
      code = $fgets(line, fd);
    end
    code = $fscanf(fd, "%d %d %d", file_n, cases, file_width);
    if (code != 3) $fatal(1, "%s has no header", CASES);
    if (file_n != FFT_N || file_width != ACC_WIDTH)
      $fatal(1, "case file is for N=%0d and ACC_WIDTH=%0d", file_n, file_width);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int c = 0; c < cases; c++) begin
      current = new();
      current.read(fd);
      commit_code(current);
      load_acc(current);

      // abort a frame halfway through once, then run it again
      if (c == 1) begin
        @(posedge clk);
        acq_acc_ready <= 1'b1;
        while (!fft_busy) @(posedge clk);
        repeat (FFT_N / 2) @(posedge clk);
        host_rx_reset <= 1'b1;
        @(posedge clk);
        host_rx_reset <= 1'b0;
        @(posedge clk);
        if (fft_busy) begin
          $error("engine still busy after the receive reset");
          total_failures++;
        end
        acq_acc_ready <= 1'b0;
        @(posedge clk);
      end

      // a receive reset while the frame waits for the memory drops the request
      if (c == 2) begin
        host_readout_busy <= 1'b1;
        @(posedge clk);
        acq_acc_ready <= 1'b1;
        repeat (4) @(posedge clk);
        host_rx_reset <= 1'b1;
        acq_acc_ready <= 1'b0;
        @(posedge clk);
        host_rx_reset <= 1'b0;
        @(posedge clk);
        if (fft_mem_request || fft_busy) begin
          $error("memory request kept after the receive reset");
          total_failures++;
        end
        host_readout_busy <= 1'b0;
        @(posedge clk);
      end

      // reset in the middle of a frame, then commit the code again
      if (c == 3) begin
        @(posedge clk);
        acq_acc_ready <= 1'b1;
        while (!fft_busy) @(posedge clk);
        repeat (FFT_N / 3) @(posedge clk);
        rst_n <= 1'b0;
        acq_acc_ready <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        commit_code(current);
      end

      run_frame((c == 0 || c == 2) ? 40 : 0, c == 0, frame_cycles);
      $display("fft frame N=%0d count=%0d cycles %0d (start to done)", FFT_N, current.count,
               frame_cycles);
      if (FFT_N == 1024 && frame_cycles > CYCLE_LIMIT) begin
        $error("frame took %0d cycles, limit %0d", frame_cycles, CYCLE_LIMIT);
        total_failures++;
      end
      check_cir(current, $sformatf("case%0d", c));

      // the first frame again, on the code spectrum already in the table
      if (c == 0) begin
        run_frame(0, 0, frame_cycles);
        check_cir(current, "case0 again");
      end
    end
    $fclose(fd);
    if (total_failures == 0) $display("fft PASS N=%0d", FFT_N);
    else $error("fft FAIL N=%0d with %0d failures", FFT_N, total_failures);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "timeout");
  end

endmodule
