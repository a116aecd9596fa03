// Gromwell-L2 shared types

package gw_pkg;

  // Cluster and geometry
  localparam int NUM_CORES = 8;
  localparam int NUM_BANKS = 4;
  localparam int NUM_PARTS = 8;
  localparam int NUM_MEM_PORTS = 2;
  localparam int CORE_ID_WIDTH = 3;
  localparam int BANK_ID_WIDTH = 2;
  localparam int PART_WIDTH = 3;

  localparam int PA_WIDTH = 40;
  localparam int LINE_OFFSET_BITS = 6;
  localparam int LINE_ADDR_WIDTH = PA_WIDTH - LINE_OFFSET_BITS;
  localparam int WAYS = 16;
  localparam int WAY_ID_WIDTH = 4;
  localparam int DEFAULT_SETS = 512;
  localparam int MAX_SET_BITS = 9;

  // Data path
  localparam int BEAT_WIDTH = 256;
  localparam int BEATS_PER_LINE = 2;
  localparam int LINE_WIDTH = BEAT_WIDTH * BEATS_PER_LINE;
  localparam int WORDS_PER_BEAT = BEAT_WIDTH / 64;
  localparam int DATA_CHECK_WIDTH = 8;
  localparam int BEAT_CHECK_WIDTH = WORDS_PER_BEAT * DATA_CHECK_WIDTH;

  // Tracker
  localparam int TRK_ENTRIES = 32;
  localparam int TRK_ID_WIDTH = 5;
  localparam int TRK_RESERVED_PER_CORE = 2;
  localparam int TRK_POOL_BASE = NUM_CORES * TRK_RESERVED_PER_CORE;
  localparam int TRK_POOL_SIZE = TRK_ENTRIES - TRK_POOL_BASE;
  localparam int QUOTA_WIDTH = 5;
  localparam int L2_TXN_WIDTH = BANK_ID_WIDTH + TRK_ID_WIDTH;
  localparam int CORE_TXN_WIDTH = 4;

  // Admission sources of a bank: cores, then the I/O port, then maintenance
  localparam int ADM_SOURCES = NUM_CORES + 2;
  localparam int ADM_SRC_WIDTH = 4;
  localparam int ADM_SRC_IO = NUM_CORES;
  localparam int ADM_SRC_MAINT = NUM_CORES + 1;

  // The prefetch queue is granted outside the arbiter, after every other source
  localparam int ADM_SRC_PF = NUM_CORES + 2;

  // Credit buffers in the L2
  localparam int REQ_CREDITS = 8;
  localparam int WB_CREDITS = 4;
  localparam int RSPUP_CREDITS = 4;

  // Egress and memory interface buffers
  localparam int RSP_BUF_LINES = 16;
  localparam int RSP_SLOT_WIDTH = 4;
  localparam int RSP_LINES_PER_CORE = 8;
  localparam int NODATA_QUEUE_DEPTH = 32;
  localparam int WB_BUF_LINES = 16;
  localparam int WB_SLOT_WIDTH = 4;

  // AXI4 memory masters
  localparam int MEM_ID_WIDTH = 6;
  localparam int MEM_DATA_WIDTH = 256;
  localparam int MEM_STRB_WIDTH = MEM_DATA_WIDTH / 8;

  // AXI4 I/O slave
  localparam int IO_ID_WIDTH = 8;
  localparam int IO_DATA_WIDTH = 128;
  localparam int IO_STRB_WIDTH = IO_DATA_WIDTH / 8;
  localparam int IO_MAX_READS = 16;
  localparam int IO_MAX_WRITES = 16;
  localparam int IO_USER_WIDTH = 4;

  // APB
  localparam int APB_ADDR_WIDTH = 12;
  localparam int APB_DATA_WIDTH = 32;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // SECDED check bits for a data width (extended Hamming)
  function automatic int secded_check_bits(int data_bits);
    int parity_bits;
    parity_bits = 0;
    while ((1 << parity_bits) < data_bits + parity_bits + 1) parity_bits++;
    return parity_bits + 1;
  endfunction

  typedef logic [LINE_ADDR_WIDTH-1:0] line_addr_t;
  typedef logic [BEAT_WIDTH-1:0] beat_t;
  typedef logic [CORE_TXN_WIDTH-1:0] core_txn_t;
  typedef logic [TRK_ID_WIDTH-1:0] trk_id_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [NUM_CORES-1:0] sharers_t;
  typedef logic [PART_WIDTH-1:0] part_t;

  typedef struct packed {
    logic [BANK_ID_WIDTH-1:0] bank;
    trk_id_t entry;
  } l2_txn_t;

  // Core request channel
  typedef enum logic [1:0] {
    REQ_READ_SHARED = 2'd0,
    REQ_READ_UNIQUE = 2'd1,
    REQ_UPGRADE = 2'd2,
    REQ_EVICT = 2'd3
  } req_op_e;

  typedef struct packed {
    req_op_e op;
    line_addr_t addr;
    core_txn_t txn;
  } req_msg_t;

  // Core writeback channel: PutM in two beats with the header held, an
  // atomic in one beat
  typedef enum logic {
    WB_PUTM = 1'b0,
    WB_ATOMIC = 1'b1
  } wb_op_e;

  typedef struct packed {
    wb_op_e op;
    line_addr_t addr;
    core_txn_t txn;
    beat_t data;
  } wb_msg_t;

  // Atomic operations, in the low bits of an atomic's beat
  typedef enum logic [3:0] {
    AT_ADD = 4'd0,
    AT_CLR = 4'd1,
    AT_EOR = 4'd2,
    AT_SET = 4'd3,
    AT_SMAX = 4'd4,
    AT_SMIN = 4'd5,
    AT_UMAX = 4'd6,
    AT_UMIN = 4'd7,
    AT_SWAP = 4'd8,
    AT_CAS = 4'd9
  } atomic_op_e;

  localparam int AT_OPS = 10;

  // Size as the log2 of its bytes; other codes are malformed
  localparam logic [1:0] AT_SIZE_4 = 2'd2;
  localparam logic [1:0] AT_SIZE_8 = 2'd3;

  // Atomic's fields in data[139:0] of its beat. Bits 255:140 are sent as
  // zero and ignored. At size 4 only the low halves of operand and compare
  // are used.
  typedef struct packed {
    atomic_op_e op;
    logic [1:0] size;
    logic [LINE_OFFSET_BITS-1:0] offset;
    logic [63:0] compare;
    logic [63:0] operand;
  } atomic_t;

  localparam int AT_FIELD_WIDTH = $bits(atomic_t);

  // Operand store of a bank
  localparam int AT_SLOTS = 8;
  localparam int AT_SLOT_WIDTH = 3;

  // Core response channel towards the L2
  typedef enum logic [2:0] {
    RSPUP_COMP_ACK = 3'd0,
    RSPUP_SNP_RESP_I = 3'd1,
    RSPUP_SNP_RESP_S = 3'd2,
    RSPUP_SNP_RESP_DATA_I = 3'd3,
    RSPUP_SNP_RESP_DATA_S = 3'd4
  } rspup_op_e;

  typedef struct packed {
    rspup_op_e op;
    l2_txn_t l2_txn;
    beat_t data;
  } rspup_msg_t;

  // Forward channel towards a core
  typedef enum logic [1:0] {
    FWD_SNP_SHARED = 2'd0,
    FWD_SNP_INV = 2'd1,
    FWD_STASH_HINT = 2'd2
  } fwd_op_e;

  typedef struct packed {
    fwd_op_e op;
    line_addr_t addr;
    l2_txn_t l2_txn;
  } fwd_msg_t;

  // Response channel towards a core
  typedef enum logic [2:0] {
    RSPDN_DATA_S = 3'd0,
    RSPDN_DATA_E = 3'd1,
    RSPDN_DATA_M = 3'd2,
    RSPDN_GRANT_M = 3'd3,
    RSPDN_WB_ACK = 3'd4,
    RSPDN_ATOMIC_DATA = 3'd5
  } rspdn_op_e;

  typedef struct packed {
    rspdn_op_e op;
    core_txn_t txn;
    l2_txn_t l2_txn;
    logic err;
  } rspdn_hdr_t;

  typedef struct packed {
    rspdn_hdr_t hdr;
    beat_t data;
  } rspdn_msg_t;

  // Width of MNT_CTRL.OP
  localparam int MNT_OP_WIDTH = 3;

  // Operations that enter a bank through admission
  typedef enum logic [3:0] {
    OP_READ_SHARED = 4'd0,
    OP_READ_UNIQUE = 4'd1,
    OP_UPGRADE = 4'd2,
    OP_EVICT = 4'd3,
    OP_PUTM = 4'd4,
    OP_IO_READ = 4'd5,
    OP_IO_WRITE_FULL = 4'd6,
    OP_IO_WRITE_PART = 4'd7,
    OP_MNT_CLEAN = 4'd8,
    OP_MNT_INVAL = 4'd9,
    OP_MNT_FLUSH = 4'd10,
    OP_IO_STASH_FULL = 4'd11,
    OP_MNT_LOAD = 4'd12,
    OP_PREFETCH = 4'd13,
    OP_ATOMIC = 4'd14,
    OP_ATOMIC_BAD = 4'd15
  } bank_op_e;

  // Admission message. A set and way maintenance operation names its way in
  // way and its set in the set bits of addr.
  typedef struct packed {
    bank_op_e op;
    line_addr_t addr;
    core_txn_t txn;
    logic by_way;
    logic [WAY_ID_WIDTH-1:0] way;
  } adm_msg_t;

  // Prefetcher
  localparam int PF_STREAMS_PER_CORE = 2;
  localparam int PF_TRAIN_DEPTH = 4;
  localparam int PF_QUEUE_DEPTH = 4;
  localparam int PF_DEGREE_MAX = 4;
  localparam int PF_DISTANCE_MAX = 32;
  localparam int PF_DISTANCE_WIDTH = 6;
  localparam int PF_WINDOW_FILLS = 256;
  localparam int PF_WINDOW_LOW = 64;
  localparam int PF_WINDOW_HIGH = 192;
  localparam int PF_FREE_AFTER = 4;
  localparam int PF_LOAD_CYCLES = 16;
  localparam int PF_LOAD_LIMIT = 8;

  // PF_CTRLp as written
  typedef struct packed {
    logic [PF_DISTANCE_WIDTH-1:0] distance;
    logic [2:0] degree;
    logic adapt;
    logic en;
  } pf_ctrl_t;

  // Prefetch queue entry of a bank
  typedef struct packed {
    line_addr_t addr;
    part_t part;
  } pf_req_t;

  // Training and counting event from a bank's commit stage. A miss names the
  // requester's partition, a first use the line's tag and a fill the
  // prefetch's partition.
  typedef enum logic [1:0] {
    PF_EV_MISS = 2'd0,
    PF_EV_USE = 2'd1,
    PF_EV_FILL = 2'd2
  } pf_event_e;

  typedef struct packed {
    pf_event_e kind;
    line_addr_t addr;
    logic [CORE_ID_WIDTH-1:0] core;
    part_t part;
  } pf_event_t;

  // Directory state per way
  typedef enum logic [1:0] {
    DIR_I = 2'd0,
    DIR_S = 2'd1,
    DIR_X = 2'd2
  } dir_state_e;

  // L2 line state per way; valid low with dirty high marks a retired way
  typedef struct packed {
    logic valid;
    logic dirty;
    dir_state_e dir;
  } way_state_t;

  // Data command from the decision stage to the data array
  typedef enum logic [3:0] {
    DC_READ_RSP = 4'd0,
    DC_READ_WB = 4'd1,
    DC_FILL = 4'd2,
    DC_WRITE = 4'd3,
    DC_LB_RSP = 4'd4,
    DC_LB_WB = 4'd5,
    DC_READ_IO = 4'd6,
    DC_LB_IO = 4'd7,
    DC_WRITE_IO = 4'd8,
    DC_IO_WRITE = 4'd9,
    DC_IO_WB = 4'd10,
    DC_MERGE = 4'd11,
    DC_MERGE_LB = 4'd12,
    DC_COPY = 4'd13,
    DC_ATOMIC = 4'd14,
    DC_ATOMIC_LB = 4'd15
  } data_cmd_e;

  typedef struct packed {
    data_cmd_e kind;
    trk_id_t entry;
    logic [MAX_SET_BITS-1:0] set;
    logic [WAY_ID_WIDTH-1:0] way;
    logic [WAY_ID_WIDTH-1:0] src_way;
    logic rsp_en;
    logic [RSP_SLOT_WIDTH-1:0] rsp_slot;
    logic [WB_SLOT_WIDTH-1:0] wb_slot;
    line_addr_t addr;
    logic io_err;
    logic clean_base;
    logic [AT_SLOT_WIDTH-1:0] at_slot;
  } data_cmd_t;

  // Error and event reports from a bank to the control block
  typedef enum logic [2:0] {
    ERR_TAG_CORR = 3'd0,
    ERR_TAG_FATAL = 3'd1,
    ERR_DATA_CORR = 3'd2,
    ERR_DATA_UNCORR = 3'd3,
    ERR_MEM_READ = 3'd4,
    ERR_MEM_WRITE = 3'd5,
    ERR_PROTOCOL = 3'd6,
    ERR_TRK_TIMEOUT = 3'd7
  } err_kind_e;

  typedef struct packed {
    err_kind_e kind;
    line_addr_t addr;
    logic [15:0] info;
  } err_evt_t;

  // I/O port and its bank interface
  localparam int IO_WD_LATENCY = 2;
  localparam int BEAT_STRB_WIDTH = BEAT_WIDTH / 8;
  localparam int LINE_BYTES = LINE_WIDTH / 8;
  localparam int IO_BURST_WIDTH = 4;
  localparam int IO_RD_LINES = 8;
  localparam int IO_RD_SLOT_WIDTH = 3;
  localparam int IO_WR_LINES = 4;
  localparam int IO_WR_SLOT_WIDTH = 2;
  localparam int IO_OPS_WIDTH = 7;

  typedef logic [BEAT_STRB_WIDTH-1:0] beat_strb_t;
  typedef logic [PA_WIDTH-1:0] pa_t;

  // Accepted I/O burst, with its size clamped to the bus and an illegal WRAP
  // length walked as INCR, so both sides of the port split it alike
  typedef struct packed {
    logic [IO_ID_WIDTH-1:0]  id;
    pa_t                     addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [IO_OPS_WIDTH-1:0] ops;
    logic [1:0]              wrap_lines;
  } io_burst_t;

  // The helpers below take whole bursts and addresses and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Decode an AXI burst into the port's form
  function automatic io_burst_t io_burst_decode(
      logic [IO_ID_WIDTH-1:0] id, pa_t addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    io_burst_t result;
    pa_t step;
    pa_t bytes;
    pa_t last_byte;
    logic wrap_legal;

    result.id = id;
    result.addr = addr;
    result.len = len;
    result.size = (size > 3'd4) ? 3'd4 : size;
    wrap_legal = len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15;
    result.burst = (burst == AXI_BURST_WRAP && !wrap_legal) ? AXI_BURST_INCR : burst;

    step = pa_t'(1) << result.size;
    bytes = (pa_t'(len) + 1'b1) << result.size;
    last_byte = (addr & ~(step - 1'b1)) + bytes - 1'b1;
    result.wrap_lines = '0;
    result.ops = '0;
    if (result.burst == AXI_BURST_INCR) begin
      result.ops = IO_OPS_WIDTH'(last_byte[PA_WIDTH-1:LINE_OFFSET_BITS] -
                                 addr[PA_WIDTH-1:LINE_OFFSET_BITS] + 1'b1);
    end else if (result.burst == AXI_BURST_WRAP) begin
      if (bytes <= pa_t'(LINE_BYTES)) begin
        result.ops = IO_OPS_WIDTH'(1);
      end else begin
        result.wrap_lines = 2'(bytes[PA_WIDTH-1:LINE_OFFSET_BITS] - 1'b1);
        result.ops = IO_OPS_WIDTH'(bytes[PA_WIDTH-1:LINE_OFFSET_BITS]) +
            IO_OPS_WIDTH'(addr[LINE_OFFSET_BITS-1:0] != '0);
      end
    end
    return result;
  endfunction

  // Step to the address of the next beat
  function automatic pa_t io_next_addr(io_burst_t burst, pa_t addr);
    pa_t step;
    pa_t aligned;
    pa_t wrap_mask;
    step = pa_t'(1) << burst.size;
    aligned = addr & ~(step - 1'b1);
    wrap_mask = ((pa_t'(burst.len) + 1'b1) << burst.size) - 1'b1;
    case (burst.burst)
      AXI_BURST_INCR: io_next_addr = aligned + step;
      AXI_BURST_WRAP: io_next_addr = (addr & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default: io_next_addr = addr;
    endcase
  endfunction

  // Tell whether the walk leaves the line after the beat at addr
  function automatic logic io_line_end(io_burst_t burst, pa_t addr);
    logic [LINE_OFFSET_BITS-1:0] last_byte;
    last_byte = addr[LINE_OFFSET_BITS-1:0] | ((LINE_OFFSET_BITS'(1) << burst.size) - 1'b1);
    io_line_end = last_byte == '1 && (burst.burst == AXI_BURST_INCR ||
                                      (burst.burst == AXI_BURST_WRAP && burst.wrap_lines != '0));
  endfunction

  // Step to the line of the next line operation
  function automatic line_addr_t io_next_line(logic [1:0] wrap_lines, line_addr_t line);
    logic [1:0] low;
    low = line[1:0] + 2'd1;
    io_next_line = line + 1'b1;
    if (wrap_lines != '0) begin
      io_next_line = {line[LINE_ADDR_WIDTH-1:2], (low & wrap_lines) | (line[1:0] & ~wrap_lines)};
    end
  endfunction

  // Byte lanes of one beat
  function automatic logic [IO_STRB_WIDTH-1:0] io_lane_mask(io_burst_t burst, pa_t addr);
    logic [4:0] first;
    logic [4:0] limit;
    first = {1'b0, addr[3:0]};
    limit = ({1'b0, addr[3:0]} & ~((5'd1 << burst.size) - 5'd1)) + (5'd1 << burst.size);
    for (int lane = 0; lane < IO_STRB_WIDTH; lane++) begin
      io_lane_mask[lane] = 5'(lane) >= first && 5'(lane) < limit;
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Add to a saturating event counter, clearing it first on a write
  function automatic logic [APB_DATA_WIDTH-1:0] count_saturate(
      logic [APB_DATA_WIDTH-1:0] count, logic clear, logic [APB_DATA_WIDTH-1:0] add);
    logic [APB_DATA_WIDTH:0] sum;
    sum = {1'b0, clear ? '0 : count} + {1'b0, add};
    return sum[APB_DATA_WIDTH] ? '1 : sum[APB_DATA_WIDTH-1:0];
  endfunction

endpackage
