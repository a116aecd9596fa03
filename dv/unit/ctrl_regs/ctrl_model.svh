// Register model of the control block

typedef logic [31:0] word_t;

// Status bits of the error kinds
localparam int K_TAG_CORR = int'(ERR_TAG_CORR);
localparam int K_TAG_FATAL = int'(ERR_TAG_FATAL);
localparam int K_DATA_CORR = int'(ERR_DATA_CORR);
localparam int K_DATA_UNCORR = int'(ERR_DATA_UNCORR);
localparam int K_MEM_READ = int'(ERR_MEM_READ);
localparam int K_MEM_WRITE = int'(ERR_MEM_WRITE);
localparam int K_PROTOCOL = int'(ERR_PROTOCOL);
localparam int K_TRK_TIMEOUT = int'(ERR_TRK_TIMEOUT);
typedef logic [LINE_ADDR_WIDTH-1:0] line_t;

// Error event as a source reports it
typedef struct {
  err_kind_e   kind;
  line_t       addr;
  logic [15:0] info;
} event_t;

class ctrl_model;
  int            sets;

  // Configuration
  logic   [ 2:0] core_part       [NUM_CORES];
  logic   [ 2:0] io_part;
  word_t         trk_timeout;
  logic   [15:0] way_mask        [NUM_PARTS];
  logic   [ 4:0] slot_quota      [NUM_PARTS];
  logic          bw_unlimited    [NUM_PARTS];
  logic   [15:0] bw_rate         [NUM_PARTS];
  logic   [15:0] bw_burst        [NUM_PARTS];
  logic   [ 7:0] stash_ctrl;
  logic   [15:0] way_lock;

  // Prefetching
  logic          pf_en           [NUM_PARTS];
  logic          pf_adapt        [NUM_PARTS];
  logic   [ 2:0] pf_degree       [NUM_PARTS];
  logic   [ 5:0] pf_distance     [NUM_PARTS];
  logic   [ 5:0] cur_distance    [NUM_PARTS];
  word_t         pf_fills        [NUM_PARTS];
  word_t         pf_useful       [NUM_PARTS];
  int            pf_writes       [NUM_PARTS];

  // Interrupts and logs
  logic   [ 8:0] irq_status;
  logic   [ 8:0] irq_enable;
  logic   [ 8:0] overflow;
  word_t         tag_corr_count;
  word_t         data_corr_count;
  event_t        log_cand        [        8] [$];

  // Maintenance
  logic   [ 2:0] mnt_op;
  logic   [ 1:0] mnt_range;
  logic   [ 2:0] mnt_part;
  line_t         mnt_start_addr;
  line_t         mnt_end_addr;
  logic   [ 8:0] set_first;
  logic   [ 8:0] set_last;
  logic   [ 3:0] way_first;
  logic   [ 3:0] way_last;
  logic   [ 3:0] banks;
  logic   [15:0] interval;
  logic          busy;
  logic          done;
  logic          load_short;
  word_t         count;
  bit            started;

  // Counters and status inputs
  longint        occupancy       [NUM_PARTS];
  word_t         miss            [NUM_PARTS];
  logic   [ 3:0] init_done;
  word_t         stash_sent;
  word_t         stash_dropped;
  word_t         lock_replaced;

  function new(int sets);
    this.sets = sets;
    foreach (cur_distance[p]) cur_distance[p] = '0;
    reset();
  endfunction

  function void reset();
    foreach (core_part[c]) core_part[c] = '0;
    io_part     = '0;
    trk_timeout = '0;
    stash_ctrl  = '0;
    way_lock    = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      way_mask[p]     = 16'hFFFF;
      slot_quota[p]   = 5'd16;
      bw_unlimited[p] = 1'b1;
      bw_rate[p]      = '0;
      bw_burst[p]     = 16'd64;
      occupancy[p]    = 0;
      miss[p]         = '0;
      pf_en[p]        = 1'b0;
      pf_adapt[p]     = 1'b0;
      pf_degree[p]    = '0;
      pf_distance[p]  = '0;
      pf_fills[p]     = '0;
      pf_useful[p]    = '0;
      pf_writes[p]    = 0;
    end
    irq_status      = '0;
    irq_enable      = '0;
    overflow        = '0;
    tag_corr_count  = '0;
    data_corr_count = '0;
    for (int k = 0; k < 8; k++) begin
      log_cand[k].delete();
      log_cand[k].push_back('{kind: err_kind_e'(k), addr: '0, info: '0});
    end
    mnt_op         = '0;
    mnt_range      = '0;
    mnt_part       = '0;
    mnt_start_addr = '0;
    mnt_end_addr   = '0;
    set_first      = '0;
    set_last       = '0;
    way_first      = '0;
    way_last       = '0;
    banks          = '0;
    interval       = 16'd1;
    busy           = 1'b0;
    done           = 1'b0;
    load_short     = 1'b0;
    count          = '0;
    started        = 1'b0;
    init_done      = '0;
    stash_sent     = '0;
    stash_dropped  = '0;
    lock_replaced  = '0;
  endfunction

  function bit irq();
    return (irq_status & irq_enable) != '0;
  endfunction

  // Register view of one logged event
  static function word_t log_word(int kind, event_t evt, bit high);
    case (kind)
      K_TAG_FATAL: return {2'b0, evt.info[14:13], 3'b0, evt.info[12:4], 12'b0, evt.info[3:0]};
      K_PROTOCOL:
      return {
        18'b0, evt.info[13:12], 1'b0, evt.info[10:8], 2'b0, evt.info[5:4], 1'b0, evt.info[2:0]
      };
      K_TRK_TIMEOUT: return {22'b0, evt.info[6:5], 3'b0, evt.info[4:0]};
      default: return high ? {24'b0, evt.addr[33:26]} : {evt.addr[25:0], 6'b0};
    endcase
  endfunction

  static function word_t timeout_addr_word(event_t evt, bit high);
    return high ? {24'b0, evt.addr[33:26]} : {evt.addr[25:0], 6'b0};
  endfunction

  // Apply the events of one cycle
  function void events(event_t evts[$]);
    for (int k = 0; k < 8; k++) begin
      event_t same[$];
      foreach (evts[i]) if (evts[i].kind == err_kind_e'(k)) same.push_back(evts[i]);
      if (same.size() == 0) continue;
      if (k == K_TAG_CORR) begin
        tag_corr_count = saturate(tag_corr_count, same.size());
      end
      if (k == K_DATA_CORR) begin
        data_corr_count = saturate(data_corr_count, same.size());
      end
      if (k != K_TAG_CORR) begin
        if (!irq_status[k]) begin
          log_cand[k] = same;
          if (same.size() > 1) overflow[k] = 1'b1;
        end else begin
          overflow[k] = 1'b1;
        end
      end
      irq_status[k] = 1'b1;
    end
  endfunction

  static function word_t saturate(word_t value, int add);
    longint sum;
    sum = longint'(value) + longint'(add);
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : word_t'(sum);
  endfunction

  // Count the stash hints of one cycle, sent and dropped over all banks
  function void stash_events(int sent, int dropped);
    stash_sent    = saturate(stash_sent, sent);
    stash_dropped = saturate(stash_dropped, dropped);
  endfunction

  // Count the lines displaced from locked ways in one cycle
  function void lock_events(int replaced);
    lock_replaced = saturate(lock_replaced, replaced);
  endfunction

  // Count the prefetch fills and first uses of one cycle by partition
  function void pf_events(int fills[NUM_PARTS], int uses[NUM_PARTS]);
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_fills[p]  = saturate(pf_fills[p], fills[p]);
      pf_useful[p] = saturate(pf_useful[p], uses[p]);
    end
  endfunction

  // A PF_CTRL write with EN set needs DEGREE 1 to 4 and DISTANCE 1 to 32
  static function bit pf_ctrl_refused(word_t data);
    if (!data[0]) return 0;
    return data[6:4] == 0 || data[6:4] > 4 || data[13:8] == 0 || data[13:8] > 32;
  endfunction

  function word_t pf_ctrl_word(int p);
    return {10'b0, cur_distance[p], 2'b0, pf_distance[p], 1'b0, pf_degree[p], 2'b0, pf_adapt[p],
            pf_en[p]};
  endfunction

  // A lock write is refused when any partition, used or not, would have no
  // unlocked way left
  function bit lock_starves(logic [15:0] lock);
    for (int p = 0; p < NUM_PARTS; p++) if ((way_mask[p] & ~lock) == 0) return 1;
    return 0;
  endfunction

  function void mnt_done();
    busy          = 1'b0;
    done          = 1'b1;
    irq_status[8] = 1'b1;
  endfunction

  // Index of a per-partition register, or -1
  static function int part_index(logic [11:0] addr, logic [11:0] base);
    if (addr >= base && addr < base + 12'h20) return int'(addr[4:2]);
    return -1;
  endfunction

  function bit mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word inside {12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028,
                     12'h02C, 12'h030})
      return 1;
    if (word >= 12'h100 && word < 12'h1A0) return 1;
    if (word >= 12'h200 && word <= 12'h224) return 1;
    if (word >= 12'h300 && word <= 12'h348) return 1;
    if (word >= 12'h360 && word < 12'h3A0) return 1;
    if (word >= 12'h400 && word <= 12'h43C) return 1;
    return 0;
  endfunction

  function bit start_refused(word_t data);
    logic [2:0] op;
    logic [1:0] range;
    op    = data[2:0];
    range = data[5:4];
    if (op == 0 || op > 4 || range == 3) return 1;
    if (op == 4 && range != 0) return 1;
    if (range == 0 && mnt_end_addr < mnt_start_addr) return 1;
    if (range == 1) begin
      if (set_last < set_first || way_last < way_first) return 1;
      if (int'(set_first) >= sets || int'(set_last) >= sets) return 1;
      if (banks == 0) return 1;
    end
    return 0;
  endfunction

  // Predict a write; returns the expected PSLVERR
  function bit write(logic [11:0] addr, word_t data, logic [3:0] strb);
    int p;
    if (!mapped(addr) || addr[1:0] != 0 || strb != 4'hF) return 1;
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h220, 12'h224: return 1;
      12'h010: begin
        irq_status &= ~data[8:0];
        overflow &= ~data[8:0];
        return 0;
      end
      12'h014: begin
        irq_enable = data[8:0];
        return 0;
      end
      12'h020: begin
        for (int c = 0; c < NUM_CORES; c++) core_part[c] = data[4*c+:3];
        return 0;
      end
      12'h024: begin
        io_part = data[2:0];
        return 0;
      end
      12'h028: begin
        trk_timeout = data;
        return 0;
      end
      12'h02C: begin
        stash_ctrl = data[7:0];
        return 0;
      end
      12'h030: begin
        if (lock_starves(data[15:0])) return 1;
        way_lock = data[15:0];
        return 0;
      end
      12'h348: begin
        lock_replaced = '0;
        return 0;
      end
      12'h340: begin
        stash_sent = '0;
        return 0;
      end
      12'h344: begin
        stash_dropped = '0;
        return 0;
      end
      12'h200: begin
        if (busy) return 1;
        if (data[31] && start_refused(data)) return 1;
        mnt_op    = data[2:0];
        mnt_range = data[5:4];
        mnt_part  = data[10:8];
        if (data[31]) begin
          busy       = 1'b1;
          done       = 1'b0;
          load_short = 1'b0;
          count   = '0;
          started = 1'b1;
        end
        return 0;
      end
      12'h204, 12'h208, 12'h20C, 12'h210, 12'h214, 12'h218: begin
        if (busy) return 1;
        case (addr)
          12'h204: mnt_start_addr[25:0] = data[31:6];
          12'h208: mnt_start_addr[33:26] = data[7:0];
          12'h20C: mnt_end_addr[25:0] = data[31:6];
          12'h210: mnt_end_addr[33:26] = data[7:0];
          12'h214: begin
            set_first = data[8:0];
            set_last  = data[24:16];
          end
          default: begin
            way_first = data[3:0];
            way_last  = data[11:8];
            banks     = data[19:16];
          end
        endcase
        return 0;
      end
      12'h21C: begin
        interval = data[15:0];
        return 0;
      end
      12'h400: begin
        tag_corr_count = '0;
        return 0;
      end
      12'h404: begin
        data_corr_count = '0;
        return 0;
      end
      default:                                     ;
    endcase
    if (addr >= 12'h408) return 1;
    p = part_index(addr, 12'h100);
    if (p >= 0) begin
      if ((data[15:0] & ~way_lock) == 0) return 1;
      way_mask[p] = data[15:0];
      return 0;
    end
    p = part_index(addr, 12'h120);
    if (p >= 0) begin
      if (data[4:0] > 16) return 1;
      slot_quota[p] = data[4:0];
      return 0;
    end
    p = part_index(addr, 12'h140);
    if (p >= 0) begin
      if (!data[31] && data[15:0] == 0) return 1;
      bw_unlimited[p] = data[31];
      bw_rate[p]      = data[15:0];
      return 0;
    end
    p = part_index(addr, 12'h160);
    if (p >= 0) begin
      if (data[15:0] == 0) return 1;
      bw_burst[p] = data[15:0];
      return 0;
    end
    p = part_index(addr, 12'h180);
    if (p >= 0) begin
      if (pf_ctrl_refused(data)) return 1;
      pf_en[p]       = data[0];
      pf_adapt[p]    = data[1];
      pf_degree[p]   = data[6:4];
      pf_distance[p] = data[13:8];
      cur_distance[p] = data[13:8];
      pf_writes[p]++;
      return 0;
    end
    if (part_index(addr, 12'h300) >= 0) return 1;
    p = part_index(addr, 12'h320);
    if (p >= 0) begin
      miss[p] = '0;
      return 0;
    end
    p = part_index(addr, 12'h360);
    if (p >= 0) begin
      pf_fills[p] = '0;
      return 0;
    end
    p = part_index(addr, 12'h380);
    if (p >= 0) begin
      pf_useful[p] = '0;
      return 0;
    end
    return 1;
  endfunction

  // Check a read against the model; returns an empty string when it matches
  function string read(logic [11:0] addr, word_t got, bit got_err);
    word_t exp;
    int p;
    if (!mapped(addr) || addr[1:0] != 0) begin
      if (!got_err || got != 0)
        return $sformatf("expected PSLVERR and zero, got %0b/%h", got_err, got);
      return "";
    end
    if (got_err) return "unexpected PSLVERR";

    // Logs may hold any of the events that arrived together
    if (addr >= 12'h408 && addr <= 12'h438) begin
      int kind;
      bit high;
      bit timeout_addr;
      event_t keep[$];
      timeout_addr = 0;
      high = 0;
      case (addr)
        12'h408: kind = K_DATA_CORR;
        12'h40C: begin
          kind = K_DATA_CORR;
          high = 1;
        end
        12'h410: kind = K_DATA_UNCORR;
        12'h414: begin
          kind = K_DATA_UNCORR;
          high = 1;
        end
        12'h418: kind = K_TAG_FATAL;
        12'h41C: kind = K_MEM_READ;
        12'h420: begin
          kind = K_MEM_READ;
          high = 1;
        end
        12'h424: kind = K_MEM_WRITE;
        12'h428: begin
          kind = K_MEM_WRITE;
          high = 1;
        end
        12'h42C: kind = K_PROTOCOL;
        12'h430: kind = K_TRK_TIMEOUT;
        12'h434: begin
          kind = K_TRK_TIMEOUT;
          timeout_addr = 1;
        end
        default: begin
          kind = K_TRK_TIMEOUT;
          timeout_addr = 1;
          high = 1;
        end
      endcase
      for (int i = 0; i < log_cand[kind].size(); i++) begin
        word_t view;
        view = timeout_addr ? timeout_addr_word(log_cand[kind][i], high) :
            log_word(kind, log_cand[kind][i], high);
        if (view == got) keep.push_back(log_cand[kind][i]);
      end
      if (keep.size() == 0) begin
        return $sformatf("log of kind %0d: got %h, matches none of %0d events", kind, got,
                         log_cand[kind].size());
      end
      log_cand[kind] = keep;
      return "";
    end

    exp = '0;
    case (addr)
      12'h000: exp = 32'h4757_0005;
      12'h004: exp = {8'd4, 8'd16, 16'(sets)};
      12'h008: exp = {24'b0, init_done, 3'b0, &init_done};
      12'h010: exp = 32'(irq_status);
      12'h014: exp = 32'(irq_enable);
      12'h020: for (int c = 0; c < NUM_CORES; c++) exp[4*c+:3] = core_part[c];
      12'h024: exp = 32'(io_part);
      12'h028: exp = trk_timeout;
      12'h02C: exp = 32'(stash_ctrl);
      12'h030: exp = 32'(way_lock);
      12'h200: exp = {21'b0, mnt_part, 2'b0, mnt_range, 1'b0, mnt_op};
      12'h204: exp = {mnt_start_addr[25:0], 6'b0};
      12'h208: exp = {24'b0, mnt_start_addr[33:26]};
      12'h20C: exp = {mnt_end_addr[25:0], 6'b0};
      12'h210: exp = {24'b0, mnt_end_addr[33:26]};
      12'h214: exp = {7'b0, set_last, 7'b0, set_first};
      12'h218: exp = {12'b0, banks, 4'b0, way_last, 4'b0, way_first};
      12'h21C: exp = {16'b0, interval};
      12'h220: exp = {29'b0, load_short, done, busy};
      12'h224: exp = count;
      12'h340: exp = stash_sent;
      12'h344: exp = stash_dropped;
      12'h348: exp = lock_replaced;
      12'h400: exp = tag_corr_count;
      12'h404: exp = data_corr_count;
      12'h43C: exp = 32'(overflow);
      default: begin
        p = int'(addr[4:2]);
        case (addr[11:5])
          7'h08:   exp = 32'(way_mask[p]);
          7'h09:   exp = 32'(slot_quota[p]);
          7'h0A:   exp = {bw_unlimited[p], 15'b0, bw_rate[p]};
          7'h0B:   exp = 32'(bw_burst[p]);
          7'h0C:   exp = pf_ctrl_word(p);
          7'h18:   exp = word_t'(occupancy[p]);
          7'h19:   exp = miss[p];
          7'h1B:   exp = pf_fills[p];
          7'h1C:   exp = pf_useful[p];
          default: ;
        endcase
      end
    endcase
    if (got !== exp) return $sformatf("expected %h, got %h", exp, got);
    return "";
  endfunction
endclass
