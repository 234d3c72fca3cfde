// Pops result entries through FIFO_DATA0..3

class sfu_fifo_reader;
  sfu_apb_driver apb;
  sfu_scoreboard scoreboard;
  sfu_tlm tlm;
  virtual clk_rst_if vclk;

  function new(sfu_apb_driver apb, sfu_scoreboard scoreboard, sfu_tlm tlm, virtual clk_rst_if vclk);
    this.apb = apb;
    this.scoreboard = scoreboard;
    this.tlm = tlm;
    this.vclk = vclk;
  endfunction

  // one entry, or none when the FIFO is empty
  task pop(output sfu_result result, output bit got);
    bit [127:0] entry;
    bit [31:0] word;
    bit err;
    result = null;
    got = 0;
    apb.read(REG_FIFO_DATA0, word, err);
    if (err) scoreboard.error("FIFO_DATA0 read gave PSLVERR");
    if (word[3:0] == 4'd0) return;
    entry[31:0] = word;
    apb.read(REG_FIFO_DATA1, word, err);
    entry[63:32] = word;
    apb.read(REG_FIFO_DATA2, word, err);
    entry[95:64] = word;
    apb.read(REG_FIFO_DATA3, word, err);
    entry[127:96] = word;
    result = new();
    result.unpack(entry);
    got = 1;
    tlm.popped();
  endtask

  // pop and check until count results arrived or the cycle limit passes
  task collect(int count, longint max_cycles, output sfu_result results[$]);
    sfu_result result;
    bit got;
    longint start;
    results.delete();
    start = vclk.cb.cycle;
    while (results.size() < count) begin
      pop(result, got);
      if (got) begin
        $display("[%0t] popped %s", $time, result.sprint());
        scoreboard.check(result);
        tlm.record_rx(result);
        results.push_back(result);
      end else begin
        if (vclk.cb.cycle - start > max_cycles) begin
          scoreboard.error(
              $sformatf(
              "only %0d of %0d results within %0d cycles", results.size(), count, max_cycles));
          return;
        end
        repeat (8) @(vclk.cb);
      end
    end
  endtask

  // pop whatever is left
  task drain(output int count);
    sfu_result result;
    bit got;
    count = 0;
    do begin
      pop(result, got);
      if (got) begin
        $display("[%0t] popped %s", $time, result.sprint());
        scoreboard.check(result);
        tlm.record_rx(result);
        count++;
      end
    end while (got);
  endtask
endclass
