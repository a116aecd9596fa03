// Control registers

module gw_ctrl_regs
  import gw_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int BW_WIDTH = 16,
    parameter int TIMEOUT_WIDTH = 32,
    parameter int MNT_INTERVAL_WIDTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB slave
    input  logic                      i_apb_psel,
    input  logic                      i_apb_penable,
    input  logic                      i_apb_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input  logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input  logic [               3:0] i_apb_pstrb,
    input  logic [               2:0] i_apb_pprot,
    output logic [APB_DATA_WIDTH-1:0] o_apb_prdata,
    output logic                      o_apb_pready,
    output logic                      o_apb_pslverr,

    // Initialization sweep of each bank
    input logic [NUM_BANKS-1:0] i_init_done,

    // Partition configuration
    output part_t     [    NUM_CORES-1:0]                  o_core_part,
    output part_t                                          o_io_part,
    output way_mask_t [    NUM_PARTS-1:0]                  o_way_mask,
    output logic      [    NUM_PARTS-1:0][QUOTA_WIDTH-1:0] o_slot_quota,
    output logic      [    NUM_PARTS-1:0]                  o_bw_unlimited,
    output logic      [    NUM_PARTS-1:0][   BW_WIDTH-1:0] o_bw_rate,
    output logic      [    NUM_PARTS-1:0][   BW_WIDTH-1:0] o_bw_burst,
    output logic      [TIMEOUT_WIDTH-1:0]                  o_trk_timeout,

    // Maintenance command
    output logic                                o_mnt_start,
    output logic       [                   1:0] o_mnt_op,
    output logic       [                   1:0] o_mnt_range,
    output line_addr_t                          o_mnt_addr_start,
    output line_addr_t                          o_mnt_addr_end,
    output logic       [      MAX_SET_BITS-1:0] o_mnt_set_first,
    output logic       [      MAX_SET_BITS-1:0] o_mnt_set_last,
    output logic       [      WAY_ID_WIDTH-1:0] o_mnt_way_first,
    output logic       [      WAY_ID_WIDTH-1:0] o_mnt_way_last,
    output logic       [         NUM_BANKS-1:0] o_mnt_banks,
    output logic       [MNT_INTERVAL_WIDTH-1:0] o_mnt_interval,
    input  logic                                i_mnt_issue,
    input  logic                                i_mnt_done,

    // Error events. The info field is read per kind: TAG_FATAL carries way
    // [3:0], set [12:4] and bank [14:13]; TRK_TIMEOUT carries entry [4:0] and
    // bank [6:5]; PROTOCOL carries ERR_PROTOCOL_INFO bits [13:0] as they are.
    input logic     [NUM_BANKS-1:0] i_bank_err_valid,
    input err_evt_t [NUM_BANKS-1:0] i_bank_err,
    input logic                     i_mem_err_valid,
    input err_evt_t                 i_mem_err,
    input logic                     i_ingress_err_valid,
    input err_evt_t                 i_ingress_err,

    // Partition events of each bank
    input logic  [NUM_BANKS-1:0] i_occ_inc,
    input part_t [NUM_BANKS-1:0] i_occ_inc_part,
    input logic  [NUM_BANKS-1:0] i_occ_dec,
    input part_t [NUM_BANKS-1:0] i_occ_dec_part,
    input logic  [NUM_BANKS-1:0] i_miss,
    input part_t [NUM_BANKS-1:0] i_miss_part,

    output logic o_irq
);

  localparam int DATA_WIDTH = APB_DATA_WIDTH;
  localparam int WORD_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int ERR_SOURCES = NUM_BANKS + 2;
  localparam int ERR_KINDS = 8;
  localparam int STATUS_BITS = 9;
  localparam int MNT_DONE_BIT = 8;
  localparam int ST_TAG_CORR = int'(ERR_TAG_CORR);
  localparam int ST_TAG_FATAL = int'(ERR_TAG_FATAL);
  localparam int ST_DATA_CORR = int'(ERR_DATA_CORR);
  localparam int ST_DATA_UNCORR = int'(ERR_DATA_UNCORR);
  localparam int ST_MEM_READ = int'(ERR_MEM_READ);
  localparam int ST_MEM_WRITE = int'(ERR_MEM_WRITE);
  localparam int ST_PROTOCOL = int'(ERR_PROTOCOL);
  localparam int ST_TRK_TIMEOUT = int'(ERR_TRK_TIMEOUT);
  localparam int OCC_WIDTH = $clog2(NUM_BANKS * SETS * WAYS + 1);
  localparam int EVT_COUNT_WIDTH = $clog2(ERR_SOURCES + 1);
  localparam int BANK_COUNT_WIDTH = $clog2(NUM_BANKS + 1);
  localparam int ADDR_HI_WIDTH = LINE_ADDR_WIDTH - 26;

  // Register offsets
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_INIT_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CORE_PART = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IO_PART = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TRK_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_CTRL = 12'h200;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_START_LO = 12'h204;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_START_HI = 12'h208;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_END_LO = 12'h20C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_END_HI = 12'h210;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_SET_RANGE = 12'h214;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_WAY_RANGE = 12'h218;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_RATE = 12'h21C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_STATUS = 12'h220;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MNT_COUNT = 12'h224;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TAG_CORR_COUNT = 12'h400;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DATA_CORR_COUNT = 12'h404;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DATA_CORR_LO = 12'h408;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DATA_CORR_HI = 12'h40C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DATA_UNCORR_LO = 12'h410;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DATA_UNCORR_HI = 12'h414;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TAG_FATAL_LOC = 12'h418;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MEM_READ_LO = 12'h41C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MEM_READ_HI = 12'h420;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MEM_WRITE_LO = 12'h424;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MEM_WRITE_HI = 12'h428;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PROTOCOL_INFO = 12'h42C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIMEOUT_INFO = 12'h430;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIMEOUT_LO = 12'h434;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIMEOUT_HI = 12'h438;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_OVERFLOW = 12'h43C;

  // Per-partition register blocks, eight words each
  localparam int BLOCK_LSB = 5;
  localparam int BLOCK_WIDTH = APB_ADDR_WIDTH - BLOCK_LSB;
  localparam logic [BLOCK_WIDTH-1:0] BLK_WAY_MASK = 7'(12'h100 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_SLOT_QUOTA = 7'(12'h120 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_BW_RATE = 7'(12'h140 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_BW_BURST = 7'(12'h160 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_OCCUPANCY = 7'(12'h300 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_MISS_COUNT = 7'(12'h320 >> BLOCK_LSB);

  // Register values and fields
  localparam logic [DATA_WIDTH-1:0] ID_VALUE = 32'h4757_0001;
  localparam logic [DATA_WIDTH-1:0] CONFIG_VALUE = {8'(NUM_BANKS), 8'(WAYS), 16'(SETS)};
  localparam logic [STATUS_BITS-1:0] STATUS_LOGGED = 9'b0_1111_1110;
  localparam logic [QUOTA_WIDTH-1:0] QUOTA_MAX = QUOTA_WIDTH'(TRK_POOL_SIZE);
  localparam logic [QUOTA_WIDTH-1:0] QUOTA_RESET = QUOTA_WIDTH'(TRK_POOL_SIZE);
  localparam logic [BW_WIDTH-1:0] BURST_RESET = BW_WIDTH'(64);
  localparam int RATE_UNLIMITED_BIT = 31;
  localparam int MNT_START_BIT = 31;
  localparam logic [1:0] MNT_RANGE_ADDRESS = 2'd0;
  localparam logic [1:0] MNT_RANGE_SET_WAY = 2'd1;
  localparam logic [1:0] MNT_RANGE_INVALID = 2'd3;

  // Fields of the error info
  localparam int INFO_WAY_LSB = 0;
  localparam int INFO_SET_LSB = 4;
  localparam int INFO_BANK_LSB = 13;
  localparam int INFO_ENTRY_LSB = 0;
  localparam int INFO_TRK_BANK_LSB = 5;
  localparam int PROTOCOL_INFO_WIDTH = 14;
  localparam logic [PROTOCOL_INFO_WIDTH-1:0] PROTOCOL_INFO_FIELDS = 14'b11_0111_0011_0111;

  typedef logic [DATA_WIDTH-1:0] word_t;
  typedef logic [MAX_SET_BITS-1:0] set_t;
  typedef logic [WAY_ID_WIDTH-1:0] way_t;

  // ---------------------------------------------------------------------
  // APB phases

  logic                      pready_r;
  logic                      setup;
  logic                      access;
  logic                      wr_commit;
  logic [    WORD_WIDTH-1:0] word;
  logic [   BLOCK_WIDTH-1:0] block;
  logic [               2:0] index;
  logic [APB_ADDR_WIDTH-1:0] reg_addr;

  assign setup    = i_apb_psel && !i_apb_penable;
  assign access   = i_apb_psel && i_apb_penable && pready_r;
  assign word     = i_apb_paddr[APB_ADDR_WIDTH-1:2];
  assign block    = i_apb_paddr[APB_ADDR_WIDTH-1:BLOCK_LSB];
  assign index    = i_apb_paddr[BLOCK_LSB-1:2];
  assign reg_addr = {word, 2'b00};

  // PPROT is ignored by the specification
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] pprot_unused;
  assign pprot_unused = i_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Register state

  part_t      [          NUM_CORES-1:0]                  core_part_r;
  part_t                                                 io_part_r;
  logic       [      TIMEOUT_WIDTH-1:0]                  trk_timeout_r;
  way_mask_t  [          NUM_PARTS-1:0]                  way_mask_r;
  logic       [          NUM_PARTS-1:0][QUOTA_WIDTH-1:0] slot_quota_r;
  logic       [          NUM_PARTS-1:0]                  bw_unlimited_r;
  logic       [          NUM_PARTS-1:0][   BW_WIDTH-1:0] bw_rate_r;
  logic       [          NUM_PARTS-1:0][   BW_WIDTH-1:0] bw_burst_r;
  logic       [        STATUS_BITS-1:0]                  irq_status_r;
  logic       [        STATUS_BITS-1:0]                  irq_enable_r;
  logic       [        STATUS_BITS-1:0]                  err_overflow_r;
  logic                                                  irq_r;

  logic       [                    1:0]                  mnt_op_r;
  logic       [                    1:0]                  mnt_range_r;
  line_addr_t                                            mnt_addr_start_r;
  line_addr_t                                            mnt_addr_end_r;
  set_t                                                  mnt_set_first_r;
  set_t                                                  mnt_set_last_r;
  way_t                                                  mnt_way_first_r;
  way_t                                                  mnt_way_last_r;
  logic       [          NUM_BANKS-1:0]                  mnt_banks_r;
  logic       [ MNT_INTERVAL_WIDTH-1:0]                  mnt_interval_r;
  logic                                                  mnt_busy_r;
  logic                                                  mnt_done_r;
  logic                                                  mnt_start_r;
  logic       [         DATA_WIDTH-1:0]                  mnt_count_r;

  logic       [          NUM_PARTS-1:0][  OCC_WIDTH-1:0] occupancy_r;
  logic       [          NUM_PARTS-1:0][ DATA_WIDTH-1:0] miss_count_r;
  logic       [         DATA_WIDTH-1:0]                  tag_corr_count_r;
  logic       [         DATA_WIDTH-1:0]                  data_corr_count_r;
  line_addr_t                                            data_corr_addr_r;
  line_addr_t                                            data_uncorr_addr_r;
  line_addr_t                                            mem_read_addr_r;
  line_addr_t                                            mem_write_addr_r;
  line_addr_t                                            timeout_addr_r;
  logic       [      BANK_ID_WIDTH-1:0]                  fatal_bank_r;
  set_t                                                  fatal_set_r;
  way_t                                                  fatal_way_r;
  logic       [PROTOCOL_INFO_WIDTH-1:0]                  protocol_info_r;
  logic       [      BANK_ID_WIDTH-1:0]                  timeout_bank_r;
  trk_id_t                                               timeout_entry_r;

  // ---------------------------------------------------------------------
  // Decode in the setup phase

  // Place a line address in its _LO and _HI register views
  function automatic word_t addr_lo(logic [25:0] line_low);
    return {line_low, 6'b0};
  endfunction

  function automatic word_t addr_hi(logic [ADDR_HI_WIDTH-1:0] line_high);
    return DATA_WIDTH'(line_high);
  endfunction

  word_t rd_value;
  logic  mapped;
  logic  writable;
  logic  refused;
  logic  mnt_start_bad;

  // Check a command before START is accepted
  always_comb begin
    logic [1:0] op;
    logic [1:0] range;
    op            = i_apb_pwdata[1:0];
    range         = i_apb_pwdata[5:4];
    mnt_start_bad = op == 2'd0 || range == MNT_RANGE_INVALID;
    if (range == MNT_RANGE_ADDRESS && mnt_addr_end_r < mnt_addr_start_r) begin
      mnt_start_bad = 1'b1;
    end
    if (range == MNT_RANGE_SET_WAY) begin
      if (mnt_set_last_r < mnt_set_first_r || mnt_way_last_r < mnt_way_first_r ||
          32'(mnt_set_last_r) >= SETS || mnt_banks_r == '0) begin
        mnt_start_bad = 1'b1;
      end
    end
  end

  // Read value, map and write rules of the addressed register
  always_comb begin
    rd_value = '0;
    mapped   = 1'b1;
    writable = 1'b0;
    refused  = 1'b0;
    unique case (reg_addr)
      REG_ID: rd_value = ID_VALUE;
      REG_CONFIG: rd_value = CONFIG_VALUE;
      REG_INIT_STATUS: rd_value = DATA_WIDTH'({i_init_done, 3'b0, &i_init_done});
      REG_IRQ_STATUS: begin
        rd_value = DATA_WIDTH'(irq_status_r);
        writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        rd_value = DATA_WIDTH'(irq_enable_r);
        writable = 1'b1;
      end
      REG_CORE_PART: begin
        for (int c = 0; c < NUM_CORES; c++) begin
          rd_value[4*c+:PART_WIDTH] = core_part_r[c];
        end
        writable = 1'b1;
      end
      REG_IO_PART: begin
        rd_value = DATA_WIDTH'(io_part_r);
        writable = 1'b1;
      end
      REG_TRK_TIMEOUT: begin
        rd_value = DATA_WIDTH'(trk_timeout_r);
        writable = 1'b1;
      end
      REG_MNT_CTRL: begin
        rd_value = DATA_WIDTH'({mnt_range_r, 2'b0, mnt_op_r});
        writable = 1'b1;
        refused  = mnt_busy_r || (i_apb_pwdata[MNT_START_BIT] && mnt_start_bad);
      end
      REG_MNT_START_LO: begin
        rd_value = addr_lo(mnt_addr_start_r[25:0]);
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_START_HI: begin
        rd_value = addr_hi(mnt_addr_start_r[LINE_ADDR_WIDTH-1:26]);
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_END_LO: begin
        rd_value = addr_lo(mnt_addr_end_r[25:0]);
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_END_HI: begin
        rd_value = addr_hi(mnt_addr_end_r[LINE_ADDR_WIDTH-1:26]);
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_SET_RANGE: begin
        rd_value = DATA_WIDTH'({7'b0, mnt_set_last_r, 7'b0, mnt_set_first_r});
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_WAY_RANGE: begin
        rd_value = DATA_WIDTH'({mnt_banks_r, 4'b0, mnt_way_last_r, 4'b0, mnt_way_first_r});
        writable = 1'b1;
        refused  = mnt_busy_r;
      end
      REG_MNT_RATE: begin
        rd_value = DATA_WIDTH'(mnt_interval_r);
        writable = 1'b1;
      end
      REG_MNT_STATUS: rd_value = DATA_WIDTH'({mnt_done_r, mnt_busy_r});
      REG_MNT_COUNT: rd_value = mnt_count_r;
      REG_TAG_CORR_COUNT: begin
        rd_value = tag_corr_count_r;
        writable = 1'b1;
      end
      REG_DATA_CORR_COUNT: begin
        rd_value = data_corr_count_r;
        writable = 1'b1;
      end
      REG_DATA_CORR_LO: rd_value = addr_lo(data_corr_addr_r[25:0]);
      REG_DATA_CORR_HI: rd_value = addr_hi(data_corr_addr_r[LINE_ADDR_WIDTH-1:26]);
      REG_DATA_UNCORR_LO: rd_value = addr_lo(data_uncorr_addr_r[25:0]);
      REG_DATA_UNCORR_HI: rd_value = addr_hi(data_uncorr_addr_r[LINE_ADDR_WIDTH-1:26]);
      REG_TAG_FATAL_LOC: begin
        rd_value = DATA_WIDTH'({2'b0, fatal_bank_r, 3'b0, fatal_set_r, 12'b0, fatal_way_r});
      end
      REG_MEM_READ_LO: rd_value = addr_lo(mem_read_addr_r[25:0]);
      REG_MEM_READ_HI: rd_value = addr_hi(mem_read_addr_r[LINE_ADDR_WIDTH-1:26]);
      REG_MEM_WRITE_LO: rd_value = addr_lo(mem_write_addr_r[25:0]);
      REG_MEM_WRITE_HI: rd_value = addr_hi(mem_write_addr_r[LINE_ADDR_WIDTH-1:26]);
      REG_PROTOCOL_INFO: rd_value = DATA_WIDTH'(protocol_info_r);
      REG_TIMEOUT_INFO: rd_value = DATA_WIDTH'({timeout_bank_r, 3'b0, timeout_entry_r});
      REG_TIMEOUT_LO: rd_value = addr_lo(timeout_addr_r[25:0]);
      REG_TIMEOUT_HI: rd_value = addr_hi(timeout_addr_r[LINE_ADDR_WIDTH-1:26]);
      REG_ERR_OVERFLOW: rd_value = DATA_WIDTH'(err_overflow_r);
      default: begin
        unique case (block)
          BLK_WAY_MASK: begin
            rd_value = DATA_WIDTH'(way_mask_r[index]);
            writable = 1'b1;
            refused  = i_apb_pwdata[WAYS-1:0] == '0;
          end
          BLK_SLOT_QUOTA: begin
            rd_value = DATA_WIDTH'(slot_quota_r[index]);
            writable = 1'b1;
            refused  = i_apb_pwdata[QUOTA_WIDTH-1:0] > QUOTA_MAX;
          end
          BLK_BW_RATE: begin
            rd_value = {bw_unlimited_r[index], (DATA_WIDTH - BW_WIDTH - 1)'(0), bw_rate_r[index]};
            writable = 1'b1;
            refused  = !i_apb_pwdata[RATE_UNLIMITED_BIT] && i_apb_pwdata[BW_WIDTH-1:0] == '0;
          end
          BLK_BW_BURST: begin
            rd_value = DATA_WIDTH'(bw_burst_r[index]);
            writable = 1'b1;
            refused  = i_apb_pwdata[BW_WIDTH-1:0] == '0;
          end
          BLK_OCCUPANCY: rd_value = DATA_WIDTH'(occupancy_r[index]);
          BLK_MISS_COUNT: begin
            rd_value = miss_count_r[index];
            writable = 1'b1;
          end
          default: mapped = 1'b0;
        endcase
      end
    endcase
  end

  // Register the response of the transfer in its setup phase
  logic                   access_err;
  logic                   wr_ok_r;
  logic  [WORD_WIDTH-1:0] wr_word_r;
  logic                   slverr_r;
  word_t                  prdata_r;

  assign access_err = !mapped || i_apb_paddr[1:0] != 2'b00 ||
      (i_apb_pwrite && (i_apb_pstrb != 4'hF || !writable || refused));

  // A transfer whose setup phase fell in reset finds slverr_r still set
  // from reset, so it completes with PSLVERR and changes nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      wr_ok_r   <= 1'b0;
      wr_word_r <= '0;
      slverr_r  <= 1'b1;
      prdata_r  <= '0;
    end else begin
      pready_r <= 1'b1;
      if (setup) begin
        wr_ok_r   <= i_apb_pwrite && !access_err;
        wr_word_r <= word;
        slverr_r  <= access_err;
        prdata_r  <= (i_apb_pwrite || access_err) ? '0 : rd_value;
      end else if (access) begin
        wr_ok_r  <= 1'b0;
        slverr_r <= 1'b1;
      end
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_pslverr = slverr_r;
  assign o_apb_prdata  = prdata_r;
  assign wr_commit     = access && i_apb_pwrite && wr_ok_r;

  // Decode writes from the address taken in the setup phase, to keep the
  // address pins off the paths into the registers
  logic [APB_ADDR_WIDTH-1:0] wr_addr;
  logic [   BLOCK_WIDTH-1:0] wr_block;
  logic [               2:0] wr_index;

  assign wr_addr  = {wr_word_r, 2'b00};
  assign wr_block = wr_word_r[WORD_WIDTH-1:BLOCK_LSB-2];
  assign wr_index = wr_word_r[BLOCK_LSB-3:0];

  // ---------------------------------------------------------------------
  // Configuration registers

  logic wr_mnt_ctrl;
  logic wr_start;

  assign wr_mnt_ctrl = wr_commit && wr_addr == REG_MNT_CTRL;
  assign wr_start    = wr_mnt_ctrl && i_apb_pwdata[MNT_START_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_part_r      <= '0;
      io_part_r        <= '0;
      trk_timeout_r    <= '0;
      way_mask_r       <= '1;
      slot_quota_r     <= {NUM_PARTS{QUOTA_RESET}};
      bw_unlimited_r   <= '1;
      bw_rate_r        <= '0;
      bw_burst_r       <= {NUM_PARTS{BURST_RESET}};
      irq_enable_r     <= '0;
      mnt_op_r         <= '0;
      mnt_range_r      <= '0;
      mnt_addr_start_r <= '0;
      mnt_addr_end_r   <= '0;
      mnt_set_first_r  <= '0;
      mnt_set_last_r   <= '0;
      mnt_way_first_r  <= '0;
      mnt_way_last_r   <= '0;
      mnt_banks_r      <= '0;
      mnt_interval_r   <= MNT_INTERVAL_WIDTH'(1);
    end else if (wr_commit) begin
      unique case (wr_addr)
        REG_IRQ_ENABLE: irq_enable_r <= i_apb_pwdata[STATUS_BITS-1:0];
        REG_CORE_PART: begin
          for (int c = 0; c < NUM_CORES; c++) begin
            core_part_r[c] <= i_apb_pwdata[4*c+:PART_WIDTH];
          end
        end
        REG_IO_PART: io_part_r <= i_apb_pwdata[PART_WIDTH-1:0];
        REG_TRK_TIMEOUT: trk_timeout_r <= i_apb_pwdata[TIMEOUT_WIDTH-1:0];
        REG_MNT_CTRL: begin
          mnt_op_r    <= i_apb_pwdata[1:0];
          mnt_range_r <= i_apb_pwdata[5:4];
        end
        REG_MNT_START_LO: mnt_addr_start_r[25:0] <= i_apb_pwdata[31:6];
        REG_MNT_START_HI: mnt_addr_start_r[LINE_ADDR_WIDTH-1:26] <= i_apb_pwdata[ADDR_HI_WIDTH-1:0];
        REG_MNT_END_LO: mnt_addr_end_r[25:0] <= i_apb_pwdata[31:6];
        REG_MNT_END_HI: mnt_addr_end_r[LINE_ADDR_WIDTH-1:26] <= i_apb_pwdata[ADDR_HI_WIDTH-1:0];
        REG_MNT_SET_RANGE: begin
          mnt_set_first_r <= i_apb_pwdata[MAX_SET_BITS-1:0];
          mnt_set_last_r  <= i_apb_pwdata[16+:MAX_SET_BITS];
        end
        REG_MNT_WAY_RANGE: begin
          mnt_way_first_r <= i_apb_pwdata[WAY_ID_WIDTH-1:0];
          mnt_way_last_r  <= i_apb_pwdata[8+:WAY_ID_WIDTH];
          mnt_banks_r     <= i_apb_pwdata[16+:NUM_BANKS];
        end
        REG_MNT_RATE: mnt_interval_r <= i_apb_pwdata[MNT_INTERVAL_WIDTH-1:0];
        default: begin
          unique case (wr_block)
            BLK_WAY_MASK:   way_mask_r[wr_index] <= i_apb_pwdata[WAYS-1:0];
            BLK_SLOT_QUOTA: slot_quota_r[wr_index] <= i_apb_pwdata[QUOTA_WIDTH-1:0];
            BLK_BW_RATE: begin
              bw_unlimited_r[wr_index] <= i_apb_pwdata[RATE_UNLIMITED_BIT];
              bw_rate_r[wr_index]      <= i_apb_pwdata[BW_WIDTH-1:0];
            end
            BLK_BW_BURST:   bw_burst_r[wr_index] <= i_apb_pwdata[BW_WIDTH-1:0];
            default:        ;
          endcase
        end
      endcase
    end
  end

  assign o_core_part    = core_part_r;
  assign o_io_part      = io_part_r;
  assign o_way_mask     = way_mask_r;
  assign o_slot_quota   = slot_quota_r;
  assign o_bw_unlimited = bw_unlimited_r;
  assign o_bw_rate      = bw_rate_r;
  assign o_bw_burst     = bw_burst_r;
  assign o_trk_timeout  = trk_timeout_r;

  // ---------------------------------------------------------------------
  // Maintenance command and status

  logic [DATA_WIDTH-1:0] mnt_count_inc;
  logic [DATA_WIDTH-1:0] mnt_count_nxt;

  // Count from the register alone, so that the APB write only selects
  always_comb begin
    mnt_count_inc = mnt_count_r + 1'b1;
    mnt_count_nxt = i_mnt_issue ? mnt_count_inc : mnt_count_r;
    if (wr_start) begin
      mnt_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_start_r <= 1'b0;
      mnt_busy_r  <= 1'b0;
      mnt_done_r  <= 1'b0;
      mnt_count_r <= '0;
    end else begin
      mnt_start_r <= wr_start;
      mnt_count_r <= mnt_count_nxt;
      if (wr_start) begin
        mnt_busy_r  <= 1'b1;
        mnt_done_r  <= 1'b0;
      end else if (i_mnt_done) begin
        mnt_busy_r <= 1'b0;
        mnt_done_r <= 1'b1;
      end
    end
  end

  assign o_mnt_start      = mnt_start_r;
  assign o_mnt_op         = mnt_op_r;
  assign o_mnt_range      = mnt_range_r;
  assign o_mnt_addr_start = mnt_addr_start_r;
  assign o_mnt_addr_end   = mnt_addr_end_r;
  assign o_mnt_set_first  = mnt_set_first_r;
  assign o_mnt_set_last   = mnt_set_last_r;
  assign o_mnt_way_first  = mnt_way_first_r;
  assign o_mnt_way_last   = mnt_way_last_r;
  assign o_mnt_banks      = mnt_banks_r;
  assign o_mnt_interval   = mnt_interval_r;

  // ---------------------------------------------------------------------
  // Error events

  logic     [ERR_SOURCES-1:0] evt_valid_r;
  err_evt_t [ERR_SOURCES-1:0] evt_r;

  // Register the reports of every source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= '0;
    end else begin
      evt_valid_r <= {i_ingress_err_valid, i_mem_err_valid, i_bank_err_valid};
    end
    evt_r <= {i_ingress_err, i_mem_err, i_bank_err};
  end

  logic     [ERR_KINDS-1:0][    ERR_SOURCES-1:0] kind_match;
  logic     [ERR_KINDS-1:0]                      kind_hit;
  logic     [ERR_KINDS-1:0]                      kind_multi;
  err_evt_t [ERR_KINDS-1:0]                      kind_evt;
  logic     [ERR_KINDS-1:0][EVT_COUNT_WIDTH-1:0] kind_count;

  // Sort the events by kind and keep the lowest source of each
  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) begin
      kind_evt[k]   = '0;
      kind_count[k] = '0;
      for (int s = 0; s < ERR_SOURCES; s++) begin
        kind_match[k][s] = evt_valid_r[s] && evt_r[s].kind == err_kind_e'(k);
        kind_count[k]    = kind_count[k] + EVT_COUNT_WIDTH'(kind_match[k][s]);
      end
      for (int s = ERR_SOURCES - 1; s >= 0; s--) begin
        if (kind_match[k][s]) begin
          kind_evt[k] = evt_r[s];
        end
      end
      kind_hit[k]   = kind_match[k] != '0;
      kind_multi[k] = (kind_match[k] & (kind_match[k] - 1'b1)) != '0;
    end
  end

  // Update status, overflow and interrupt. A clear written in the same cycle
  // as an event acts first, so the event is logged and its bit stays set.
  logic [STATUS_BITS-1:0] status_clear;
  logic [STATUS_BITS-1:0] status_kept;
  logic [STATUS_BITS-1:0] status_event;
  logic [STATUS_BITS-1:0] status_nxt;
  logic [STATUS_BITS-1:0] overflow_nxt;
  logic [STATUS_BITS-1:0] enable_nxt;
  logic [STATUS_BITS-1:0] capture;

  assign status_clear = (wr_commit && wr_addr == REG_IRQ_STATUS) ?
      i_apb_pwdata[STATUS_BITS-1:0] : '0;
  assign status_kept = irq_status_r & ~status_clear;
  always_comb begin
    status_event = STATUS_BITS'(kind_hit);
    status_event[MNT_DONE_BIT] = i_mnt_done;
  end
  assign status_nxt = status_kept | status_event;
  assign capture = status_event & ~status_kept & STATUS_LOGGED;
  assign overflow_nxt = ((err_overflow_r & ~status_clear) |
                         (status_event & status_kept) |
                         {1'b0, kind_multi}) & STATUS_LOGGED;
  assign enable_nxt = (wr_commit && wr_addr == REG_IRQ_ENABLE) ?
      i_apb_pwdata[STATUS_BITS-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      err_overflow_r <= '0;
      irq_r          <= 1'b0;
    end else begin
      irq_status_r   <= status_nxt;
      err_overflow_r <= overflow_nxt;
      irq_r          <= (status_nxt & enable_nxt) != '0;
    end
  end

  assign o_irq = irq_r;

  // Capture the logs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_corr_addr_r   <= '0;
      data_uncorr_addr_r <= '0;
      mem_read_addr_r    <= '0;
      mem_write_addr_r   <= '0;
      timeout_addr_r     <= '0;
      fatal_bank_r       <= '0;
      fatal_set_r        <= '0;
      fatal_way_r        <= '0;
      protocol_info_r    <= '0;
      timeout_bank_r     <= '0;
      timeout_entry_r    <= '0;
    end else begin
      if (capture[ST_TAG_FATAL]) begin
        fatal_way_r  <= kind_evt[ST_TAG_FATAL].info[INFO_WAY_LSB+:WAY_ID_WIDTH];
        fatal_set_r  <= kind_evt[ST_TAG_FATAL].info[INFO_SET_LSB+:MAX_SET_BITS];
        fatal_bank_r <= kind_evt[ST_TAG_FATAL].info[INFO_BANK_LSB+:BANK_ID_WIDTH];
      end
      if (capture[ST_DATA_CORR]) begin
        data_corr_addr_r <= kind_evt[ST_DATA_CORR].addr;
      end
      if (capture[ST_DATA_UNCORR]) begin
        data_uncorr_addr_r <= kind_evt[ST_DATA_UNCORR].addr;
      end
      if (capture[ST_MEM_READ]) begin
        mem_read_addr_r <= kind_evt[ST_MEM_READ].addr;
      end
      if (capture[ST_MEM_WRITE]) begin
        mem_write_addr_r <= kind_evt[ST_MEM_WRITE].addr;
      end
      if (capture[ST_PROTOCOL]) begin
        protocol_info_r <= kind_evt[ST_PROTOCOL].info[PROTOCOL_INFO_WIDTH-1:0] &
            PROTOCOL_INFO_FIELDS;
      end
      if (capture[ST_TRK_TIMEOUT]) begin
        timeout_entry_r <= kind_evt[ST_TRK_TIMEOUT].info[INFO_ENTRY_LSB+:TRK_ID_WIDTH];
        timeout_bank_r  <= kind_evt[ST_TRK_TIMEOUT].info[INFO_TRK_BANK_LSB+:BANK_ID_WIDTH];
        timeout_addr_r  <= kind_evt[ST_TRK_TIMEOUT].addr;
      end
    end
  end

  // Add to a saturating counter, clearing it first on a write
  function automatic word_t count_saturate(word_t count, logic clear,
                                           logic [EVT_COUNT_WIDTH-1:0] add);
    logic [DATA_WIDTH:0] sum;
    sum = {1'b0, clear ? '0 : count} + (DATA_WIDTH + 1)'(add);
    return sum[DATA_WIDTH] ? '1 : sum[DATA_WIDTH-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_corr_count_r  <= '0;
      data_corr_count_r <= '0;
    end else begin
      tag_corr_count_r <= count_saturate(
          tag_corr_count_r, wr_commit && wr_addr == REG_TAG_CORR_COUNT, kind_count[ST_TAG_CORR]
      );
      data_corr_count_r <= count_saturate(
          data_corr_count_r, wr_commit && wr_addr == REG_DATA_CORR_COUNT, kind_count[ST_DATA_CORR]
      );
    end
  end

  // ---------------------------------------------------------------------
  // Partition counters

  logic  [NUM_BANKS-1:0] occ_inc_r;
  part_t [NUM_BANKS-1:0] occ_inc_part_r;
  logic  [NUM_BANKS-1:0] occ_dec_r;
  part_t [NUM_BANKS-1:0] occ_dec_part_r;
  logic  [NUM_BANKS-1:0] miss_r;
  part_t [NUM_BANKS-1:0] miss_part_r;

  // Register the bank events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_inc_r <= '0;
      occ_dec_r <= '0;
      miss_r    <= '0;
    end else begin
      occ_inc_r <= i_occ_inc;
      occ_dec_r <= i_occ_dec;
      miss_r    <= i_miss;
    end
    occ_inc_part_r <= i_occ_inc_part;
    occ_dec_part_r <= i_occ_dec_part;
    miss_part_r    <= i_miss_part;
  end

  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] occ_up;
  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] occ_down;
  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] miss_add;
  logic [NUM_PARTS-1:0]                       miss_clear;

  // Count the events of each partition
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      occ_up[p]   = '0;
      occ_down[p] = '0;
      miss_add[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        occ_up[p] = occ_up[p] + BANK_COUNT_WIDTH'(occ_inc_r[b] && occ_inc_part_r[b] == part_t'(p));
        occ_down[p] = occ_down[p] +
            BANK_COUNT_WIDTH'(occ_dec_r[b] && occ_dec_part_r[b] == part_t'(p));
        miss_add[p] = miss_add[p] + BANK_COUNT_WIDTH'(miss_r[b] && miss_part_r[b] == part_t'(p));
      end
      miss_clear[p] = wr_commit && wr_block == BLK_MISS_COUNT && wr_index == 3'(p);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r  <= '0;
      miss_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        occupancy_r[p]  <= occupancy_r[p] + OCC_WIDTH'(occ_up[p]) - OCC_WIDTH'(occ_down[p]);
        miss_count_r[p] <= (miss_clear[p] ? '0 : miss_count_r[p]) + DATA_WIDTH'(miss_add[p]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_penable_needs_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel)
  else $error("APB enable without select");

  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_apb_psel && i_apb_penable)
  else $error("APB setup phase not followed by its access phase");

  a_transfer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || ($stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))))
  else $error("APB address, direction or write data changed in the access phase");

  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && o_apb_pslverr |-> o_apb_prdata == '0)
  else $error("refused access returned data");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == ((irq_status_r & irq_enable_r) != '0))
  else $error("o_irq differs from the enabled status");

  a_mnt_done_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_done |-> mnt_busy_r)
  else $error("maintenance completion with no command running");

  a_mnt_issue_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_issue |-> mnt_busy_r)
  else $error("maintenance line operation with no command running");

  a_start_accepted_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_start |-> !mnt_busy_r)
  else $error("maintenance command started while busy");

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_occ_check
    a_occupancy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (OCC_WIDTH + 1)'(occupancy_r[p]) + (OCC_WIDTH + 1)'(occ_up[p]) >=
            (OCC_WIDTH + 1)'(occ_down[p]))
    else $error("occupancy of partition %0d below zero", p);

    a_occupancy_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(occupancy_r[p]) <= NUM_BANKS * SETS * WAYS)
    else $error("occupancy of partition %0d above the cache size", p);

    a_way_mask_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) way_mask_r[p] != '0)
    else $error("way mask of partition %0d is zero", p);

    a_rate_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bw_unlimited_r[p] || bw_rate_r[p] != '0)
    else $error("partition %0d regulated at rate zero", p);

    a_quota_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_quota_r[p] <= QUOTA_MAX)
    else $error("slot quota of partition %0d above the pool", p);
  end

  initial begin
    if (SETS < 4 || SETS > DEFAULT_SETS || (SETS & (SETS - 1)) != 0) begin
      $error("SETS must be a power of two from 4 to %0d", DEFAULT_SETS);
    end
  end
`endif

endmodule
