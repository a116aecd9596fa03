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
    output way_mask_t                                      o_way_lock,

    // Maintenance command
    output logic                                o_mnt_start,
    output logic       [      MNT_OP_WIDTH-1:0] o_mnt_op,
    output logic       [                   1:0] o_mnt_range,
    output part_t                               o_mnt_part,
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
    input  logic                                i_mnt_short,

    // Error events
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

    // Stashing
    output logic [NUM_CORES-1:0] o_stash_ctrl,
    input  logic [NUM_BANKS-1:0] i_stash_sent,
    input  logic [NUM_BANKS-1:0] i_stash_dropped,

    // Lines displaced from a locked way
    input logic [NUM_BANKS-1:0] i_lock_replaced,

    // Prefetcher control and the banks' prefetch events
    output pf_ctrl_t  [NUM_PARTS-1:0]                        o_pf_ctrl,
    output logic      [NUM_PARTS-1:0]                        o_pf_ctrl_write,
    input  logic      [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] i_pf_cur_distance,
    input  logic      [NUM_BANKS-1:0]                        i_pf_event_valid,
    input  pf_event_t [NUM_BANKS-1:0]                        i_pf_event,

    output logic o_irq
);

  localparam int DATA_WIDTH = APB_DATA_WIDTH;
  localparam int WORD_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int STATUS_BITS = 9;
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
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STASH_CTRL = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAY_LOCK = 12'h030;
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
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STASH_SENT = 12'h340;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STASH_DROPPED = 12'h344;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_LOCK_REPLACED = 12'h348;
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
  localparam logic [BLOCK_WIDTH-1:0] BLK_PF_CTRL = 7'(12'h180 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_OCCUPANCY = 7'(12'h300 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_MISS_COUNT = 7'(12'h320 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_PF_FILLS = 7'(12'h360 >> BLOCK_LSB);
  localparam logic [BLOCK_WIDTH-1:0] BLK_PF_USEFUL = 7'(12'h380 >> BLOCK_LSB);

  // Register values and fields
  localparam logic [DATA_WIDTH-1:0] ID_VALUE = 32'h4757_0005;
  localparam logic [DATA_WIDTH-1:0] CONFIG_VALUE = {8'(NUM_BANKS), 8'(WAYS), 16'(SETS)};
  localparam logic [QUOTA_WIDTH-1:0] QUOTA_MAX = QUOTA_WIDTH'(TRK_POOL_SIZE);
  localparam logic [QUOTA_WIDTH-1:0] QUOTA_RESET = QUOTA_WIDTH'(TRK_POOL_SIZE);
  localparam logic [BW_WIDTH-1:0] BURST_RESET = BW_WIDTH'(64);
  localparam int RATE_UNLIMITED_BIT = 31;
  localparam int MNT_START_BIT = 31;
  localparam int MNT_PART_LSB = 8;
  localparam logic [MNT_OP_WIDTH-1:0] MNT_OP_NONE = MNT_OP_WIDTH'(0);
  localparam logic [MNT_OP_WIDTH-1:0] MNT_OP_LOAD = MNT_OP_WIDTH'(4);
  localparam logic [1:0] MNT_RANGE_ADDRESS = 2'd0;
  localparam logic [1:0] MNT_RANGE_SET_WAY = 2'd1;
  localparam logic [1:0] MNT_RANGE_INVALID = 2'd3;
  localparam int PF_EN_BIT = 0;
  localparam int PF_ADAPT_BIT = 1;
  localparam int PF_DEGREE_LSB = 4;
  localparam int PF_DISTANCE_LSB = 8;
  localparam int PF_CUR_DISTANCE_LSB = 16;

  localparam int PROTOCOL_INFO_WIDTH = 14;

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
  logic       [          NUM_CORES-1:0]                  stash_ctrl_r;
  way_mask_t                                             way_lock_r;
  pf_ctrl_t   [          NUM_PARTS-1:0]                  pf_ctrl_r;
  logic       [          NUM_PARTS-1:0]                  pf_ctrl_write_r;

  logic       [       MNT_OP_WIDTH-1:0]                  mnt_op_r;
  logic       [                    1:0]                  mnt_range_r;
  part_t                                                 mnt_part_r;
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
  logic                                                  mnt_short_r;
  logic                                                  mnt_start_r;
  logic       [         DATA_WIDTH-1:0]                  mnt_count_r;

  // Status, counters and logs
  logic       [        STATUS_BITS-1:0]                  irq_status;
  logic       [        STATUS_BITS-1:0]                  irq_enable;
  logic       [        STATUS_BITS-1:0]                  err_overflow;
  logic       [          NUM_PARTS-1:0][ DATA_WIDTH-1:0] occupancy;
  logic       [          NUM_PARTS-1:0][ DATA_WIDTH-1:0] miss_count;
  logic       [          NUM_PARTS-1:0]                  miss_clear;
  logic       [         DATA_WIDTH-1:0]                  tag_corr_count;
  logic       [         DATA_WIDTH-1:0]                  data_corr_count;
  logic       [         DATA_WIDTH-1:0]                  stash_sent_count;
  logic       [         DATA_WIDTH-1:0]                  stash_dropped_count;
  logic       [         DATA_WIDTH-1:0]                  lock_replaced_count;
  logic       [          NUM_PARTS-1:0][ DATA_WIDTH-1:0] pf_fills;
  logic       [          NUM_PARTS-1:0][ DATA_WIDTH-1:0] pf_useful;
  logic       [          NUM_PARTS-1:0]                  pf_fills_clear;
  logic       [          NUM_PARTS-1:0]                  pf_useful_clear;
  line_addr_t                                            data_corr_addr;
  line_addr_t                                            data_uncorr_addr;
  line_addr_t                                            mem_read_addr;
  line_addr_t                                            mem_write_addr;
  line_addr_t                                            timeout_addr;
  logic       [      BANK_ID_WIDTH-1:0]                  fatal_bank;
  set_t                                                  fatal_set;
  way_t                                                  fatal_way;
  logic       [PROTOCOL_INFO_WIDTH-1:0]                  protocol_info;
  logic       [      BANK_ID_WIDTH-1:0]                  timeout_bank;
  trk_id_t                                               timeout_entry;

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
  logic  lock_starves;
  logic  mask_all_locked;
  logic  pf_ctrl_bad;

  // Check a command before START is accepted
  always_comb begin
    logic [MNT_OP_WIDTH-1:0] op;
    logic [             1:0] range;
    op            = i_apb_pwdata[MNT_OP_WIDTH-1:0];
    range         = i_apb_pwdata[5:4];
    mnt_start_bad = op == MNT_OP_NONE || op > MNT_OP_LOAD || range == MNT_RANGE_INVALID;
    if (op == MNT_OP_LOAD && range != MNT_RANGE_ADDRESS) begin
      mnt_start_bad = 1'b1;
    end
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

  // Refuse a lock that leaves a partition without an unlocked way, used or
  // not, and a way mask with no unlocked way
  always_comb begin
    lock_starves = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if ((way_mask_r[p] & ~i_apb_pwdata[WAYS-1:0]) == '0) begin
        lock_starves = 1'b1;
      end
    end
    mask_all_locked = (i_apb_pwdata[WAYS-1:0] & ~way_lock_r) == '0;
  end

  // Refuse prefetching turned on with a degree or distance out of range
  always_comb begin
    logic [2:0] degree;
    logic [PF_DISTANCE_WIDTH-1:0] distance;
    degree      = i_apb_pwdata[PF_DEGREE_LSB+:3];
    distance    = i_apb_pwdata[PF_DISTANCE_LSB+:PF_DISTANCE_WIDTH];
    pf_ctrl_bad = i_apb_pwdata[PF_EN_BIT] && (degree == '0 || 32'(degree) > PF_DEGREE_MAX ||
                                              distance == '0 || 32'(distance) > PF_DISTANCE_MAX);
  end

  // Return the written DISTANCE as the distance in use in the cycle after a
  // PF_CTRLp write. The prefetcher loads it only at the end of that cycle,
  // while a read takes its value in the setup phase.
  logic [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] pf_cur_distance;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_cur_distance[p] = pf_ctrl_write_r[p] ? pf_ctrl_r[p].distance : i_pf_cur_distance[p];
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
        rd_value = DATA_WIDTH'(irq_status);
        writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        rd_value = DATA_WIDTH'(irq_enable);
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
      REG_STASH_CTRL: begin
        rd_value = DATA_WIDTH'(stash_ctrl_r);
        writable = 1'b1;
      end
      REG_WAY_LOCK: begin
        rd_value = DATA_WIDTH'(way_lock_r);
        writable = 1'b1;
        refused  = lock_starves;
      end
      REG_MNT_CTRL: begin
        rd_value = DATA_WIDTH'({mnt_part_r, 2'b0, mnt_range_r, 1'b0, mnt_op_r});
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
      REG_MNT_STATUS: rd_value = DATA_WIDTH'({mnt_short_r, mnt_done_r, mnt_busy_r});
      REG_MNT_COUNT: rd_value = mnt_count_r;
      REG_STASH_SENT: begin
        rd_value = stash_sent_count;
        writable = 1'b1;
      end
      REG_STASH_DROPPED: begin
        rd_value = stash_dropped_count;
        writable = 1'b1;
      end
      REG_LOCK_REPLACED: begin
        rd_value = lock_replaced_count;
        writable = 1'b1;
      end
      REG_TAG_CORR_COUNT: begin
        rd_value = tag_corr_count;
        writable = 1'b1;
      end
      REG_DATA_CORR_COUNT: begin
        rd_value = data_corr_count;
        writable = 1'b1;
      end
      REG_DATA_CORR_LO: rd_value = addr_lo(data_corr_addr[25:0]);
      REG_DATA_CORR_HI: rd_value = addr_hi(data_corr_addr[LINE_ADDR_WIDTH-1:26]);
      REG_DATA_UNCORR_LO: rd_value = addr_lo(data_uncorr_addr[25:0]);
      REG_DATA_UNCORR_HI: rd_value = addr_hi(data_uncorr_addr[LINE_ADDR_WIDTH-1:26]);
      REG_TAG_FATAL_LOC: begin
        rd_value = DATA_WIDTH'({2'b0, fatal_bank, 3'b0, fatal_set, 12'b0, fatal_way});
      end
      REG_MEM_READ_LO: rd_value = addr_lo(mem_read_addr[25:0]);
      REG_MEM_READ_HI: rd_value = addr_hi(mem_read_addr[LINE_ADDR_WIDTH-1:26]);
      REG_MEM_WRITE_LO: rd_value = addr_lo(mem_write_addr[25:0]);
      REG_MEM_WRITE_HI: rd_value = addr_hi(mem_write_addr[LINE_ADDR_WIDTH-1:26]);
      REG_PROTOCOL_INFO: rd_value = DATA_WIDTH'(protocol_info);
      REG_TIMEOUT_INFO: rd_value = DATA_WIDTH'({timeout_bank, 3'b0, timeout_entry});
      REG_TIMEOUT_LO: rd_value = addr_lo(timeout_addr[25:0]);
      REG_TIMEOUT_HI: rd_value = addr_hi(timeout_addr[LINE_ADDR_WIDTH-1:26]);
      REG_ERR_OVERFLOW: rd_value = DATA_WIDTH'(err_overflow);
      default: begin
        unique case (block)
          BLK_WAY_MASK: begin
            rd_value = DATA_WIDTH'(way_mask_r[index]);
            writable = 1'b1;
            refused  = mask_all_locked;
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
          BLK_PF_CTRL: begin
            rd_value[PF_EN_BIT]                              = pf_ctrl_r[index].en;
            rd_value[PF_ADAPT_BIT]                           = pf_ctrl_r[index].adapt;
            rd_value[PF_DEGREE_LSB+:3]                       = pf_ctrl_r[index].degree;
            rd_value[PF_DISTANCE_LSB+:PF_DISTANCE_WIDTH]     = pf_ctrl_r[index].distance;
            rd_value[PF_CUR_DISTANCE_LSB+:PF_DISTANCE_WIDTH] = pf_cur_distance[index];
            writable                                         = 1'b1;
            refused                                          = pf_ctrl_bad;
          end
          BLK_OCCUPANCY: rd_value = occupancy[index];
          BLK_MISS_COUNT: begin
            rd_value = miss_count[index];
            writable = 1'b1;
          end
          BLK_PF_FILLS: begin
            rd_value = pf_fills[index];
            writable = 1'b1;
          end
          BLK_PF_USEFUL: begin
            rd_value = pf_useful[index];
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
      stash_ctrl_r     <= '0;
      way_lock_r       <= '0;
      pf_ctrl_r        <= '0;
      way_mask_r       <= '1;
      slot_quota_r     <= {NUM_PARTS{QUOTA_RESET}};
      bw_unlimited_r   <= '1;
      bw_rate_r        <= '0;
      bw_burst_r       <= {NUM_PARTS{BURST_RESET}};
      mnt_op_r         <= '0;
      mnt_range_r      <= '0;
      mnt_part_r       <= '0;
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
        REG_CORE_PART: begin
          for (int c = 0; c < NUM_CORES; c++) begin
            core_part_r[c] <= i_apb_pwdata[4*c+:PART_WIDTH];
          end
        end
        REG_IO_PART: io_part_r <= i_apb_pwdata[PART_WIDTH-1:0];
        REG_TRK_TIMEOUT: trk_timeout_r <= i_apb_pwdata[TIMEOUT_WIDTH-1:0];
        REG_STASH_CTRL: stash_ctrl_r <= i_apb_pwdata[NUM_CORES-1:0];
        REG_WAY_LOCK: way_lock_r <= i_apb_pwdata[WAYS-1:0];
        REG_MNT_CTRL: begin
          mnt_op_r    <= i_apb_pwdata[MNT_OP_WIDTH-1:0];
          mnt_range_r <= i_apb_pwdata[5:4];
          mnt_part_r  <= i_apb_pwdata[MNT_PART_LSB+:PART_WIDTH];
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
            BLK_PF_CTRL: begin
              pf_ctrl_r[wr_index].en       <= i_apb_pwdata[PF_EN_BIT];
              pf_ctrl_r[wr_index].adapt    <= i_apb_pwdata[PF_ADAPT_BIT];
              pf_ctrl_r[wr_index].degree   <= i_apb_pwdata[PF_DEGREE_LSB+:3];
              pf_ctrl_r[wr_index].distance <= i_apb_pwdata[PF_DISTANCE_LSB+:PF_DISTANCE_WIDTH];
            end
            default:        ;
          endcase
        end
      endcase
    end
  end

  // Pulse the write of PF_CTRLp with its new value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_ctrl_write_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        pf_ctrl_write_r[p] <= wr_commit && wr_block == BLK_PF_CTRL && wr_index == 3'(p);
      end
    end
  end

  assign o_core_part     = core_part_r;
  assign o_io_part       = io_part_r;
  assign o_way_mask      = way_mask_r;
  assign o_slot_quota    = slot_quota_r;
  assign o_bw_unlimited  = bw_unlimited_r;
  assign o_bw_rate       = bw_rate_r;
  assign o_bw_burst      = bw_burst_r;
  assign o_trk_timeout   = trk_timeout_r;
  assign o_stash_ctrl    = stash_ctrl_r;
  assign o_way_lock      = way_lock_r;
  assign o_pf_ctrl       = pf_ctrl_r;
  assign o_pf_ctrl_write = pf_ctrl_write_r;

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
      mnt_short_r <= 1'b0;
      mnt_count_r <= '0;
    end else begin
      mnt_start_r <= wr_start;
      mnt_count_r <= mnt_count_nxt;
      if (wr_start) begin
        mnt_busy_r <= 1'b1;
        mnt_done_r <= 1'b0;
      end else if (i_mnt_done) begin
        mnt_busy_r <= 1'b0;
        mnt_done_r <= 1'b1;
      end

      // Let an accepted START clear LOAD_SHORT ahead of a short report in
      // the same cycle. Such a report could only belong to the previous
      // command, which has already completed because START is refused while
      // BUSY, so the two never meet (a_short_while_busy).
      if (wr_start) begin
        mnt_short_r <= 1'b0;
      end else if (i_mnt_short) begin
        mnt_short_r <= 1'b1;
      end
    end
  end

  assign o_mnt_start      = mnt_start_r;
  assign o_mnt_op         = mnt_op_r;
  assign o_mnt_range      = mnt_range_r;
  assign o_mnt_part       = mnt_part_r;
  assign o_mnt_addr_start = mnt_addr_start_r;
  assign o_mnt_addr_end   = mnt_addr_end_r;
  assign o_mnt_set_first  = mnt_set_first_r;
  assign o_mnt_set_last   = mnt_set_last_r;
  assign o_mnt_way_first  = mnt_way_first_r;
  assign o_mnt_way_last   = mnt_way_last_r;
  assign o_mnt_banks      = mnt_banks_r;
  assign o_mnt_interval   = mnt_interval_r;

  // ---------------------------------------------------------------------
  // Error logs and interrupt

  gw_ctrl_errors #(
      .STATUS_BITS        (STATUS_BITS),
      .PROTOCOL_INFO_WIDTH(PROTOCOL_INFO_WIDTH)
  ) u_errors (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bank_err_valid   (i_bank_err_valid),
      .i_bank_err         (i_bank_err),
      .i_mem_err_valid    (i_mem_err_valid),
      .i_mem_err          (i_mem_err),
      .i_ingress_err_valid(i_ingress_err_valid),
      .i_ingress_err      (i_ingress_err),
      .i_mnt_done         (i_mnt_done),
      .i_wdata            (i_apb_pwdata[STATUS_BITS-1:0]),
      .i_status_write     (wr_commit && wr_addr == REG_IRQ_STATUS),
      .i_enable_write     (wr_commit && wr_addr == REG_IRQ_ENABLE),
      .i_tag_corr_clear   (wr_commit && wr_addr == REG_TAG_CORR_COUNT),
      .i_data_corr_clear  (wr_commit && wr_addr == REG_DATA_CORR_COUNT),
      .o_irq_status       (irq_status),
      .o_irq_enable       (irq_enable),
      .o_err_overflow     (err_overflow),
      .o_tag_corr_count   (tag_corr_count),
      .o_data_corr_count  (data_corr_count),
      .o_data_corr_addr   (data_corr_addr),
      .o_data_uncorr_addr (data_uncorr_addr),
      .o_mem_read_addr    (mem_read_addr),
      .o_mem_write_addr   (mem_write_addr),
      .o_timeout_addr     (timeout_addr),
      .o_fatal_bank       (fatal_bank),
      .o_fatal_set        (fatal_set),
      .o_fatal_way        (fatal_way),
      .o_protocol_info    (protocol_info),
      .o_timeout_bank     (timeout_bank),
      .o_timeout_entry    (timeout_entry),
      .o_irq              (o_irq)
  );

  // ---------------------------------------------------------------------
  // Partition and stash counters

  // Clear a partition's counter on its write
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      miss_clear[p]      = wr_commit && wr_block == BLK_MISS_COUNT && wr_index == 3'(p);
      pf_fills_clear[p]  = wr_commit && wr_block == BLK_PF_FILLS && wr_index == 3'(p);
      pf_useful_clear[p] = wr_commit && wr_block == BLK_PF_USEFUL && wr_index == 3'(p);
    end
  end

  gw_ctrl_counters #(
      .SETS(SETS)
  ) u_counters (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_occ_inc            (i_occ_inc),
      .i_occ_inc_part       (i_occ_inc_part),
      .i_occ_dec            (i_occ_dec),
      .i_occ_dec_part       (i_occ_dec_part),
      .i_miss               (i_miss),
      .i_miss_part          (i_miss_part),
      .i_stash_sent         (i_stash_sent),
      .i_stash_dropped      (i_stash_dropped),
      .i_lock_replaced      (i_lock_replaced),
      .i_pf_event_valid     (i_pf_event_valid),
      .i_pf_event           (i_pf_event),
      .i_miss_clear         (miss_clear),
      .i_stash_sent_clear   (wr_commit && wr_addr == REG_STASH_SENT),
      .i_stash_dropped_clear(wr_commit && wr_addr == REG_STASH_DROPPED),
      .i_lock_replaced_clear(wr_commit && wr_addr == REG_LOCK_REPLACED),
      .i_pf_fills_clear     (pf_fills_clear),
      .i_pf_useful_clear    (pf_useful_clear),
      .o_occupancy          (occupancy),
      .o_miss_count         (miss_count),
      .o_stash_sent         (stash_sent_count),
      .o_stash_dropped      (stash_dropped_count),
      .o_lock_replaced      (lock_replaced_count),
      .o_pf_fills           (pf_fills),
      .o_pf_useful          (pf_useful)
  );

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

  a_mnt_done_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_done |-> mnt_busy_r)
  else $error("maintenance completion with no command running");

  a_mnt_issue_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_issue |-> mnt_busy_r)
  else $error("maintenance line operation with no command running");

  a_short_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mnt_short |-> mnt_busy_r && !wr_start)
  else $error("Load short report with no command running");

  a_start_accepted_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_start |-> !mnt_busy_r)
  else $error("maintenance command started while busy");

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_check
    a_way_mask_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) way_mask_r[p] != '0)
    else $error("way mask of partition %0d is zero", p);

    a_way_unlocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (way_mask_r[p] & ~way_lock_r) != '0)
    else $error("every way of partition %0d is locked", p);

    a_rate_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bw_unlimited_r[p] || bw_rate_r[p] != '0)
    else $error("partition %0d regulated at rate zero", p);

    a_quota_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_quota_r[p] <= QUOTA_MAX)
    else $error("slot quota of partition %0d above the pool", p);

    a_pf_ctrl_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_ctrl_r[p].en |->
        pf_ctrl_r[p].degree != '0 && 32'(pf_ctrl_r[p].degree) <= PF_DEGREE_MAX &&
        pf_ctrl_r[p].distance != '0 && 32'(pf_ctrl_r[p].distance) <= PF_DISTANCE_MAX)
    else $error("prefetching of partition %0d on with a degree or distance out of range", p);
  end

  initial begin
    if (SETS < 4 || SETS > DEFAULT_SETS || (SETS & (SETS - 1)) != 0) begin
      $error("SETS must be a power of two from 4 to %0d", DEFAULT_SETS);
    end
  end
`endif

endmodule
