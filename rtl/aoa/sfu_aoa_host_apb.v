// APB4 decode, read path and response of the angle-of-arrival host interface.
// Every clock edge registers the transfer together with a one-hot select of
// the addressed word and its error flags, so the access phase works from
// flops of its own setup phase and only psel and penable come live from the
// ports. prdata ORs the read data of the register and FIFO modules, each an
// AND-OR of the select with that module's register images.

module sfu_aoa_host_apb #(
    parameter FFT_N  = 1024,
    parameter WINDOW = 32
) (
    clk,
    rst_n,

    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,

    cfg_rx_enable,
    aoa_acq_busy,
    aoa_host_regs_rdata,
    aoa_host_fifo_rdata,

    aoa_host_select,
    aoa_host_wdata,
    aoa_host_wmask,
    aoa_host_update,
    aoa_host_code_update,
    aoa_host_read_done,
    aoa_host_code_guard,
    aoa_host_fifo_pop
);

  // sfu_derived.vh also sizes the baseband's accumulator, so we take log2 N
  // here and leave that include out
  localparam LOG2N = $clog2(FFT_N);

  // the shared includes hold constants for every unit
  // verilator lint_off UNUSEDPARAM
  `include "sfu_defs.vh"
  `include "sfu_aoa.vh"
  `include "sfu_aoa_regs.vh"
  `include "sfu_aoa_host.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  // registers are word aligned, so the byte offset within a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AOA_APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AOA_APB_DATA_W-1:0] pwdata;
  input wire [AOA_APB_STRB_W-1:0] pstrb;
  output wire [AOA_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // guard sources and read data
  input wire cfg_rx_enable;
  input wire aoa_acq_busy;
  input wire [AOA_APB_DATA_W-1:0] aoa_host_regs_rdata;
  input wire [AOA_APB_DATA_W-1:0] aoa_host_fifo_rdata;

  // access to the register and FIFO modules
  output reg [AOA_SELECTS-1:0] aoa_host_select;
  output reg [AOA_APB_DATA_W-1:0] aoa_host_wdata;
  output wire [AOA_APB_DATA_W-1:0] aoa_host_wmask;
  output wire aoa_host_update;
  output wire aoa_host_code_update;
  output wire aoa_host_read_done;
  output wire aoa_host_code_guard;
  output wire aoa_host_fifo_pop;

  localparam [AOA_WORD_ADDR_W-1:0] FIFO_DATA_WORD = AOA_REG_FIFO_DATA0[AOA_APB_ADDR_W-1:2];
  localparam [AOA_WORD_ADDR_W-1:0] TABLE_WORD = AOA_REG_TABLE_BASE[AOA_APB_ADDR_W-1:2];
  localparam [AOA_APB_ADDR_W-1:0] CODE_PAGE_VALUE = AOA_REG_CODE_BASE >> (AOA_CODE_INDEX_W + 2);
  localparam [AOA_WORD_ADDR_W-AOA_CODE_INDEX_W-1:0] CODE_PAGE =
      CODE_PAGE_VALUE[AOA_WORD_ADDR_W-AOA_CODE_INDEX_W-1:0];

  // setup phase decode
  wire [AOA_WORD_ADDR_W-1:0] aoa_host_setup_word;
  reg [AOA_SEL_FIFO_DATA-1:0] aoa_host_setup_register;
  wire [AOA_ENTRY_WORDS-1:0] aoa_host_setup_fifo_data;
  wire [AOA_TABLE_ENTRIES-1:0] aoa_host_setup_table;
  wire [AOA_CODE_WORDS-1:0] aoa_host_setup_code;
  wire [AOA_SELECTS-1:0] aoa_host_setup_select;
  wire aoa_host_setup_code_page;
  wire aoa_host_setup_mapped;
  wire aoa_host_setup_read_only;

  // access phase
  reg aoa_host_live;
  reg aoa_host_write;
  reg [AOA_APB_STRB_W-1:0] aoa_host_strobe;
  reg aoa_host_refused;
  reg aoa_host_code_write;
  wire aoa_host_access;
  wire aoa_host_done;

  genvar word;

  // live one cycle after reset, so pready stays low until then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_live <= 1'b0;
    end else begin
      aoa_host_live <= 1'b1;
    end
  end

  assign aoa_host_setup_word = paddr[AOA_APB_ADDR_W-1:2];

  // named registers
  always @(*) begin
    aoa_host_setup_register = {AOA_SEL_FIFO_DATA{1'b0}};
    case ({
      aoa_host_setup_word, 2'b00
    })
      AOA_REG_ID: aoa_host_setup_register[AOA_SEL_ID] = 1'b1;
      AOA_REG_CONFIG_INFO: aoa_host_setup_register[AOA_SEL_CONFIG_INFO] = 1'b1;
      AOA_REG_CTRL: aoa_host_setup_register[AOA_SEL_CTRL] = 1'b1;
      AOA_REG_SOFT_RESET: aoa_host_setup_register[AOA_SEL_SOFT_RESET] = 1'b1;
      AOA_REG_STATUS: aoa_host_setup_register[AOA_SEL_STATUS] = 1'b1;
      AOA_REG_IRQ_STATUS: aoa_host_setup_register[AOA_SEL_IRQ_STATUS] = 1'b1;
      AOA_REG_IRQ_ENABLE: aoa_host_setup_register[AOA_SEL_IRQ_ENABLE] = 1'b1;
      AOA_REG_FE_CFG: aoa_host_setup_register[AOA_SEL_FE_CFG] = 1'b1;
      AOA_REG_ACQ_CFG0: aoa_host_setup_register[AOA_SEL_ACQ_CFG0] = 1'b1;
      AOA_REG_ACQ_CFG1: aoa_host_setup_register[AOA_SEL_ACQ_CFG1] = 1'b1;
      AOA_REG_ANGLE_CFG: aoa_host_setup_register[AOA_SEL_ANGLE_CFG] = 1'b1;
      AOA_REG_SPAN: aoa_host_setup_register[AOA_SEL_SPAN] = 1'b1;
      AOA_REG_OFFSET: aoa_host_setup_register[AOA_SEL_OFFSET] = 1'b1;
      AOA_REG_TAG: aoa_host_setup_register[AOA_SEL_TAG] = 1'b1;
      AOA_REG_CAL_CFG: aoa_host_setup_register[AOA_SEL_CAL_CFG] = 1'b1;
      AOA_REG_CAL_CTRL: aoa_host_setup_register[AOA_SEL_CAL_CTRL] = 1'b1;
      AOA_REG_CAL_STATUS: aoa_host_setup_register[AOA_SEL_CAL_STATUS] = 1'b1;
      AOA_REG_TIME_LOAD_LO: aoa_host_setup_register[AOA_SEL_TIME_LOAD_LO] = 1'b1;
      AOA_REG_TIME_LOAD_HI: aoa_host_setup_register[AOA_SEL_TIME_LOAD_HI] = 1'b1;
      AOA_REG_TIME_LOAD: aoa_host_setup_register[AOA_SEL_TIME_LOAD] = 1'b1;
      AOA_REG_TIME_SNAP_LO: aoa_host_setup_register[AOA_SEL_TIME_SNAP_LO] = 1'b1;
      AOA_REG_TIME_SNAP_HI: aoa_host_setup_register[AOA_SEL_TIME_SNAP_HI] = 1'b1;
      AOA_REG_FIFO_STATUS: aoa_host_setup_register[AOA_SEL_FIFO_STATUS] = 1'b1;
      default: ;
    endcase
  end

  // FIFO window, table and code
  generate
    for (word = 0; word < AOA_ENTRY_WORDS; word = word + 1) begin : g_fifo_data
      assign aoa_host_setup_fifo_data[word] = (aoa_host_setup_word == FIFO_DATA_WORD + word);
    end
    for (word = 0; word < AOA_TABLE_ENTRIES; word = word + 1) begin : g_table
      assign aoa_host_setup_table[word] = (aoa_host_setup_word == TABLE_WORD + word);
    end
    for (word = 0; word < AOA_CODE_WORDS; word = word + 1) begin : g_code
      assign aoa_host_setup_code[word] = aoa_host_setup_code_page &
          (aoa_host_setup_word[AOA_CODE_INDEX_W-1:0] == word);
    end
  endgenerate

  assign aoa_host_setup_code_page =
      (aoa_host_setup_word[AOA_WORD_ADDR_W-1:AOA_CODE_INDEX_W] == CODE_PAGE);
  assign aoa_host_setup_select = {
    aoa_host_setup_code, aoa_host_setup_table, aoa_host_setup_fifo_data, aoa_host_setup_register
  };

  // error flags of the presented address
  assign aoa_host_setup_mapped = |aoa_host_setup_select;
  assign aoa_host_setup_read_only = aoa_host_setup_register[AOA_SEL_ID] |
      aoa_host_setup_register[AOA_SEL_CONFIG_INFO] | aoa_host_setup_register[AOA_SEL_STATUS] |
      aoa_host_setup_register[AOA_SEL_CAL_STATUS] | aoa_host_setup_register[AOA_SEL_TIME_SNAP_LO] |
      aoa_host_setup_register[AOA_SEL_TIME_SNAP_HI] | aoa_host_setup_register[AOA_SEL_FIFO_STATUS] |
      (|aoa_host_setup_fifo_data);

  // transfer and decode registers
  // The bus holds paddr, pwrite, pwdata and pstrb from the setup phase to
  // the end of the access phase, so the copy taken at every edge is the
  // transfer's own in each of its access cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_host_select <= {AOA_SELECTS{1'b0}};
      aoa_host_refused <= 1'b0;
      aoa_host_code_write <= 1'b0;
      aoa_host_write <= 1'b0;
      aoa_host_wdata <= {AOA_APB_DATA_W{1'b0}};
      aoa_host_strobe <= {AOA_APB_STRB_W{1'b0}};
    end else begin
      aoa_host_select <= aoa_host_setup_select;
      aoa_host_refused <= ~aoa_host_setup_mapped | (pwrite & aoa_host_setup_read_only);
      aoa_host_code_write <= pwrite & (|aoa_host_setup_code);
      aoa_host_write <= pwrite;
      aoa_host_wdata <= pwdata;
      aoa_host_strobe <= pstrb;
    end
  end

  assign aoa_host_wmask = {
    {8{aoa_host_strobe[3]}},
    {8{aoa_host_strobe[2]}},
    {8{aoa_host_strobe[1]}},
    {8{aoa_host_strobe[0]}}
  };

  // response
  // The guard flags are registered at their sources and meet the registered
  // code write flag in the last gates before pslverr and the code enables.
  assign aoa_host_code_guard = cfg_rx_enable | aoa_acq_busy;
  assign aoa_host_access = psel & penable;
  assign aoa_host_done = aoa_host_access & aoa_host_live;
  assign pready = aoa_host_live;
  assign pslverr = aoa_host_done & (aoa_host_refused | (aoa_host_code_write & aoa_host_code_guard));

  // write and read strobes
  assign aoa_host_update = aoa_host_done & aoa_host_write & ~aoa_host_refused;
  assign aoa_host_code_update = aoa_host_update & ~aoa_host_code_guard;
  assign aoa_host_read_done = aoa_host_done & ~aoa_host_write;
  assign aoa_host_fifo_pop = aoa_host_read_done & aoa_host_select[AOA_SEL_FIFO_POP];

  // read data
  assign prdata = aoa_host_regs_rdata | aoa_host_fifo_rdata;

endmodule
