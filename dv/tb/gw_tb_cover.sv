// Test plan cover points

module gw_tb_cover
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       [NUM_CORES-1:0] i_req_valid,
    input req_msg_t   [NUM_CORES-1:0] i_req,
    input logic       [NUM_CORES-1:0] o_req_credit,
    input logic       [NUM_CORES-1:0] i_wb_valid,
    input wb_msg_t    [NUM_CORES-1:0] i_wb,
    input logic       [NUM_CORES-1:0] o_wb_credit,
    input logic       [NUM_CORES-1:0] i_rspup_valid,
    input rspup_msg_t [NUM_CORES-1:0] i_rspup,
    input logic       [NUM_CORES-1:0] o_fwd_valid,
    input fwd_msg_t   [NUM_CORES-1:0] o_fwd,
    input logic       [NUM_CORES-1:0] i_fwd_credit,
    input logic       [NUM_CORES-1:0] o_rspdn_valid,
    input rspdn_msg_t [NUM_CORES-1:0] o_rspdn,
    input logic       [NUM_CORES-1:0] i_rspdn_credit,

    input logic [NUM_MEM_PORTS-1:0]               o_mem_awvalid,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_awready,
    input logic [NUM_MEM_PORTS-1:0][PA_WIDTH-1:0] o_mem_awaddr,
    input logic [NUM_MEM_PORTS-1:0]               o_mem_wvalid,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_wready,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_bvalid,
    input logic [NUM_MEM_PORTS-1:0]               o_mem_bready,
    input logic [NUM_MEM_PORTS-1:0][         1:0] i_mem_bresp,
    input logic [NUM_MEM_PORTS-1:0]               o_mem_arvalid,
    input logic [NUM_MEM_PORTS-1:0][PA_WIDTH-1:0] o_mem_araddr,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_arready,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_rvalid,
    input logic [NUM_MEM_PORTS-1:0]               o_mem_rready,
    input logic [NUM_MEM_PORTS-1:0][         1:0] i_mem_rresp,
    input logic [NUM_MEM_PORTS-1:0]               i_mem_rlast,

    input logic                     i_io_awvalid,
    input logic                     o_io_awready,
    input logic [  IO_ID_WIDTH-1:0] i_io_awid,
    input logic [     PA_WIDTH-1:0] i_io_awaddr,
    input logic [              7:0] i_io_awlen,
    input logic [              2:0] i_io_awsize,
    input logic [              1:0] i_io_awburst,
    input logic                     i_io_awlock,
    input logic [IO_USER_WIDTH-1:0] i_io_awuser,
    input logic                     i_io_wvalid,
    input logic                     o_io_wready,
    input logic [IO_STRB_WIDTH-1:0] i_io_wstrb,
    input logic                     o_io_bvalid,
    input logic                     i_io_bready,
    input logic [  IO_ID_WIDTH-1:0] o_io_bid,
    input logic [              1:0] o_io_bresp,
    input logic                     i_io_arvalid,
    input logic                     o_io_arready,
    input logic [  IO_ID_WIDTH-1:0] i_io_arid,
    input logic [     PA_WIDTH-1:0] i_io_araddr,
    input logic [              7:0] i_io_arlen,
    input logic [              2:0] i_io_arsize,
    input logic [              1:0] i_io_arburst,
    input logic                     i_io_arlock,
    input logic                     o_io_rvalid,
    input logic                     i_io_rready,
    input logic [  IO_ID_WIDTH-1:0] o_io_rid,
    input logic [              1:0] o_io_rresp,
    input logic                     o_io_rlast,

    input logic                      i_apb_psel,
    input logic                      i_apb_penable,
    input logic                      i_apb_pwrite,
    input logic [APB_ADDR_WIDTH-1:0] i_apb_paddr,
    input logic [APB_DATA_WIDTH-1:0] i_apb_pwdata,
    input logic [APB_DATA_WIDTH-1:0] o_apb_prdata,
    input logic                      o_apb_pready,
    input logic                      o_apb_pslverr,
    input logic                      o_irq
);

  localparam int TXNS = 1 << CORE_TXN_WIDTH;
  localparam int L2_TXNS = 1 << L2_TXN_WIDTH;
  // Cycles after an Evict in which a snoop of its line counts as crossing it
  localparam int EVICT_WINDOW = 32;
  // Cycles after a stash hint in which a ReadShared of its line counts as its read
  localparam int HINT_WINDOW = 64;

  localparam logic [APB_ADDR_WIDTH-1:0] IRQ_STATUS_ADDR = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] CORE_PART_ADDR = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] WAY_LOCK_ADDR = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] WAY_MASK_ADDR = 12'h100;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_CTRL_ADDR = 12'h200;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_START_LO_ADDR = 12'h204;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_START_HI_ADDR = 12'h208;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_END_LO_ADDR = 12'h20C;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_END_HI_ADDR = 12'h210;
  localparam logic [APB_ADDR_WIDTH-1:0] MNT_STATUS_ADDR = 12'h220;
  localparam logic [APB_ADDR_WIDTH-1:0] LOCK_REPLACED_ADDR = 12'h348;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_CTRL_ADDR = 12'h180;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_FILLS_ADDR = 12'h360;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_USEFUL_ADDR = 12'h380;
  localparam int MNT_OP_LOAD = 4;

  // Events, one bit per cover point
  typedef enum int {
    H_REQ_READ_SHARED,
    H_REQ_READ_UNIQUE,
    H_REQ_UPGRADE,
    H_REQ_EVICT,
    H_WB_PUTM,
    H_RSPUP_COMP_ACK,
    H_RSPUP_SNP_RESP_I,
    H_RSPUP_SNP_RESP_S,
    H_RSPUP_SNP_RESP_DATA_I,
    H_RSPUP_SNP_RESP_DATA_S,
    H_FWD_SNP_SHARED,
    H_FWD_SNP_INV,
    H_RSPDN_DATA_S,
    H_RSPDN_DATA_E,
    H_RSPDN_DATA_M,
    H_RSPDN_GRANT_M,
    H_RSPDN_WB_ACK,
    H_ERROR_DATA_S,
    H_ERROR_DATA_E,
    H_ERROR_DATA_M,
    H_REQ_CREDITS_USED_UP,
    H_WB_CREDITS_USED_UP,
    H_FWD_CREDITS_USED_UP,
    H_RSPDN_CREDITS_USED_UP,
    H_MEM_READ,
    H_MEM_READ_DATA,
    H_MEM_WRITE,
    H_MEM_WRITE_DATA,
    H_MEM_WRITE_RESPONSE,
    H_MEM_READ_ERROR,
    H_MEM_WRITE_ERROR,
    H_IO_READ,
    H_IO_READ_DATA,
    H_IO_WRITE,
    H_IO_WRITE_DATA,
    H_IO_WRITE_RESPONSE,
    H_IO_READ_SLVERR,
    H_IO_WRITE_SLVERR,
    H_IO_WRAP,
    H_IO_FIXED,
    H_IO_EXCLUSIVE,
    H_IO_NARROW,
    H_IO_PARTIAL_WRITE,
    H_IO_READS_AT_LIMIT,
    H_IO_WRITES_AT_LIMIT,
    H_APB_READ,
    H_APB_WRITE,
    H_APB_SLVERR,
    H_IRQ,
    H_STATUS_TAG_CORR,
    H_STATUS_TAG_FATAL,
    H_STATUS_DATA_CORR,
    H_STATUS_DATA_UNCORR,
    H_STATUS_MEM_READ,
    H_STATUS_MEM_WRITE,
    H_STATUS_PROTOCOL,
    H_STATUS_TRK_TIMEOUT,
    H_STATUS_MNT_DONE,
    H_MNT_CLEAN_ADDR,
    H_MNT_INVAL_ADDR,
    H_MNT_FLUSH_ADDR,
    H_MNT_CLEAN_WAY,
    H_MNT_INVAL_WAY,
    H_MNT_FLUSH_WAY,
    H_MNT_CLEAN_ALL,
    H_MNT_INVAL_ALL,
    H_MNT_FLUSH_ALL,
    H_MNT_UNDER_TRAFFIC,
    H_PUTM_CROSSES_FWD,
    H_RECALL_MEETS_UPGRADE,
    H_SNP_INV_MEETS_UPGRADE,
    H_DUAL_UPGRADE,
    H_WAY_MASK_SHRINK_IN_FLIGHT,
    H_READ_MEETS_RECALL,
    H_REQUEST_MEETS_WRITEBACK,
    H_EVICT_CROSSES_SNOOP,
    H_IO_PARTIAL_WRITE_L1_MODIFIED,
    H_IO_FULL_WRITE_L1_COPY,
    H_IO_READ_SNOOPS_L1,
    H_RESET_MID_TRAFFIC,
    H_APB_FIRST_CYCLE,
    H_CORE_FIRST_CYCLE,
    H_IO_FIRST_CYCLE,
    H_STASH_WRITE,
    H_FWD_STASH_HINT,
    H_STASH_HINT_READ,
    H_STASH_HINT_REQUEST_OPEN,
    H_LOCK_WAY_LOCK_REFUSED,
    H_LOCK_LOAD_STARTED,
    H_LOCK_LOAD_REFILL,
    H_LOCK_LOAD_IN_LOCKED,
    H_LOCK_LOAD_MOVE,
    H_LOCK_LOAD_DISPLACE,
    H_LOCK_LOAD_SHORT,
    H_PF_CTRL_TAKEN,
    H_PF_CTRL_REFUSED,
    H_PF_FILLS_READ,
    H_PF_USEFUL_READ,
    H_AT_ADD_4,
    H_AT_ADD_8,
    H_AT_CLR_4,
    H_AT_CLR_8,
    H_AT_EOR_4,
    H_AT_EOR_8,
    H_AT_SET_4,
    H_AT_SET_8,
    H_AT_SMAX_4,
    H_AT_SMAX_8,
    H_AT_SMIN_4,
    H_AT_SMIN_8,
    H_AT_UMAX_4,
    H_AT_UMAX_8,
    H_AT_UMIN_4,
    H_AT_UMIN_8,
    H_AT_SWAP_4,
    H_AT_SWAP_8,
    H_AT_CAS_4,
    H_AT_CAS_8,
    H_ATOMIC_DATA,
    H_ATOMIC_DATA_ERROR,
    H_ATOMIC_MALFORMED,
    H_ATOMIC_FROM_HOLDER,
    H_COUNT
  } hit_e;

  // Open transfers as seen at the ports
  typedef struct {
    logic [IO_ID_WIDTH-1:0] id;
    logic [PA_WIDTH-1:0]    addr;
    int                     len;
    int                     size;
    logic [1:0]             burst;
    line_addr_t             first;
    line_addr_t             last;
    int                     beat;
    bit                     partial;
  } io_burst_t;

  logic       [H_COUNT-1:0] hit_r;
  logic       [H_COUNT-1:0] hit;

  bit                       req_open         [NUM_CORES][TXNS];
  req_op_e                  req_open_op      [NUM_CORES][TXNS];
  line_addr_t               req_open_addr    [NUM_CORES][TXNS];
  int                       open_reqs;
  bit                       putm_open        [NUM_CORES][TXNS];
  bit                       at_open          [NUM_CORES][TXNS];
  line_addr_t               at_open_addr     [NUM_CORES][TXNS];
  line_addr_t               putm_open_addr   [NUM_CORES][TXNS];
  bit                       fwd_open         [NUM_CORES][L2_TXNS];
  fwd_op_e                  fwd_open_op      [NUM_CORES][L2_TXNS];
  line_addr_t               fwd_open_addr    [NUM_CORES][L2_TXNS];
  line_addr_t               evict_addr       [NUM_CORES];
  line_addr_t               hint_addr        [NUM_CORES];
  int                       hint_age         [NUM_CORES];
  int                       evict_age        [NUM_CORES];
  int                       req_credits      [NUM_CORES];
  int                       wb_credits       [NUM_CORES];
  int                       fwd_credits      [NUM_CORES];
  int                       rspdn_credits    [NUM_CORES];
  logic       [NUM_CORES-1:0] wb_second;
  logic       [NUM_CORES-1:0] rspup_second;
  logic       [NUM_CORES-1:0] rspdn_second;
  logic       [NUM_CORES-1:0] credit_seen;
  logic                       io_ready_seen;
  logic       [NUM_CORES-1:0] first_credit_last;
  int                       mem_reads;
  logic       [15:0]        way_mask         [NUM_PARTS];
  logic       [31:0]        core_part;
  io_burst_t                io_reads         [$];
  io_burst_t                io_writes        [$];
  bit                       in_reset;
  logic       [31:0]        mnt_start_lo;
  logic       [31:0]        mnt_start_hi;
  logic       [31:0]        mnt_end_lo;
  logic       [31:0]        mnt_end_hi;
  bit                       load_running;
  line_addr_t               load_first;
  line_addr_t               load_last;
  int unsigned              lock_events_seen [gw_tb_pkg::LOCK_COVER_KINDS];

  // A word of the eight registers of one prefetch register group
  function automatic bit in_pf_range(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_ADDR_WIDTH-1:0] base);
    return addr >= base && addr < base + APB_ADDR_WIDTH'(4 * NUM_PARTS) && addr[1:0] == 2'b00;
  endfunction

  // Line spans of a burst
  function automatic io_burst_t io_burst(logic [IO_ID_WIDTH-1:0] id, logic [PA_WIDTH-1:0] addr,
                                         logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    io_burst_t b;
    logic [PA_WIDTH-1:0] first_byte;
    logic [PA_WIDTH-1:0] end_byte;
    int bytes;
    b.id = id;
    b.addr = addr;
    b.len = int'(len);
    b.size = int'(size);
    b.burst = burst;
    b.beat = 0;
    bytes = (b.len + 1) << b.size;
    if (burst == AXI_BURST_WRAP) begin
      first_byte = addr & ~PA_WIDTH'(bytes - 1);
      end_byte = first_byte + PA_WIDTH'(bytes);
    end else if (burst == AXI_BURST_FIXED) begin
      first_byte = addr;
      end_byte = (addr & ~PA_WIDTH'((1 << b.size) - 1)) + PA_WIDTH'(1 << b.size);
    end else begin
      first_byte = addr;
      end_byte = (addr & ~PA_WIDTH'((1 << b.size) - 1)) + PA_WIDTH'(bytes);
    end
    b.first = first_byte[PA_WIDTH-1:LINE_OFFSET_BITS];
    b.last = line_addr_t'((end_byte - 1) >> LINE_OFFSET_BITS);
    b.partial = first_byte[LINE_OFFSET_BITS-1:0] != 0 || end_byte[LINE_OFFSET_BITS-1:0] != 0;
    return b;
  endfunction

  // Byte lanes that beat k of a burst must write
  function automatic logic [IO_STRB_WIDTH-1:0] io_lanes(io_burst_t b);
    logic [PA_WIDTH-1:0] aligned;
    logic [PA_WIDTH-1:0] beat_addr;
    logic [IO_STRB_WIDTH-1:0] lanes;
    int bytes;
    int container;
    bytes = 1 << b.size;
    aligned = b.addr & ~PA_WIDTH'(bytes - 1);
    if (b.burst == AXI_BURST_WRAP) begin
      container = bytes * (b.len + 1);
      beat_addr = (b.addr & ~PA_WIDTH'(container - 1)) +
          PA_WIDTH'((int'(b.addr & PA_WIDTH'(container - 1)) + b.beat * bytes) % container);
    end else begin
      beat_addr = b.beat == 0 ? b.addr : aligned + PA_WIDTH'(b.beat * bytes);
    end
    lanes = '0;
    for (int i = 0; i < IO_STRB_WIDTH; i++) begin
      if (i >= int'(beat_addr[3:0]) && i < int'((beat_addr & ~PA_WIDTH'(bytes - 1)) % 16) + bytes) lanes[i] = 1'b1;
    end
    return lanes;
  endfunction

  // Request of any core other than skip on a line, writes only if asked
  function automatic bit line_requested(line_addr_t addr, int skip, bit writes_only);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (c == skip) continue;
      for (int t = 0; t < TXNS; t++) begin
        if (req_open[c][t] && req_open_addr[c][t] == addr && req_open_op[c][t] != REQ_EVICT &&
            (!writes_only || req_open_op[c][t] != REQ_READ_SHARED))
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit line_read_by(line_addr_t addr, int skip);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (c == skip) continue;
      for (int t = 0; t < TXNS; t++) begin
        if (req_open[c][t] && req_open_addr[c][t] == addr && req_open_op[c][t] == REQ_READ_SHARED) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit io_write_covers(line_addr_t addr, bit partial);
    foreach (io_writes[i]) begin
      if (io_writes[i].burst != AXI_BURST_FIXED && io_writes[i].partial == partial &&
          addr >= io_writes[i].first && addr <= io_writes[i].last)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit io_read_covers(line_addr_t addr);
    foreach (io_reads[i]) begin
      if (io_reads[i].burst != AXI_BURST_FIXED && addr >= io_reads[i].first && addr <= io_reads[i].last) return 1;
    end
    return 0;
  endfunction

  function automatic bit part_busy(int part);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (int'(core_part[4*c+:PART_WIDTH]) != part) continue;
      for (int t = 0; t < TXNS; t++) begin
        if (req_open[c][t] && req_open_op[c][t] != REQ_EVICT) return 1;
      end
    end
    return 0;
  endfunction

  // Drop every open transfer, as the L2 does in reset
  function automatic void clear_state();
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int t = 0; t < TXNS; t++) begin
        req_open[c][t]  = 0;
        putm_open[c][t] = 0;
        at_open[c][t]   = 0;
      end
      for (int t = 0; t < L2_TXNS; t++) fwd_open[c][t] = 0;
      evict_age[c]     = EVICT_WINDOW + 1;
      hint_age[c]      = HINT_WINDOW;
      req_credits[c]   = 0;
      wb_credits[c]    = 0;
      fwd_credits[c]   = 0;
      rspdn_credits[c] = 0;
    end
    for (int p = 0; p < NUM_PARTS; p++) way_mask[p] = 16'hFFFF;
    core_part = '0;
    open_reqs = 0;
    mem_reads = 0;
    wb_second = '0;
    rspup_second = '0;
    rspdn_second = '0;
    credit_seen = '0;
    first_credit_last = '0;
    io_ready_seen = 1'b0;
    io_reads.delete();
    io_writes.delete();
  endfunction

  initial clear_state();

  // Watch the ports
  always @(posedge i_clk) begin
    hit = '0;
    if (i_rst_n !== 1'b1) begin
      if (!in_reset && (open_reqs > 0 || mem_reads > 0 || io_reads.size() > 0 || io_writes.size() > 0))
        hit[H_RESET_MID_TRAFFIC] = 1'b1;
      clear_state();
    end else begin
      // Take the first cycle after reset
      if (in_reset && i_apb_psel) hit[H_APB_FIRST_CYCLE] = 1'b1;
      // An I/O address waiting when the port first opens after the sweep
      if (!io_ready_seen && ((o_io_arready && i_io_arvalid) || (o_io_awready && i_io_awvalid)))
        hit[H_IO_FIRST_CYCLE] = 1'b1;
      if (o_io_arready || o_io_awready) io_ready_seen = 1'b1;
      if ((first_credit_last & i_req_valid) != '0) hit[H_CORE_FIRST_CYCLE] = 1'b1;
      first_credit_last = o_req_credit & ~credit_seen;
      credit_seen |= o_req_credit;

      // Check two Upgrades of one line in one cycle
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int d = c + 1; d < NUM_CORES; d++) begin
          if (i_req_valid[c] && i_req_valid[d] && i_req[c].op == REQ_UPGRADE && i_req[d].op == REQ_UPGRADE &&
              i_req[c].addr == i_req[d].addr)
            hit[H_DUAL_UPGRADE] = 1'b1;
        end
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        // Track requests
        if (i_req_valid[c]) begin
          req_credits[c]--;
          if (req_credits[c] == 0) hit[H_REQ_CREDITS_USED_UP] = 1'b1;
          case (i_req[c].op)
            REQ_READ_SHARED: hit[H_REQ_READ_SHARED] = 1'b1;
            REQ_READ_UNIQUE: hit[H_REQ_READ_UNIQUE] = 1'b1;
            REQ_UPGRADE:     hit[H_REQ_UPGRADE] = 1'b1;
            default:         hit[H_REQ_EVICT] = 1'b1;
          endcase
          if (i_req[c].op == REQ_EVICT) begin
            for (int t = 0; t < L2_TXNS; t++) begin
              if (fwd_open[c][t] && fwd_open_addr[c][t] == i_req[c].addr) hit[H_EVICT_CROSSES_SNOOP] = 1'b1;
            end
            evict_addr[c] = i_req[c].addr;
            evict_age[c]  = 0;
          end else begin
            if (!req_open[c][i_req[c].txn]) open_reqs++;
            req_open[c][i_req[c].txn]      = 1;
            req_open_op[c][i_req[c].txn]   = i_req[c].op;
            req_open_addr[c][i_req[c].txn] = i_req[c].addr;
          end
        end
        if (evict_age[c] <= EVICT_WINDOW) evict_age[c]++;

        // Track PutM on its first beat, and atomics, which have one beat
        if (i_wb_valid[c]) begin
          if (!wb_second[c]) begin
            wb_credits[c]--;
            if (wb_credits[c] == 0) hit[H_WB_CREDITS_USED_UP] = 1'b1;
            if (i_wb[c].op == WB_ATOMIC) begin
              atomic_t at;
              at = i_wb[c].data[AT_FIELD_WIDTH-1:0];
              if (gw_tb_pkg::at_malformed(at)) hit[H_ATOMIC_MALFORMED] = 1'b1;
              else hit[H_AT_ADD_4+2*int'(at.op)+int'(at.size == AT_SIZE_8)] = 1'b1;
              at_open[c][i_wb[c].txn]      = 1;
              at_open_addr[c][i_wb[c].txn] = i_wb[c].addr;
            end else begin
              hit[H_WB_PUTM] = 1'b1;
              for (int t = 0; t < L2_TXNS; t++) begin
                if (fwd_open[c][t] && fwd_open_addr[c][t] == i_wb[c].addr) hit[H_PUTM_CROSSES_FWD] = 1'b1;
              end
              putm_open[c][i_wb[c].txn]      = 1;
              putm_open_addr[c][i_wb[c].txn] = i_wb[c].addr;
            end
          end
          wb_second[c] = !wb_second[c] && i_wb[c].op != WB_ATOMIC;
        end

        // Track rsp up messages
        if (i_rspup_valid[c]) begin
          if (!rspup_second[c]) begin
            rspup_op_e op;
            int id;
            op = i_rspup[c].op;
            id = int'(i_rspup[c].l2_txn);
            case (op)
              RSPUP_COMP_ACK:        hit[H_RSPUP_COMP_ACK] = 1'b1;
              RSPUP_SNP_RESP_I:      hit[H_RSPUP_SNP_RESP_I] = 1'b1;
              RSPUP_SNP_RESP_S:      hit[H_RSPUP_SNP_RESP_S] = 1'b1;
              RSPUP_SNP_RESP_DATA_I: hit[H_RSPUP_SNP_RESP_DATA_I] = 1'b1;
              RSPUP_SNP_RESP_DATA_S: hit[H_RSPUP_SNP_RESP_DATA_S] = 1'b1;
              default:               ;
            endcase
            if (op != RSPUP_COMP_ACK && fwd_open[c][id]) begin
              if (fwd_open_op[c][id] == FWD_SNP_INV) begin
                if (op == RSPUP_SNP_RESP_DATA_I && io_write_covers(fwd_open_addr[c][id], 1))
                  hit[H_IO_PARTIAL_WRITE_L1_MODIFIED] = 1'b1;
                if (io_write_covers(fwd_open_addr[c][id], 0)) hit[H_IO_FULL_WRITE_L1_COPY] = 1'b1;
              end
              fwd_open[c][id] = 0;
            end
            rspup_second[c] = op == RSPUP_SNP_RESP_DATA_I || op == RSPUP_SNP_RESP_DATA_S;
          end else begin
            rspup_second[c] = 1'b0;
          end
        end

        // Track snoops, leaving out stash hints, which are not snoops
        if (o_fwd_valid[c]) begin
          fwd_credits[c]--;
          if (fwd_credits[c] == 0) hit[H_FWD_CREDITS_USED_UP] = 1'b1;
        end

        // Note a stash hint, and a ReadShared of its line that follows it
        if (hint_age[c] < HINT_WINDOW) hint_age[c]++;
        if (i_req_valid[c] && i_req[c].op == REQ_READ_SHARED && hint_age[c] < HINT_WINDOW &&
            i_req[c].addr == hint_addr[c])
          hit[H_STASH_HINT_READ] = 1'b1;
        if (o_fwd_valid[c] && o_fwd[c].op == FWD_STASH_HINT) begin
          hit[H_FWD_STASH_HINT] = 1'b1;
          hint_addr[c] = o_fwd[c].addr;
          hint_age[c] = 0;
          for (int t = 0; t < TXNS; t++) begin
            if (req_open[c][t] && req_open_addr[c][t] == o_fwd[c].addr && req_open_op[c][t] != REQ_EVICT)
              hit[H_STASH_HINT_REQUEST_OPEN] = 1'b1;
          end
        end
        if (o_fwd_valid[c] && o_fwd[c].op != FWD_STASH_HINT) begin
          line_addr_t addr;
          addr = o_fwd[c].addr;
          if (o_fwd[c].op == FWD_SNP_SHARED) begin
            hit[H_FWD_SNP_SHARED] = 1'b1;
            if (io_read_covers(addr)) hit[H_IO_READ_SNOOPS_L1] = 1'b1;
          end else begin
            hit[H_FWD_SNP_INV] = 1'b1;
            for (int t = 0; t < TXNS; t++) begin
              if (req_open[c][t] && req_open_op[c][t] == REQ_UPGRADE && req_open_addr[c][t] == addr) begin
                hit[H_SNP_INV_MEETS_UPGRADE] = 1'b1;
                if (!line_requested(addr, c, 1)) hit[H_RECALL_MEETS_UPGRADE] = 1'b1;
              end
            end
            if (line_read_by(addr, c) && !line_requested(addr, -1, 1)) hit[H_READ_MEETS_RECALL] = 1'b1;
          end
          for (int t = 0; t < TXNS; t++) begin
            if (putm_open[c][t] && putm_open_addr[c][t] == addr) hit[H_PUTM_CROSSES_FWD] = 1'b1;
            if (o_fwd[c].op == FWD_SNP_INV && at_open[c][t] && at_open_addr[c][t] == addr)
              hit[H_ATOMIC_FROM_HOLDER] = 1'b1;
          end
          if (evict_age[c] <= EVICT_WINDOW && evict_addr[c] == addr) hit[H_EVICT_CROSSES_SNOOP] = 1'b1;
          fwd_open[c][int'(o_fwd[c].l2_txn)]      = 1;
          fwd_open_op[c][int'(o_fwd[c].l2_txn)]   = o_fwd[c].op;
          fwd_open_addr[c][int'(o_fwd[c].l2_txn)] = addr;
        end

        // Track grants and WbAck
        if (o_rspdn_valid[c]) begin
          if (!rspdn_second[c]) begin
            rspdn_hdr_t hdr;
            hdr = o_rspdn[c].hdr;
            rspdn_credits[c]--;
            if (rspdn_credits[c] == 0) hit[H_RSPDN_CREDITS_USED_UP] = 1'b1;
            case (hdr.op)
              RSPDN_DATA_S: begin
                hit[H_RSPDN_DATA_S] = 1'b1;
                if (hdr.err) hit[H_ERROR_DATA_S] = 1'b1;
              end
              RSPDN_DATA_E: begin
                hit[H_RSPDN_DATA_E] = 1'b1;
                if (hdr.err) hit[H_ERROR_DATA_E] = 1'b1;
              end
              RSPDN_DATA_M: begin
                hit[H_RSPDN_DATA_M] = 1'b1;
                if (hdr.err) hit[H_ERROR_DATA_M] = 1'b1;
              end
              RSPDN_GRANT_M: hit[H_RSPDN_GRANT_M] = 1'b1;
              RSPDN_WB_ACK:  hit[H_RSPDN_WB_ACK] = 1'b1;
              RSPDN_ATOMIC_DATA: hit[hdr.err ? H_ATOMIC_DATA_ERROR : H_ATOMIC_DATA] = 1'b1;
              default:       ;
            endcase
            if (hdr.op == RSPDN_WB_ACK) begin
              putm_open[c][hdr.txn] = 0;
            end else if (hdr.op == RSPDN_ATOMIC_DATA) begin
              at_open[c][hdr.txn] = 0;
            end else if (req_open[c][hdr.txn]) begin
              req_open[c][hdr.txn] = 0;
              open_reqs--;
            end
            rspdn_second[c] = hdr.op inside {RSPDN_DATA_S, RSPDN_DATA_E, RSPDN_DATA_M, RSPDN_ATOMIC_DATA};
          end else begin
            rspdn_second[c] = 1'b0;
          end
        end

        // Count credits held by the core and by the L2
        if (o_req_credit[c]) req_credits[c]++;
        if (o_wb_credit[c]) wb_credits[c]++;
        if (i_fwd_credit[c]) fwd_credits[c]++;
        if (i_rspdn_credit[c]) rspdn_credits[c]++;
      end

      // Watch the memory masters
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (o_mem_arvalid[p] && i_mem_arready[p]) begin
          line_addr_t line;
          hit[H_MEM_READ] = 1'b1;
          mem_reads++;
          line = o_mem_araddr[p][PA_WIDTH-1:LINE_OFFSET_BITS];
          if (load_running && line >= load_first && line <= load_last && !line_requested(line, -1, 0)
              && !io_read_covers(line) && !io_write_covers(line, 1))
            hit[H_LOCK_LOAD_REFILL] = 1'b1;
        end
        if (i_mem_rvalid[p] && o_mem_rready[p]) begin
          hit[H_MEM_READ_DATA] = 1'b1;
          if (i_mem_rresp[p][1]) hit[H_MEM_READ_ERROR] = 1'b1;
          if (i_mem_rlast[p]) mem_reads--;
        end
        if (o_mem_awvalid[p] && i_mem_awready[p]) begin
          hit[H_MEM_WRITE] = 1'b1;
          if (line_requested(o_mem_awaddr[p][PA_WIDTH-1:LINE_OFFSET_BITS], -1, 0))
            hit[H_REQUEST_MEETS_WRITEBACK] = 1'b1;
        end
        if (o_mem_wvalid[p] && i_mem_wready[p]) hit[H_MEM_WRITE_DATA] = 1'b1;
        if (i_mem_bvalid[p] && o_mem_bready[p]) begin
          hit[H_MEM_WRITE_RESPONSE] = 1'b1;
          if (i_mem_bresp[p][1]) hit[H_MEM_WRITE_ERROR] = 1'b1;
        end
      end

      // Watch the I/O slave
      if (i_io_arvalid && !o_io_arready && io_reads.size() >= IO_MAX_READS) hit[H_IO_READS_AT_LIMIT] = 1'b1;
      if (i_io_awvalid && !o_io_awready && io_writes.size() >= IO_MAX_WRITES) hit[H_IO_WRITES_AT_LIMIT] = 1'b1;
      if (i_io_wvalid && o_io_wready) begin
        hit[H_IO_WRITE_DATA] = 1'b1;
        foreach (io_writes[i]) begin
          if (io_writes[i].beat <= io_writes[i].len) begin
            logic [IO_STRB_WIDTH-1:0] lanes;
            lanes = io_lanes(io_writes[i]);
            if ((i_io_wstrb & lanes) != lanes) io_writes[i].partial = 1;
            io_writes[i].beat++;
            break;
          end
        end
      end
      if (o_io_bvalid && i_io_bready) begin
        hit[H_IO_WRITE_RESPONSE] = 1'b1;
        if (o_io_bresp == AXI_RESP_SLVERR) hit[H_IO_WRITE_SLVERR] = 1'b1;
        foreach (io_writes[i]) begin
          if (io_writes[i].id == o_io_bid) begin
            if (o_io_bresp == AXI_RESP_OKAY && io_writes[i].partial) hit[H_IO_PARTIAL_WRITE] = 1'b1;
            io_writes.delete(i);
            break;
          end
        end
      end
      if (o_io_rvalid && i_io_rready) begin
        hit[H_IO_READ_DATA] = 1'b1;
        if (o_io_rresp == AXI_RESP_SLVERR) hit[H_IO_READ_SLVERR] = 1'b1;
        if (o_io_rlast) begin
          foreach (io_reads[i]) begin
            if (io_reads[i].id == o_io_rid) begin
              io_reads.delete(i);
              break;
            end
          end
        end
      end
      if (i_io_arvalid && o_io_arready) begin
        hit[H_IO_READ] = 1'b1;
        if (i_io_arburst == AXI_BURST_WRAP) hit[H_IO_WRAP] = 1'b1;
        if (i_io_arburst == AXI_BURST_FIXED) hit[H_IO_FIXED] = 1'b1;
        if (i_io_arlock) hit[H_IO_EXCLUSIVE] = 1'b1;
        if (i_io_arsize < 3'd4) hit[H_IO_NARROW] = 1'b1;
        io_reads.push_back(io_burst(i_io_arid, i_io_araddr, i_io_arlen, i_io_arsize, i_io_arburst));
      end
      if (i_io_awvalid && o_io_awready) begin
        hit[H_IO_WRITE] = 1'b1;
        if (i_io_awburst == AXI_BURST_WRAP) hit[H_IO_WRAP] = 1'b1;
        if (i_io_awburst == AXI_BURST_FIXED) hit[H_IO_FIXED] = 1'b1;
        if (i_io_awlock) hit[H_IO_EXCLUSIVE] = 1'b1;
        if (i_io_awuser[IO_USER_WIDTH-1]) hit[H_STASH_WRITE] = 1'b1;
        if (i_io_awsize < 3'd4) hit[H_IO_NARROW] = 1'b1;
        io_writes.push_back(io_burst(i_io_awid, i_io_awaddr, i_io_awlen, i_io_awsize, i_io_awburst));
      end

      // Watch APB transfers
      if (o_irq) hit[H_IRQ] = 1'b1;
      if (i_apb_psel && i_apb_penable && o_apb_pready) begin
        if (o_apb_pslverr) hit[H_APB_SLVERR] = 1'b1;
        if (!i_apb_pwrite) begin
          hit[H_APB_READ] = 1'b1;
          if (i_apb_paddr == MNT_STATUS_ADDR && !o_apb_pslverr) begin
            if (o_apb_prdata[2]) hit[H_LOCK_LOAD_SHORT] = 1'b1;
            if (!o_apb_prdata[0]) load_running = 0;
          end
          if (i_apb_paddr == LOCK_REPLACED_ADDR && !o_apb_pslverr && o_apb_prdata != 0)
            hit[H_LOCK_LOAD_DISPLACE] = 1'b1;
          if (in_pf_range(i_apb_paddr, PF_FILLS_ADDR) && !o_apb_pslverr && o_apb_prdata != 0)
            hit[H_PF_FILLS_READ] = 1'b1;
          if (in_pf_range(i_apb_paddr, PF_USEFUL_ADDR) && !o_apb_pslverr && o_apb_prdata != 0)
            hit[H_PF_USEFUL_READ] = 1'b1;
          if (i_apb_paddr == IRQ_STATUS_ADDR && !o_apb_pslverr) begin
            for (int b = 0; b <= H_STATUS_MNT_DONE - H_STATUS_TAG_CORR; b++) begin
              if (o_apb_prdata[b]) hit[H_STATUS_TAG_CORR+b] = 1'b1;
            end
          end
        end else begin
          hit[H_APB_WRITE] = 1'b1;
          if (o_apb_pslverr && i_apb_paddr == WAY_LOCK_ADDR) hit[H_LOCK_WAY_LOCK_REFUSED] = 1'b1;
          if (in_pf_range(i_apb_paddr, PF_CTRL_ADDR))
            hit[o_apb_pslverr ? H_PF_CTRL_REFUSED : H_PF_CTRL_TAKEN] = 1'b1;
          if (!o_apb_pslverr) begin
            if (i_apb_paddr == MNT_START_LO_ADDR) mnt_start_lo = i_apb_pwdata;
            if (i_apb_paddr == MNT_START_HI_ADDR) mnt_start_hi = i_apb_pwdata;
            if (i_apb_paddr == MNT_END_LO_ADDR) mnt_end_lo = i_apb_pwdata;
            if (i_apb_paddr == MNT_END_HI_ADDR) mnt_end_hi = i_apb_pwdata;
            if (i_apb_paddr == CORE_PART_ADDR) core_part = i_apb_pwdata;
            if (i_apb_paddr >= WAY_MASK_ADDR && i_apb_paddr < WAY_MASK_ADDR + APB_ADDR_WIDTH'(4 * NUM_PARTS)) begin
              int part;
              part = int'(i_apb_paddr[4:2]);
              if ((way_mask[part] & ~i_apb_pwdata[15:0]) != '0 && mem_reads > 0 && part_busy(part))
                hit[H_WAY_MASK_SHRINK_IN_FLIGHT] = 1'b1;
              way_mask[part] = i_apb_pwdata[15:0];
            end
            if (i_apb_paddr == MNT_CTRL_ADDR && i_apb_pwdata[31]) begin
              if (open_reqs > 0) hit[H_MNT_UNDER_TRAFFIC] = 1'b1;
              load_running = 0;
              case ({i_apb_pwdata[5:4], i_apb_pwdata[2:0]})
                5'b00001: hit[H_MNT_CLEAN_ADDR] = 1'b1;
                5'b00010: hit[H_MNT_INVAL_ADDR] = 1'b1;
                5'b00011: hit[H_MNT_FLUSH_ADDR] = 1'b1;
                5'b01001: hit[H_MNT_CLEAN_WAY] = 1'b1;
                5'b01010: hit[H_MNT_INVAL_WAY] = 1'b1;
                5'b01011: hit[H_MNT_FLUSH_WAY] = 1'b1;
                5'b10001: hit[H_MNT_CLEAN_ALL] = 1'b1;
                5'b10010: hit[H_MNT_INVAL_ALL] = 1'b1;
                5'b10011: hit[H_MNT_FLUSH_ALL] = 1'b1;
                default: ;
              endcase
              if (i_apb_pwdata[2:0] == 3'(MNT_OP_LOAD)) begin
                hit[H_LOCK_LOAD_STARTED] = 1'b1;
                load_running = 1;
                load_first = {mnt_start_hi[7:0], mnt_start_lo[31:6]};
                load_last = {mnt_end_hi[7:0], mnt_end_lo[31:6]};
              end
            end
          end
        end
      end
    end
    // Take the Load outcomes that the testbench's checks classified
    for (int k = 0; k < gw_tb_pkg::LOCK_COVER_KINDS; k++) begin
      if (gw_tb_pkg::lock_cover_events[k] != lock_events_seen[k]) begin
        lock_events_seen[k] = gw_tb_pkg::lock_cover_events[k];
        if (k == gw_tb_pkg::LOCK_COVER_IN_LOCKED) hit[H_LOCK_LOAD_IN_LOCKED] = 1'b1;
        if (k == gw_tb_pkg::LOCK_COVER_MOVE) hit[H_LOCK_LOAD_MOVE] = 1'b1;
      end
    end
    in_reset = i_rst_n !== 1'b1;
    hit_r <= hit;
  end

  // Message types on the core channels
  c_req_read_shared : cover property (@(posedge i_clk) hit_r[H_REQ_READ_SHARED]);
  c_req_read_unique : cover property (@(posedge i_clk) hit_r[H_REQ_READ_UNIQUE]);
  c_req_upgrade : cover property (@(posedge i_clk) hit_r[H_REQ_UPGRADE]);
  c_req_evict : cover property (@(posedge i_clk) hit_r[H_REQ_EVICT]);
  c_wb_putm : cover property (@(posedge i_clk) hit_r[H_WB_PUTM]);
  c_rspup_comp_ack : cover property (@(posedge i_clk) hit_r[H_RSPUP_COMP_ACK]);
  c_rspup_snp_resp_i : cover property (@(posedge i_clk) hit_r[H_RSPUP_SNP_RESP_I]);
  c_rspup_snp_resp_s : cover property (@(posedge i_clk) hit_r[H_RSPUP_SNP_RESP_S]);
  c_rspup_snp_resp_data_i : cover property (@(posedge i_clk) hit_r[H_RSPUP_SNP_RESP_DATA_I]);
  c_rspup_snp_resp_data_s : cover property (@(posedge i_clk) hit_r[H_RSPUP_SNP_RESP_DATA_S]);
  c_fwd_snp_shared : cover property (@(posedge i_clk) hit_r[H_FWD_SNP_SHARED]);
  c_fwd_snp_inv : cover property (@(posedge i_clk) hit_r[H_FWD_SNP_INV]);
  c_rspdn_data_s : cover property (@(posedge i_clk) hit_r[H_RSPDN_DATA_S]);
  c_rspdn_data_e : cover property (@(posedge i_clk) hit_r[H_RSPDN_DATA_E]);
  c_rspdn_data_m : cover property (@(posedge i_clk) hit_r[H_RSPDN_DATA_M]);
  c_rspdn_grant_m : cover property (@(posedge i_clk) hit_r[H_RSPDN_GRANT_M]);
  c_rspdn_wb_ack : cover property (@(posedge i_clk) hit_r[H_RSPDN_WB_ACK]);

  // Error grants and credits used up
  c_error_data_s : cover property (@(posedge i_clk) hit_r[H_ERROR_DATA_S]);
  c_error_data_e : cover property (@(posedge i_clk) hit_r[H_ERROR_DATA_E]);
  c_error_data_m : cover property (@(posedge i_clk) hit_r[H_ERROR_DATA_M]);
  c_req_credits_used_up : cover property (@(posedge i_clk) hit_r[H_REQ_CREDITS_USED_UP]);
  c_wb_credits_used_up : cover property (@(posedge i_clk) hit_r[H_WB_CREDITS_USED_UP]);
  c_fwd_credits_used_up : cover property (@(posedge i_clk) hit_r[H_FWD_CREDITS_USED_UP]);
  c_rspdn_credits_used_up : cover property (@(posedge i_clk) hit_r[H_RSPDN_CREDITS_USED_UP]);

  // Memory masters
  c_mem_read : cover property (@(posedge i_clk) hit_r[H_MEM_READ]);
  c_mem_read_data : cover property (@(posedge i_clk) hit_r[H_MEM_READ_DATA]);
  c_mem_write : cover property (@(posedge i_clk) hit_r[H_MEM_WRITE]);
  c_mem_write_data : cover property (@(posedge i_clk) hit_r[H_MEM_WRITE_DATA]);
  c_mem_write_response : cover property (@(posedge i_clk) hit_r[H_MEM_WRITE_RESPONSE]);
  c_mem_read_error : cover property (@(posedge i_clk) hit_r[H_MEM_READ_ERROR]);
  c_mem_write_error : cover property (@(posedge i_clk) hit_r[H_MEM_WRITE_ERROR]);

  // I/O slave
  c_io_read : cover property (@(posedge i_clk) hit_r[H_IO_READ]);
  c_io_read_data : cover property (@(posedge i_clk) hit_r[H_IO_READ_DATA]);
  c_io_write : cover property (@(posedge i_clk) hit_r[H_IO_WRITE]);
  c_io_write_data : cover property (@(posedge i_clk) hit_r[H_IO_WRITE_DATA]);
  c_io_write_response : cover property (@(posedge i_clk) hit_r[H_IO_WRITE_RESPONSE]);
  c_io_read_slverr : cover property (@(posedge i_clk) hit_r[H_IO_READ_SLVERR]);
  c_io_write_slverr : cover property (@(posedge i_clk) hit_r[H_IO_WRITE_SLVERR]);
  c_io_wrap : cover property (@(posedge i_clk) hit_r[H_IO_WRAP]);
  c_io_fixed : cover property (@(posedge i_clk) hit_r[H_IO_FIXED]);
  c_io_exclusive : cover property (@(posedge i_clk) hit_r[H_IO_EXCLUSIVE]);
  c_io_narrow : cover property (@(posedge i_clk) hit_r[H_IO_NARROW]);
  c_io_partial_write : cover property (@(posedge i_clk) hit_r[H_IO_PARTIAL_WRITE]);
  c_io_reads_at_limit : cover property (@(posedge i_clk) hit_r[H_IO_READS_AT_LIMIT]);
  c_io_writes_at_limit : cover property (@(posedge i_clk) hit_r[H_IO_WRITES_AT_LIMIT]);

  // APB, interrupt and status bits read as set
  c_apb_read : cover property (@(posedge i_clk) hit_r[H_APB_READ]);
  c_apb_write : cover property (@(posedge i_clk) hit_r[H_APB_WRITE]);
  c_apb_slverr : cover property (@(posedge i_clk) hit_r[H_APB_SLVERR]);
  c_irq : cover property (@(posedge i_clk) hit_r[H_IRQ]);
  c_status_tag_corr : cover property (@(posedge i_clk) hit_r[H_STATUS_TAG_CORR]);
  c_status_tag_fatal : cover property (@(posedge i_clk) hit_r[H_STATUS_TAG_FATAL]);
  c_status_data_corr : cover property (@(posedge i_clk) hit_r[H_STATUS_DATA_CORR]);
  c_status_data_uncorr : cover property (@(posedge i_clk) hit_r[H_STATUS_DATA_UNCORR]);
  c_status_mem_read : cover property (@(posedge i_clk) hit_r[H_STATUS_MEM_READ]);
  c_status_mem_write : cover property (@(posedge i_clk) hit_r[H_STATUS_MEM_WRITE]);
  c_status_protocol : cover property (@(posedge i_clk) hit_r[H_STATUS_PROTOCOL]);
  c_status_trk_timeout : cover property (@(posedge i_clk) hit_r[H_STATUS_TRK_TIMEOUT]);
  c_status_mnt_done : cover property (@(posedge i_clk) hit_r[H_STATUS_MNT_DONE]);

  // Maintenance commands started
  c_mnt_clean_addr : cover property (@(posedge i_clk) hit_r[H_MNT_CLEAN_ADDR]);
  c_mnt_inval_addr : cover property (@(posedge i_clk) hit_r[H_MNT_INVAL_ADDR]);
  c_mnt_flush_addr : cover property (@(posedge i_clk) hit_r[H_MNT_FLUSH_ADDR]);
  c_mnt_clean_way : cover property (@(posedge i_clk) hit_r[H_MNT_CLEAN_WAY]);
  c_mnt_inval_way : cover property (@(posedge i_clk) hit_r[H_MNT_INVAL_WAY]);
  c_mnt_flush_way : cover property (@(posedge i_clk) hit_r[H_MNT_FLUSH_WAY]);
  c_mnt_clean_all : cover property (@(posedge i_clk) hit_r[H_MNT_CLEAN_ALL]);
  c_mnt_inval_all : cover property (@(posedge i_clk) hit_r[H_MNT_INVAL_ALL]);
  c_mnt_flush_all : cover property (@(posedge i_clk) hit_r[H_MNT_FLUSH_ALL]);
  c_mnt_under_traffic : cover property (@(posedge i_clk) hit_r[H_MNT_UNDER_TRAFFIC]);

  // Corner cases of the requirements
  c_putm_crosses_fwd : cover property (@(posedge i_clk) hit_r[H_PUTM_CROSSES_FWD]);
  c_recall_meets_upgrade : cover property (@(posedge i_clk) hit_r[H_RECALL_MEETS_UPGRADE]);
  c_io_partial_write_l1_modified : cover property (@(posedge i_clk) hit_r[H_IO_PARTIAL_WRITE_L1_MODIFIED]);
  c_dual_upgrade : cover property (@(posedge i_clk) hit_r[H_DUAL_UPGRADE]);
  c_way_mask_shrink_in_flight : cover property (@(posedge i_clk) hit_r[H_WAY_MASK_SHRINK_IN_FLIGHT]);

  // Races and resets of the review table
  c_snp_inv_meets_upgrade : cover property (@(posedge i_clk) hit_r[H_SNP_INV_MEETS_UPGRADE]);
  c_read_meets_recall : cover property (@(posedge i_clk) hit_r[H_READ_MEETS_RECALL]);
  c_request_meets_writeback : cover property (@(posedge i_clk) hit_r[H_REQUEST_MEETS_WRITEBACK]);
  c_evict_crosses_snoop : cover property (@(posedge i_clk) hit_r[H_EVICT_CROSSES_SNOOP]);
  c_io_full_write_l1_copy : cover property (@(posedge i_clk) hit_r[H_IO_FULL_WRITE_L1_COPY]);
  c_io_read_snoops_l1 : cover property (@(posedge i_clk) hit_r[H_IO_READ_SNOOPS_L1]);
  c_reset_mid_traffic : cover property (@(posedge i_clk) hit_r[H_RESET_MID_TRAFFIC]);
  c_apb_first_cycle : cover property (@(posedge i_clk) hit_r[H_APB_FIRST_CYCLE]);
  c_core_first_cycle : cover property (@(posedge i_clk) hit_r[H_CORE_FIRST_CYCLE]);
  c_io_first_cycle : cover property (@(posedge i_clk) hit_r[H_IO_FIRST_CYCLE]);

  // Stashing
  c_stash_write : cover property (@(posedge i_clk) hit_r[H_STASH_WRITE]);
  c_fwd_stash_hint : cover property (@(posedge i_clk) hit_r[H_FWD_STASH_HINT]);
  c_stash_hint_read : cover property (@(posedge i_clk) hit_r[H_STASH_HINT_READ]);
  c_stash_hint_request_open : cover property (@(posedge i_clk) hit_r[H_STASH_HINT_REQUEST_OPEN]);

  // Way locking
  c_lock_way_lock_refused : cover property (@(posedge i_clk) hit_r[H_LOCK_WAY_LOCK_REFUSED]);
  c_lock_load_started : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_STARTED]);
  c_lock_load_refill : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_REFILL]);
  c_lock_load_in_locked : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_IN_LOCKED]);
  c_lock_load_move : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_MOVE]);
  c_lock_load_displace : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_DISPLACE]);
  c_lock_load_short : cover property (@(posedge i_clk) hit_r[H_LOCK_LOAD_SHORT]);

  // Prefetch registers
  c_pf_ctrl_taken : cover property (@(posedge i_clk) hit_r[H_PF_CTRL_TAKEN]);
  c_pf_ctrl_refused : cover property (@(posedge i_clk) hit_r[H_PF_CTRL_REFUSED]);
  c_pf_fills_read : cover property (@(posedge i_clk) hit_r[H_PF_FILLS_READ]);
  c_pf_useful_read : cover property (@(posedge i_clk) hit_r[H_PF_USEFUL_READ]);

  // Atomics by operation and size, their answers, and the requester as a listed holder
  c_at_add_4 : cover property (@(posedge i_clk) hit_r[H_AT_ADD_4]);
  c_at_add_8 : cover property (@(posedge i_clk) hit_r[H_AT_ADD_8]);
  c_at_clr_4 : cover property (@(posedge i_clk) hit_r[H_AT_CLR_4]);
  c_at_clr_8 : cover property (@(posedge i_clk) hit_r[H_AT_CLR_8]);
  c_at_eor_4 : cover property (@(posedge i_clk) hit_r[H_AT_EOR_4]);
  c_at_eor_8 : cover property (@(posedge i_clk) hit_r[H_AT_EOR_8]);
  c_at_set_4 : cover property (@(posedge i_clk) hit_r[H_AT_SET_4]);
  c_at_set_8 : cover property (@(posedge i_clk) hit_r[H_AT_SET_8]);
  c_at_smax_4 : cover property (@(posedge i_clk) hit_r[H_AT_SMAX_4]);
  c_at_smax_8 : cover property (@(posedge i_clk) hit_r[H_AT_SMAX_8]);
  c_at_smin_4 : cover property (@(posedge i_clk) hit_r[H_AT_SMIN_4]);
  c_at_smin_8 : cover property (@(posedge i_clk) hit_r[H_AT_SMIN_8]);
  c_at_umax_4 : cover property (@(posedge i_clk) hit_r[H_AT_UMAX_4]);
  c_at_umax_8 : cover property (@(posedge i_clk) hit_r[H_AT_UMAX_8]);
  c_at_umin_4 : cover property (@(posedge i_clk) hit_r[H_AT_UMIN_4]);
  c_at_umin_8 : cover property (@(posedge i_clk) hit_r[H_AT_UMIN_8]);
  c_at_swap_4 : cover property (@(posedge i_clk) hit_r[H_AT_SWAP_4]);
  c_at_swap_8 : cover property (@(posedge i_clk) hit_r[H_AT_SWAP_8]);
  c_at_cas_4 : cover property (@(posedge i_clk) hit_r[H_AT_CAS_4]);
  c_at_cas_8 : cover property (@(posedge i_clk) hit_r[H_AT_CAS_8]);
  c_atomic_data : cover property (@(posedge i_clk) hit_r[H_ATOMIC_DATA]);
  c_atomic_data_error : cover property (@(posedge i_clk) hit_r[H_ATOMIC_DATA_ERROR]);
  c_atomic_malformed : cover property (@(posedge i_clk) hit_r[H_ATOMIC_MALFORMED]);
  c_atomic_from_holder : cover property (@(posedge i_clk) hit_r[H_ATOMIC_FROM_HOLDER]);

endmodule
