// Register, FIFO and interrupt model of the angle-of-arrival host, from the register map

// register offsets, typed from the register map
localparam logic [11:0] A_ID = 12'h000;
localparam logic [11:0] A_CONFIG_INFO = 12'h004;
localparam logic [11:0] A_CTRL = 12'h008;
localparam logic [11:0] A_SOFT_RESET = 12'h00C;
localparam logic [11:0] A_STATUS = 12'h010;
localparam logic [11:0] A_IRQ_STATUS = 12'h014;
localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
localparam logic [11:0] A_FE_CFG = 12'h020;
localparam logic [11:0] A_ACQ_CFG0 = 12'h024;
localparam logic [11:0] A_ACQ_CFG1 = 12'h028;
localparam logic [11:0] A_ANGLE_CFG = 12'h02C;
localparam logic [11:0] A_SPAN = 12'h030;
localparam logic [11:0] A_OFFSET = 12'h034;
localparam logic [11:0] A_TAG = 12'h038;
localparam logic [11:0] A_CAL_CFG = 12'h040;
localparam logic [11:0] A_CAL_CTRL = 12'h044;
localparam logic [11:0] A_CAL_STATUS = 12'h048;
localparam logic [11:0] A_TIME_LOAD_LO = 12'h050;
localparam logic [11:0] A_TIME_LOAD_HI = 12'h054;
localparam logic [11:0] A_TIME_LOAD = 12'h058;
localparam logic [11:0] A_TIME_SNAP_LO = 12'h05C;
localparam logic [11:0] A_TIME_SNAP_HI = 12'h060;
localparam logic [11:0] A_FIFO_STATUS = 12'h0C0;
localparam logic [11:0] A_FIFO_DATA0 = 12'h0D0;
localparam logic [11:0] A_FIFO_DATA9 = 12'h0F4;
localparam logic [11:0] A_TABLE = 12'h100;
localparam logic [11:0] A_CODE = 12'h400;

// RW registers other than the table and the code, their fields and reset values
localparam int RW_COUNT = 12;
localparam logic [11:0] RW_ADDR[RW_COUNT] = '{
    A_CTRL,
    A_IRQ_ENABLE,
    A_FE_CFG,
    A_ACQ_CFG0,
    A_ACQ_CFG1,
    A_ANGLE_CFG,
    A_SPAN,
    A_OFFSET,
    A_TAG,
    A_CAL_CFG,
    A_TIME_LOAD_LO,
    A_TIME_LOAD_HI
};
localparam logic [31:0] RW_MASK[RW_COUNT] = '{
    32'h1,
    32'hF,
    32'hF,
    32'hFFFF_FFFF,
    32'h07FF_00FF,
    32'hFFFF,
    32'hFFFF_FFFF,
    32'hFFFF,
    32'hFF,
    32'hFF_FFFF,
    32'hFFFF_FF80,
    32'hFF
};
localparam logic [31:0] RW_RESET[RW_COUNT] = '{
    32'h0,
    32'h0,
    32'hA,
    32'h2762_8340,
    32'h0001_0080,
    32'h2040,
    32'h7FFF_8000,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0
};

// access of one completed APB cycle
typedef struct {
  bit done;
  bit write;
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0] strobe;
} apb_access_t;

// inputs of the unit in one cycle
typedef struct {
  logic [39:0] sys_time;
  logic [2:0] acq_state;
  logic acq_busy;
  logic push;
  logic [319:0] entry;
  logic [1:0] cal_state;
  logic [8:0] cal_count;
  logic cal_done;
  logic [15:0] cal_offset;
} unit_inputs_t;

class aoa_host_model;
  int fft_n;
  int window;
  int fifo_depth;
  int multipliers;
  int code_words;

  // stored state
  bit live;
  logic [31:0] regs[RW_COUNT];
  logic [3:0] irq_status;
  logic [7:0] snap_hi;
  logic [15:0] table_entry[65];
  logic [31:0] code[];
  logic [319:0] fifo[$];
  int drops;

  // requests due in the next cycle
  bit rx_reset_due;
  bit flush_due;
  bit cal_start_due;
  bit cal_abort_due;
  bit tb_load_due;

  // events of the last cycle, for the coverage of the tests
  bit last_pop;
  bit last_drop;
  bit last_kept_by_pop;
  bit last_flush_with_push;

  function new(int fft_n, int window, int fifo_depth, int multipliers);
    this.fft_n = fft_n;
    this.window = window;
    this.fifo_depth = fifo_depth;
    this.multipliers = multipliers;
    code_words = fft_n / 64;
    code = new[code_words];
    reset();
  endfunction

  function void reset();
    live = 0;
    foreach (regs[k]) regs[k] = RW_RESET[k];
    irq_status = 0;
    snap_hi = 0;
    foreach (table_entry[k]) table_entry[k] = 0;
    foreach (code[k]) code[k] = 0;
    fifo.delete();
    drops = 0;
    rx_reset_due = 0;
    flush_due = 0;
    cal_start_due = 0;
    cal_abort_due = 0;
    tb_load_due = 0;
  endfunction

  function int rw_index(logic [11:0] word);
    foreach (RW_ADDR[k]) if (RW_ADDR[k] == word) return k;
    return -1;
  endfunction

  function logic [31:0] reg_value(logic [11:0] addr);
    return regs[rw_index(addr)];
  endfunction

  function bit is_table(logic [11:0] word);
    return word >= A_TABLE && word <= A_TABLE + 12'd256;
  endfunction

  function bit is_code(logic [11:0] word);
    return word >= A_CODE && word < A_CODE + 12'(4 * code_words);
  endfunction

  function bit is_fifo_data(logic [11:0] word);
    return word >= A_FIFO_DATA0 && word <= A_FIFO_DATA9;
  endfunction

  function bit is_read_only(logic [11:0] word);
    return word inside {A_ID, A_CONFIG_INFO, A_STATUS, A_CAL_STATUS, A_TIME_SNAP_LO,
        A_TIME_SNAP_HI, A_FIFO_STATUS} || is_fifo_data(word);
  endfunction

  function bit is_write_only(logic [11:0] word);
    return word inside {A_SOFT_RESET, A_CAL_CTRL, A_TIME_LOAD};
  endfunction

  function bit is_mapped(logic [11:0] word);
    return rw_index(word) >= 0 || is_read_only(word) || is_write_only(word) ||
        word == A_IRQ_STATUS || is_table(word) || is_code(word);
  endfunction

  function bit guard(bit acq_busy);
    return regs[rw_index(A_CTRL)][0] || acq_busy;
  endfunction

  // pslverr of an access
  function bit refused(logic [11:0] addr, bit write, bit acq_busy);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (!is_mapped(word)) return 1;
    if (write && is_read_only(word)) return 1;
    return write && is_code(word) && guard(acq_busy);
  endfunction

  function logic [31:0] fifo_status();
    logic [31:0] value;
    value = 32'(fifo.size());
    value[8] = fifo.size() == 0;
    value[9] = fifo.size() == fifo_depth;
    value[31:16] = 16'(drops);
    return value;
  endfunction

  // value a read returns in this cycle
  function logic [31:0] read(logic [11:0] addr, unit_inputs_t in);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (rw_index(word) >= 0) return regs[rw_index(word)];
    if (is_table(word)) return {16'd0, table_entry[(word-A_TABLE)/4]};
    if (is_code(word)) return code[(word-A_CODE)/4];
    if (is_fifo_data(word)) begin
      if (fifo.size() == 0) return 0;
      return fifo[0][(word-A_FIFO_DATA0)*8+:32];
    end
    case (word)
      A_ID: return 32'h5346_4101;
      A_CONFIG_INFO: return {4'd0, 4'(multipliers), 8'(fifo_depth), 8'(window), 8'($clog2(fft_n))};
      A_STATUS: return {25'd0, in.cal_state, guard(in.acq_busy), in.acq_busy, in.acq_state};
      A_IRQ_STATUS: return {28'd0, irq_status};
      A_CAL_STATUS: return {15'd0, in.cal_count, 6'd0, in.cal_state};
      A_TIME_SNAP_LO: return in.sys_time[31:0];
      A_TIME_SNAP_HI: return {24'd0, snap_hi};
      A_FIFO_STATUS: return fifo_status();
      default: return 0;
    endcase
  endfunction

  static function logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe,
                                     logic [31:0] fields);
    return ((old & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))) & fields;
  endfunction

  // a write of an RW register other than OFFSET and TAG
  function void write_register(int k, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    value = merge(regs[k], data, strobe, RW_MASK[k]);
    // zeros of M, K and the minimum summed symbols read back as reset values
    if (RW_ADDR[k] == A_ACQ_CFG0) begin
      if (value[11:8] == 0) value[11:8] = 4'd3;
      if (value[15:12] == 0) value[15:12] = 4'd8;
    end
    if (RW_ADDR[k] == A_ACQ_CFG1 && value[26:16] == 0) value[26:16] = 11'd1;
    regs[k] = value;
  endfunction

  // one clock edge: the flush, then the pop, then the push, then the writes
  function void clock(apb_access_t apb, unit_inputs_t in);
    logic [11:0] word;
    logic [319:0] entry;
    logic [3:0] set;
    logic [3:0] clear;
    bit error;
    bit write_done;
    bit flush;
    bit pop;
    logic [7:0] tag;

    word = {apb.addr[11:2], 2'b00};
    error = apb.done && refused(apb.addr, apb.write, in.acq_busy);
    write_done = apb.done && apb.write && !error;
    flush = flush_due;
    pop = apb.done && !apb.write && word == A_FIFO_DATA9;
    tag = regs[rw_index(A_TAG)][7:0];
    set = 0;
    clear = 0;

    rx_reset_due = 0;
    flush_due = 0;
    cal_start_due = 0;
    cal_abort_due = 0;
    tb_load_due = 0;
    last_pop = pop && fifo.size() > 0;
    last_drop = 0;
    last_kept_by_pop = 0;
    last_flush_with_push = flush && in.push;

    // result FIFO
    if (flush) begin
      fifo.delete();
      drops = 0;
    end else if (pop && fifo.size() > 0) begin
      void'(fifo.pop_front());
    end
    if (in.push) begin
      entry = in.entry;
      entry[15:8] = tag;
      if (fifo.size() < fifo_depth) begin
        last_kept_by_pop = pop && fifo.size() == fifo_depth - 1;
        fifo.push_back(entry);
        set[0] = 1;
        if (entry[3:0] != 0) set[1] = 1;
      end else begin
        last_drop = 1;
        if (drops < 65535) drops++;
        set[2] = 1;
      end
    end
    set[3] = in.cal_done;

    // tag counter and offset
    if (write_done && word == A_TAG && apb.strobe[0]) begin
      regs[rw_index(A_TAG)] = {24'd0, apb.data[7:0]};
    end else if (in.push) begin
      regs[rw_index(A_TAG)] = {24'd0, tag + 8'd1};
    end
    if (in.cal_done) begin
      regs[rw_index(A_OFFSET)] = {16'd0, in.cal_offset};
    end else if (write_done && word == A_OFFSET) begin
      write_register(rw_index(A_OFFSET), apb.data, apb.strobe);
    end

    // other writes
    if (write_done) begin
      if (rw_index(word) >= 0 && word != A_TAG && word != A_OFFSET) begin
        write_register(rw_index(word), apb.data, apb.strobe);
      end
      if (is_table(word)) begin
        table_entry[(word-A_TABLE)/4] =
            16'(merge({16'd0, table_entry[(word-A_TABLE)/4]}, apb.data, apb.strobe, 32'hFFFF));
      end
      if (is_code(word)) begin
        code[(word-A_CODE)/4] = merge(code[(word-A_CODE)/4], apb.data, apb.strobe, 32'hFFFF_FFFF);
      end
      case (word)
        A_IRQ_STATUS: clear = apb.data[3:0] & {4{apb.strobe[0]}};
        A_SOFT_RESET: begin
          rx_reset_due = apb.data[0];
          flush_due = apb.data[1];
        end
        A_CAL_CTRL: begin
          cal_start_due = apb.data[0] && !apb.data[1];
          cal_abort_due = apb.data[1];
        end
        A_TIME_LOAD: tb_load_due = 1;
        default: ;
      endcase
    end
    if (apb.done && !apb.write && word == A_TIME_SNAP_LO) snap_hi = in.sys_time[39:32];
    irq_status = (irq_status & ~clear) | set;
    live = 1;
  endfunction
endclass
