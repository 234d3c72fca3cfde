// Pops ten-word entries through FIFO_DATA0..9

class sfu_aoa_reader;
  sfu_apb_driver apb;
  sfu_aoa_scoreboard scoreboard;
  virtual clk_rst_if vclk;

  function new(sfu_apb_driver apb, sfu_aoa_scoreboard scoreboard, virtual clk_rst_if vclk);
    this.apb = apb;
    this.scoreboard = scoreboard;
    this.vclk = vclk;
  endfunction

  task read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) scoreboard.error($sformatf("read of 0x%03h gave PSLVERR", addr));
  endtask

  task level(output int count, output bit [31:0] status);
    read(AOA_FIFO_STATUS, status);
    scoreboard.coverage.sample_fifo_status(status);
    count = status[7:0];
  endtask

  // the head entry; FIFO_DATA9 comes last because its read pops
  task pop(output sfu_aoa_entry entry, output bit got);
    int count;
    bit [31:0] status;
    entry = null;
    got = 0;
    level(count, status);
    if (count == 0) return;
    entry = new();
    for (int w = 0; w < AOA_WORDS; w++) read(AOA_FIFO_DATA0 + 12'(4 * w), entry.words[w]);
    got = 1;

    // the push of this entry is matched to its frame first
    while (scoreboard.irq_pending) @(vclk.cb);
  endtask

  // pop and check until count entries arrived or the cycle limit passes; the entry of a false
  // start is checked but not counted
  task collect(int count, longint max_cycles, output sfu_aoa_entry entries[$]);
    sfu_aoa_entry entry;
    bit got;
    longint start;
    entries.delete();
    start = vclk.cycle;
    while (entries.size() < count) begin
      pop(entry, got);
      if (got) begin
        $display("[%0t] popped %s", $time, entry.sprint());
        scoreboard.check(entry);
        if (!scoreboard.last_stray) entries.push_back(entry);
      end else begin
        if (vclk.cycle - start > max_cycles) begin
          scoreboard.error($sformatf("only %0d of %0d entries within %0d cycles", entries.size(),
                                     count, max_cycles));
          return;
        end
        repeat (32) @(vclk.cb);
      end
    end
  endtask

  task drain(output int count);
    sfu_aoa_entry entry;
    bit got;
    count = 0;
    do begin
      pop(entry, got);
      if (got) begin
        $display("[%0t] popped %s", $time, entry.sprint());
        scoreboard.check(entry);
        count++;
      end
    end while (got);
  endtask
endclass
