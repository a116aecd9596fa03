// Transaction tracker unit test

module tb;

  import gw_pkg::*;
  import gw_bank_pkg::*;

  localparam int BANK = 0;
  localparam int N = TRK_ENTRIES;
  localparam int SRC = ADM_SOURCES;
  localparam int NSETS = 2;
  localparam int NTAGS = 6;
  localparam int NLINES = NSETS * NTAGS;
  localparam int VIC_WAYS = 4;
  localparam int TRAFFIC_CYCLES = 24000;
  localparam int DRAIN_CYCLES = 10000;
  localparam int FREE_CHECK = 4000;
  localparam int WAKE_CHECK = 600;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int TIMEOUT_CYCLES = 150;
  localparam int TIMEOUT_LOWER_CYCLES = 100;
  localparam int TIMEOUT_LOG_BOUND = 64;
  // The bank's error merge takes a timeout report at least once in four
  // cycles, which stretches the bound by that factor
  localparam int REPORT_SLOWDOWN = 4;
  localparam int SLOW_LOG_BOUND = REPORT_SLOWDOWN * TIMEOUT_LOG_BOUND;
  localparam int TIMEOUT_OFF_GRACE = 3;
  localparam int FREE_LAG = 8;
  localparam int TOKEN_WAIT_SLACK = 4;
  localparam int MNT_DONE_SLACK = 8;
  localparam int PF = ADM_SRC_PF;

  // Entry phases of the reference model
  typedef enum int {
    M_FREE,
    M_QUEUED,
    M_FLIGHT,
    M_SNOOP,
    M_MISS,
    M_ACK,
    M_DONE
  } mphase_e;

  // Waits after a pass that did not commit
  typedef enum int {
    W_NONE,
    W_TOKEN,
    W_SET,
    W_RSP,
    W_WB,
    W_REPLAY,
    W_LINK
  } mwait_e;

  logic clk;
  logic rst_n;
  logic init_done;

  part_t [NUM_CORES-1:0] core_part;
  part_t io_part;
  logic [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] slot_quota;
  logic [31:0] trk_timeout;

  logic [NUM_CORES-1:0] adm_core_valid;
  adm_msg_t [NUM_CORES-1:0] adm_core;
  logic [NUM_CORES-1:0] adm_core_grant;
  logic adm_io_valid;
  adm_msg_t adm_io;
  logic adm_io_grant;
  logic adm_maint_valid;
  adm_msg_t adm_maint;
  logic adm_maint_grant;
  logic adm_pf_valid;
  pf_req_t adm_pf;
  logic adm_pf_take;
  trk_id_t adm_entry;

  logic at_free;
  logic [AT_SLOT_WIDTH-1:0] at_slot;
  logic at_alloc;
  logic trk_free_valid;
  trk_id_t trk_free_entry;

  logic putm_take;
  trk_id_t putm_entry;
  logic putm_beat;
  logic fill_take;
  trk_id_t fill_entry;
  logic fill_beat;
  logic fill_err;

  logic rspup_valid;
  logic [CORE_ID_WIDTH-1:0] rspup_core;
  rspup_msg_t rspup;
  logic rspup_beat;
  logic rspup_ready;

  logic lb_snp_valid;
  trk_id_t lb_snp_entry;
  logic lb_snp_beat;
  beat_t lb_snp_data;
  logic lb_snp_ready;

  logic snp_wbd_valid;
  logic [WB_SLOT_WIDTH-1:0] snp_wbd_slot;
  logic snp_wbd_beat;
  beat_t snp_wbd_data;
  logic wbd_busy;

  logic fwd_valid;
  logic [CORE_ID_WIDTH-1:0] fwd_core;
  fwd_msg_t fwd;
  logic fwd_ready;

  logic nodata_valid;
  logic [CORE_ID_WIDTH-1:0] nodata_core;
  rspdn_hdr_t nodata_hdr;
  logic nodata_ready;

  logic wb_commit_valid;
  logic [WB_SLOT_WIDTH-1:0] wb_commit_slot;
  logic wb_commit_drop;
  line_addr_t wb_commit_addr;
  part_t wb_commit_part;
  logic wb_commit_paid;

  logic done_valid;
  trk_id_t done_entry;
  data_cmd_e done_kind;
  logic done_err;

  logic [NUM_PARTS-1:0] tok_avail;
  logic [NUM_CORES-1:0] rsp_slot_avail;
  logic wb_slot_avail;

  logic issue_valid;
  issue_t issue;
  logic issue_take;
  logic issue_ready;

  logic [MAX_SET_BITS-1:0] busy_set;
  trk_id_t busy_entry;
  way_mask_t busy_mask;

  logic res_valid;
  result_t res;
  logic [N-1:0] stolen;

  logic release_valid;
  logic [MAX_SET_BITS-1:0] release_set;

  logic [NUM_PARTS-1:0] tok_wait;
  logic mnt_done;
  logic mnt_short;
  part_t mnt_part;
  logic io_done_valid;
  trk_id_t io_done_entry;
  logic io_done_err;

  logic err_valid;
  err_evt_t err;
  logic report_valid;
  err_evt_t report;
  logic report_ready;
  logic report_slow;
  int report_slow_end;

  gw_tracker #(
      .BANK_ID(BANK),
      .FREE_BOUND(FREE_CHECK)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_init_done(init_done),
      .i_core_part(core_part),
      .i_io_part(io_part),
      .i_mnt_part(mnt_part),
      .i_slot_quota(slot_quota),
      .i_trk_timeout(trk_timeout),
      .i_adm_core_valid(adm_core_valid),
      .i_adm_core(adm_core),
      .o_adm_core_grant(adm_core_grant),
      .i_adm_io_valid(adm_io_valid),
      .i_adm_io(adm_io),
      .o_adm_io_grant(adm_io_grant),
      .i_adm_maint_valid(adm_maint_valid),
      .i_adm_maint(adm_maint),
      .o_adm_maint_grant(adm_maint_grant),
      .i_adm_pf_valid(adm_pf_valid),
      .i_adm_pf(adm_pf),
      .o_adm_pf_take(adm_pf_take),
      .o_adm_entry(adm_entry),
      .i_at_free(at_free),
      .i_at_slot(at_slot),
      .i_at_ready('1),
      .o_at_alloc(at_alloc),
      .o_free_valid(trk_free_valid),
      .o_free_entry(trk_free_entry),
      .i_putm_take(putm_take),
      .i_putm_entry(putm_entry),
      .i_putm_beat(putm_beat),
      .i_fill_take(fill_take),
      .i_fill_entry(fill_entry),
      .i_fill_beat(fill_beat),
      .i_fill_err(fill_err),
      .i_rspup_valid(rspup_valid),
      .i_rspup_core(rspup_core),
      .i_rspup(rspup),
      .i_rspup_beat(rspup_beat),
      .o_rspup_ready(rspup_ready),
      .o_lb_snp_valid(lb_snp_valid),
      .o_lb_snp_entry(lb_snp_entry),
      .o_lb_snp_beat(lb_snp_beat),
      .o_lb_snp_data(lb_snp_data),
      .i_lb_snp_ready(lb_snp_ready),
      .o_snp_wbd_valid(snp_wbd_valid),
      .o_snp_wbd_slot(snp_wbd_slot),
      .o_snp_wbd_beat(snp_wbd_beat),
      .o_snp_wbd_data(snp_wbd_data),
      .i_wbd_busy(wbd_busy),
      .o_fwd_valid(fwd_valid),
      .o_fwd_core(fwd_core),
      .o_fwd(fwd),
      .i_fwd_ready(fwd_ready),
      .o_nodata_valid(nodata_valid),
      .o_nodata_core(nodata_core),
      .o_nodata_hdr(nodata_hdr),
      .i_nodata_ready(nodata_ready),
      .o_wb_commit_valid(wb_commit_valid),
      .o_wb_commit_slot(wb_commit_slot),
      .o_wb_commit_drop(wb_commit_drop),
      .o_wb_commit_addr(wb_commit_addr),
      .o_wb_commit_part(wb_commit_part),
      .o_wb_commit_paid(wb_commit_paid),
      .i_done_valid(done_valid),
      .i_done_entry(done_entry),
      .i_done_kind(done_kind),
      .i_done_err(done_err),
      .i_tok_avail(tok_avail),
      .i_rsp_slot_avail(rsp_slot_avail),
      .i_wb_slot_avail(wb_slot_avail),
      .o_issue_valid(issue_valid),
      .o_issue(issue),
      .i_issue_take(issue_take),
      .i_busy_set(busy_set),
      .i_busy_entry(busy_entry),
      .o_busy_mask(busy_mask),
      .i_res_valid(res_valid),
      .i_res(res),
      .o_stolen(stolen),
      .o_release_valid(release_valid),
      .o_release_set(release_set),
      .o_tok_wait(tok_wait),
      .o_mnt_done(mnt_done),
      .o_mnt_short(mnt_short),
      .o_io_done_valid(io_done_valid),
      .o_io_done_entry(io_done_entry),
      .o_io_done_err(io_done_err),
      .o_err_valid(err_valid),
      .o_err(err),
      .o_report_valid(report_valid),
      .o_report(report),
      .i_report_ready(report_ready)
  );

  // Assumed: the pipeline raises i_issue_take only in a cycle with
  // o_issue_valid, as a take rather than a ready
  assign issue_take = issue_ready & issue_valid;

  // ---------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------

  int cycle;
  int errors;
  int notes;

  // Sources: eight cores, I/O, maintenance
  logic src_valid[SRC];
  adm_msg_t src_msg[SRC];
  int src_since[SRC];
  int src_gap[SRC];
  logic src_adm_prev[SRC];
  logic src_adm_start[SRC];
  logic src_adm_start_prev[SRC];
  logic core_res_free_start[NUM_CORES];
  logic core_res_free_start_prev[NUM_CORES];
  int passed[SRC][SRC];
  int max_wait_grants;
  int grant_count[SRC];

  // Prefetch queue head, and the pass starts of the last cycles
  logic pf_valid;
  pf_req_t pf_head;
  int pf_gap;
  logic pass_start_hist[PF_LOAD_CYCLES];
  int line_busy_cycle[NLINES];

  // Entries
  mphase_e ph[N];
  mwait_e wt[N];
  int e_src[N];
  adm_msg_t e_msg[N];
  part_t e_part[N];
  int e_line[N];
  int e_alloc[N];
  int e_free_cycle[N];
  int e_log_cycle[N];
  logic e_timeout_seen[N];
  logic e_to_made[N];
  logic e_tok_seen[N];
  logic e_holds[N];
  logic e_displaced[N];
  logic e_stolen_seen[N];
  logic e_pf_cut[N];
  int e_conflict[N];
  pass_e e_pass[N];
  int e_wake_deadline[N];
  int e_wait_set[N];
  logic e_putm_beats[N][2];
  logic e_hit[N];
  int e_hit_way[N];

  logic e_claim[N];
  int e_claim_set[N];
  int e_claim_way[N];

  logic [NUM_CORES-1:0] e_fwd_exp[N];
  int e_snp_pend[N];
  fwd_op_e e_snp_op[N];
  logic e_snp_data[N];
  logic e_snp_kept[N];
  int e_lb_beats[N];
  int e_snp_line[N];

  logic e_vic[N];
  int e_vic_line[N];
  logic [NUM_CORES-1:0] e_rec_exp[N];
  int e_rec_pend[N];
  logic e_rec_data_ok[N];
  logic e_rec_data[N];
  int e_wbd_beats[N];
  logic e_vic_read_pend[N];
  logic e_vic_read[N];
  logic e_vic_wb[N];
  int e_wb_slot[N];
  part_t e_vic_part[N];
  logic e_commit_seen[N];
  logic e_refill[N];
  int e_fill_beats[N];
  logic e_fill_err[N];

  logic e_err_grant[N];
  int e_done_pend[N];
  int e_nodata_pend[N];
  rspdn_op_e e_nodata_op[N];
  logic e_ack_due[N];

  // Line holders: request line and victim line
  int holder_req[NLINES];
  int holder_vic[NLINES];

  // Cache contents of the victim ways, -1 when invalid or being filled
  int content[NSETS][VIC_WAYS];

  // Pipeline in flight: entry and due cycle, in issue order
  int pipe_entry[$];
  int pipe_due[$];
  pass_e pipe_pass[$];

  // Data array completions and memory refill beats
  int done_q_entry[$];
  int done_q_kind[$];
  int done_q_due[$];
  logic done_q_err[$];
  int fill_q_entry[$];
  int fill_q_due[$];
  logic fill_q_err[$];
  int putm_q_entry[$];

  // Core responses: kind 0 CompAck, 1 snoop answer, 2 stray response
  typedef struct {
    int core;
    int entry;
    rspup_op_e op;
    int due;
    beat_t d0;
    beat_t d1;
    logic recall;
  } rsp_t;
  rsp_t rsp_q[$];

  // Timeout logs owed: entry, allocation, address, deadline, and whether
  // another error in the window lifts the deadline. A log stays owed when its
  // entry frees, so an entry can have two.
  int to_entry[$];
  int to_alloc[$];
  line_addr_t to_addr[$];
  int to_due[$];
  logic to_slow[$];
  logic to_late[$];

  // Responses without data still owed: entry, core, txn, op
  int nd_entry[$];
  int nd_core[$];
  core_txn_t nd_txn[$];
  rspdn_op_e nd_op[$];
  int rsp_beat;
  logic rsp_held;
  beat_t lb_exp[N][2];
  beat_t wbd_exp[N][2];
  int stray_pending;
  int stray_sent_cycle;

  // Token waits per partition over the last cycles, with the token inputs
  logic tok_wait_hist[TOKEN_WAIT_SLACK+1][NUM_PARTS];
  logic tok_strict_hist[TOKEN_WAIT_SLACK+1][NUM_PARTS];
  logic tok_low_hist[TOKEN_WAIT_SLACK+1][NUM_PARTS];
  logic tok_wait_missed[NUM_PARTS];
  logic tok_wait_stray[NUM_PARTS];

  // Maintenance entries freed and not yet reported done
  int mnt_free_q[$];
  int io_free_q[$];
  int io_free_entry_q[$];

  // Way release expectations per set
  int release_due[NSETS];

  // Wake bookkeeping
  logic claims_hist[8][NSETS][VIC_WAYS];
  logic claim_pulse[NSETS][VIC_WAYS];
  logic [N-1:0] claim_owners_hist[4][NSETS][VIC_WAYS];
  logic [N-1:0] claim_owner_pulse[NSETS][VIC_WAYS];
  int busy_set_hist[4];
  int busy_entry_hist[4];

  // Counters
  int n_admitted;
  int n_completed;
  int n_issue;
  int n_res[8];
  int n_relink_stolen;
  int n_stolen_pulses;
  int n_fwd;
  int n_snp_by_way;
  int n_stash_fill;
  int n_snoop_resp;
  int n_commits;
  int n_timeouts;
  int n_timeouts_slow;
  int n_mnt_done;
  int n_io_done;
  int n_tok_wait_cycles;
  int n_tok_wait_held;
  int timeout_write_cycle;
  int timeout_off_cycle;
  int n_proto_err;
  int n_unlist;
  int n_set_wakes;
  int n_io_over_quota;
  int n_pf_grant;
  int n_pf_quota_drop;
  int n_pf_busy_drop;
  int n_pf_cut;
  int n_pf_pass_drop;
  int n_pf_miss;
  int n_pf_fill;
  int n_pf_load_block;
  int n_pf_stolen;
  int pool_free_hist[3][TRK_POOL_SIZE+1];
  int max_occupancy;
  int occupancy;
  int max_entry_age;
  logic traffic_on;
  logic trace;
  logic avoid_same_edge;
  logic timeout_phase;
  int config_changed;

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("tracker: cycle %0d: %s", cycle, what);
  endtask

  function automatic line_addr_t mk_line(int index);
    line_addr_t addr;
    addr = '0;
    addr[BANK_ID_WIDTH-1:0] = BANK_ID_WIDTH'(BANK);
    addr[BANK_ID_WIDTH+:MAX_SET_BITS] = MAX_SET_BITS'(index / NTAGS);
    addr[BANK_ID_WIDTH+MAX_SET_BITS+:8] = 8'(index % NTAGS + 1);
    return addr;
  endfunction

  function automatic int line_index(line_addr_t addr);
    for (int i = 0; i < NLINES; i++) begin
      if (mk_line(i) == addr) return i;
    end
    return -1;
  endfunction

  function automatic int set_of(int index);
    return index / NTAGS;
  endfunction

  function automatic part_t src_part(int s);
    if (s < NUM_CORES) return core_part[s];
    if (s == ADM_SRC_IO) return io_part;
    return '0;
  endfunction

  function automatic logic is_pool(int e);
    return e >= TRK_POOL_BASE;
  endfunction

  // Charged to a partition: pool entries of cores and I/O. Maintenance
  // entries are assumed to be charged to no partition.
  function automatic int pool_count(part_t p);
    int count;
    count = 0;
    for (int e = TRK_POOL_BASE; e < N; e++) begin
      if (ph[e] != M_FREE && e_src[e] != ADM_SRC_MAINT && e_part[e] == p) count++;
    end
    return count;
  endfunction

  function automatic int io_pool_count();
    int count;
    count = 0;
    for (int e = TRK_POOL_BASE; e < N; e++) begin
      if (ph[e] != M_FREE && e_src[e] == ADM_SRC_IO) count++;
    end
    return count;
  endfunction

  function automatic int pool_free_count();
    int count;
    count = 0;
    for (int e = TRK_POOL_BASE; e < N; e++) if (ph[e] == M_FREE) count++;
    return count;
  endfunction

  function automatic logic pool_free();
    for (int e = TRK_POOL_BASE; e < N; e++) begin
      if (ph[e] == M_FREE) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic reserved_free(int core);
    return ph[2*core] == M_FREE || ph[2*core+1] == M_FREE;
  endfunction

  // Settled: free for a few cycles, so the tracker must see it free too.
  // The tracker frees an entry up to three cycles after the event that ends
  // it, so the wait bound is judged on settled state only. An entry that owes
  // a timeout log is not freed before the log is taken (the specification's
  // tracker section), so it settles four cycles after its log. An entry whose
  // age reached the timeout within the free lag may or may not owe one; it is
  // left unsettled until its log is seen or the latest cycle the log could
  // come has passed.
  function automatic logic settled_free(int e);
    if (ph[e] != M_FREE || cycle - e_free_cycle[e] < 4) return 1'b0;
    for (int i = 0; i < to_entry.size(); i++) begin
      if (to_entry[i] == e && to_alloc[i] == e_alloc[e]) return 1'b0;
    end
    if (e_log_cycle[e] >= e_free_cycle[e]) return cycle - e_log_cycle[e] >= 4;
    if (trk_timeout != 0 && !e_timeout_seen[e] && !e_to_made[e] &&
        timeout_owed_from(e) <= e_free_cycle[e] + FREE_LAG)
      return cycle > timeout_owed_from(e) + SLOW_LOG_BOUND + 4;
    return 1'b1;
  endfunction

  function automatic logic admissible_settled(int s);
    part_t p;
    int held;
    int io_held;
    logic pool;
    p = src_part(s);
    held = 0;
    io_held = 0;
    pool = 1'b0;
    for (int e = TRK_POOL_BASE; e < N; e++) begin
      if (!settled_free(e) && e_src[e] != ADM_SRC_MAINT && e_part[e] == p) held++;
      if (!settled_free(e) && e_src[e] == ADM_SRC_IO) io_held++;
      if (settled_free(e)) pool = 1'b1;
    end
    if (s < NUM_CORES) begin
      if (settled_free(2 * s) || settled_free(2 * s + 1)) return 1'b1;
      return pool && held < int'(slot_quota[p]);
    end
    // The I/O port's own shared entry counts until it has settled free, as
    // the partition's entries do
    if (s == ADM_SRC_IO) return pool && (held < int'(slot_quota[p]) || io_held == 0);
    return pool;
  endfunction

  // Admissible per the specification: a free reserved entry, or a free
  // shared entry within the partition's quota (the I/O port always one)
  function automatic logic admissible(int s);
    part_t p;
    p = src_part(s);
    if (s < NUM_CORES) begin
      if (reserved_free(s)) return 1'b1;
      return pool_free() && pool_count(p) < int'(slot_quota[p]);
    end
    if (s == ADM_SRC_IO) begin
      return pool_free() && (pool_count(p) < int'(slot_quota[p]) || io_pool_count() == 0);
    end
    return pool_free();
  endfunction

  function automatic logic claimed_by_other(int set, int way, int e);
    for (int k = 0; k < N; k++) begin
      if (k != e && ph[k] != M_FREE && e_claim[k] && e_claim_set[k] == set && e_claim_way[k] == way)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Claimed now or within the last cycles, as the tracker may still see it
  function automatic logic recently_claimed(int set, int way);
    for (int h = 0; h < 8; h++) if (claims_hist[h][set][way]) return 1'b1;
    return claim_pulse[set][way];
  endfunction

  function automatic int claimer(int set, int way);
    for (int k = 0; k < N; k++) begin
      if (ph[k] != M_FREE && e_claim[k] && e_claim_set[k] == set && e_claim_way[k] == way) return k;
    end
    return -1;
  endfunction

  function automatic int find_way(int index);
    int set;
    set = set_of(index);
    for (int w = 0; w < VIC_WAYS; w++) begin
      if (content[set][w] == index) return w;
    end
    return -1;
  endfunction

  // Cycle from which an entry owes its timeout log
  function automatic int timeout_owed_from(int e);
    int reach;
    reach = e_alloc[e] + int'(trk_timeout);
    return (timeout_write_cycle > reach) ? timeout_write_cycle : reach;
  endfunction

  function automatic beat_t rand_beat();
    beat_t value;
    for (int i = 0; i < BEAT_WIDTH / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // Shared entries of a partition not yet settled free, the most the
  // tracker can still count against its quota
  function automatic int pool_held_upper(part_t p);
    int count;
    count = 0;
    for (int e = TRK_POOL_BASE; e < N; e++) begin
      if ((!settled_free(e) || cycle - e_free_cycle[e] <= FREE_LAG) && e_src[e] != ADM_SRC_MAINT &&
          e_part[e] == p)
        count++;
    end
    return count;
  endfunction

  // Passes started over the last PF_LOAD_CYCLES cycles, this one left out
  function automatic int recent_passes();
    int count;
    count = 0;
    for (int h = 0; h < PF_LOAD_CYCLES; h++) count += int'(pass_start_hist[h]);
    return count;
  endfunction

  // Any source that the tracker must see as admissible now
  function automatic int admissible_source(logic adm_now[SRC]);
    for (int s = 0; s < SRC; s++) begin
      if (src_valid[s] && adm_now[s] && src_adm_prev[s]) return s;
    end
    return -1;
  endfunction

  function automatic logic is_core_read(bank_op_e op);
    return op == OP_READ_SHARED || op == OP_READ_UNIQUE || op == OP_UPGRADE;
  endfunction

  // Release the request line, the victim line and the way of an entry
  task automatic free_entry(int e);
    if (e_holds[e] && holder_req[e_line[e]] == e) holder_req[e_line[e]] = -1;
    if (e_vic[e] && holder_vic[e_vic_line[e]] == e) begin
      fail($sformatf("entry %0d freed with its victim line still held", e));
      holder_vic[e_vic_line[e]] = -1;
    end
    if (e_claim[e]) begin
      // An entry at the timeout may owe a log, and the tracker frees it, and
      // releases its way, only once the log is out
      int base;
      base = (trk_timeout != 0 && cycle - e_alloc[e] + FREE_LAG >= int'(trk_timeout)) ?
          cycle + SLOW_LOG_BOUND : cycle;
      release_due[e_claim_set[e]] = (release_due[e_claim_set[e]] < 0) ? base : release_due[e_claim_set[e]];
      for (int k = 0; k < N; k++) begin
        if (ph[k] != M_FREE && wt[k] == W_SET && e_wait_set[k] == e_claim_set[k] &&
            e_wake_deadline[k] < 0)
          e_wake_deadline[k] = cycle + WAKE_CHECK;
      end
    end
    if (cycle - e_alloc[e] > max_entry_age) max_entry_age = cycle - e_alloc[e];
    if (trace) $display("%0d free e%0d", cycle, e);
    if (e_src[e] == ADM_SRC_MAINT) mnt_free_q.push_back(cycle);
    if (e_src[e] == ADM_SRC_IO) begin
      io_free_q.push_back(cycle);
      io_free_entry_q.push_back(e);
    end
    e_free_cycle[e] = cycle;
    ph[e] = M_FREE;
    wt[e] = W_NONE;
    e_holds[e] = 1'b0;
    e_claim[e] = 1'b0;
    e_vic[e] = 1'b0;
    occupancy--;
  endtask

  // A message completes once nothing more is owed to it
  task automatic try_complete(int e);
    if (ph[e] == M_DONE && e_done_pend[e] == 0 && e_nodata_pend[e] == 0) begin
      n_completed++;
      free_entry(e);
    end
  endtask

  // End of an eviction: recalls answered, victim data in its slot
  task automatic try_evict_end(int e);
    if (e_vic[e] && e_rec_pend[e] == 0 && e_wbd_beats[e] == 0 && !e_vic_read_pend[e] &&
        (!e_vic_wb[e] || e_commit_seen[e])) begin
      holder_vic[e_vic_line[e]] = -1;
      e_vic[e] = 1'b0;
    end
  endtask

  // Steal the request line of a head that is not yet committed
  task automatic displace(int index, int thief);
    int z;
    z = holder_req[index];
    if (z < 0) return;
    holder_req[index] = -1;
    e_holds[z] = 1'b0;
    if (e_src[z] == PF && ph[z] == M_QUEUED) begin
      e_pf_cut[z] = 1'b1;
      n_pf_cut++;
    end else if (ph[z] == M_FLIGHT) begin
      e_displaced[z] = 1'b1;
    end else if (ph[z] == M_QUEUED) begin
      wt[z] = W_LINK;
      e_wake_deadline[z] = -1;
    end else begin
      fail($sformatf("victim line of entry %0d held by committed entry %0d", thief, z));
    end
  endtask

  // ---------------------------------------------------------------------
  // Pipeline model: one result per pass, chosen among the legal outcomes
  // ---------------------------------------------------------------------

  task automatic make_result(int e, pass_e pass, output result_t r);
    int index;
    int set;
    int src;
    logic core_src;
    int pick;
    r = '0;
    r.entry = trk_id_t'(e);
    index = e_line[e];
    set = set_of(index);
    r.set = MAX_SET_BITS'(set);
    src = e_src[e];
    core_src = src < NUM_CORES;
    r.kind = RES_COMMIT;
    r.next = NX_FREE;
    r.snoop_op = FWD_SNP_SHARED;
    r.nodata_op = RSPDN_DATA_S;
    pick = $urandom_range(99);

    // A prefetch is dropped wherever another operation would be refused,
    // relinked or replayed, and otherwise misses as a read does
    if (src == PF) begin
      make_prefetch_result(e, pass, pick, r);
      return;
    end

    if (pass == PASS_REQ) begin
      // A hit on a way that an operation ahead has since claimed is
      // linked behind the claimer
      if (e_displaced[e] || e_stolen_seen[e] ||
          (e_hit[e] && (claimed_by_other(set, e_hit_way[e], e) ||
                        (!e_claim[e] && recently_claimed(set, e_hit_way[e]))))) begin
        r.kind = RES_RELINK;
        r.way = WAY_ID_WIDTH'(e_hit_way[e] < 0 ? 0 : e_hit_way[e]);
        return;
      end
      if (pick < 5) begin
        r.kind = RES_REPLAY;
        return;
      end
      if (e_msg[e].op == OP_EVICT || e_msg[e].op == OP_MNT_INVAL && !e_hit[e]) begin
        r.next = NX_FREE;
        return;
      end
      if (e_msg[e].op == OP_PUTM) begin
        r.nodata = 1'b1;
        r.nodata_op = RSPDN_WB_ACK;
        if (e_hit[e] && pick < 60) begin
          r.claim = 1'b1;
          r.way = WAY_ID_WIDTH'(e_hit_way[e]);
          r.data_cmd = 1'b1;
        end
        return;
      end
      if (core_src && !rsp_slot_avail[src] && pick < 50) begin
        r.kind = RES_WAIT_RSP;
        return;
      end
      if (e_hit[e]) begin
        r.claim = 1'b1;
        r.way = WAY_ID_WIDTH'(e_hit_way[e]);
        if (pick < 35) begin
          r.next = NX_SNOOP;
          r.snoop_mask = NUM_CORES'($urandom_range(1, 255));
          if (core_src) r.snoop_mask[src] = 1'b0;
          if (r.snoop_mask == '0) r.snoop_mask[(src+1)%NUM_CORES] = 1'b1;
          r.snoop_op = fwd_op_e'($urandom_range(1));
          // Return some other line as the way's line. Only a set and way
          // entry snoops with it.
          r.vic_addr = mk_line($urandom_range(NLINES - 1));
        end else if (core_src) begin
          r.next = NX_ACK;
          if (e_msg[e].op == OP_UPGRADE && pick < 70) begin
            r.nodata = 1'b1;
            r.nodata_op = RSPDN_GRANT_M;
          end else begin
            r.data_cmd = 1'b1;
          end
        end else begin
          r.next = NX_FREE;
        end
        return;
      end
      // Miss
      if (e_msg[e].op == OP_MNT_CLEAN || e_msg[e].op == OP_MNT_FLUSH ||
          e_msg[e].op == OP_MNT_INVAL || e_msg[e].op == OP_IO_WRITE_FULL) begin
        r.next = NX_FREE;
        return;
      end
      if (!tok_avail[e_part[e]]) begin
        r.kind = RES_WAIT_TOKEN;
        return;
      end
      if (e_msg[e].op == OP_IO_READ) begin
        r.next = NX_MISS;
        r.refill = 1'b1;
        return;
      end
      choose_victim(e, set, r);
      return;
    end

    if (pass == PASS_SNOOP_DONE) begin
      if (core_src) begin
        r.next = NX_ACK;
        r.claim = 1'b1;
        r.way = WAY_ID_WIDTH'(e_claim_way[e]);
        if (e_msg[e].op == OP_UPGRADE && !e_snp_data[e] && pick < 50) begin
          r.nodata = 1'b1;
          r.nodata_op = RSPDN_GRANT_M;
        end else begin
          r.data_cmd = 1'b1;
        end
      end else begin
        r.next = NX_FREE;
        r.claim = 1'b1;
        r.way = WAY_ID_WIDTH'(e_claim_way[e]);
      end
      return;
    end

    if (pass == PASS_FILL) begin
      r.claim = e_claim[e];
      r.way = WAY_ID_WIDTH'(e_claim_way[e]);
      r.err_grant = e_fill_err[e];
      if (core_src) begin
        r.next = NX_ACK;
        r.data_cmd = 1'b1;
      end else begin
        r.next = NX_FREE;
      end
      return;
    end

    // PASS_UNLIST
    r.next = NX_FREE;
    r.claim = e_claim[e];
    r.way = WAY_ID_WIDTH'(e_claim_way[e]);
  endtask

  // Choose the victim of a miss, or return a wait when there is none
  task automatic choose_victim(int e, int set, inout result_t r);
    int cand[$];
    int way;
    int victim;
    for (int w = 0; w < VIC_WAYS; w++) begin
      if (claimer(set, w) < 0 && !recently_claimed(set, w) &&
          !(avoid_same_edge && issue_valid && content[set][w] >= 0 &&
            issue.addr == mk_line(content[set][w])))
        cand.push_back(w);
    end
    if (cand.size() == 0) begin
      r.kind = RES_WAIT_SET;
      return;
    end
    way = cand[$urandom_range(cand.size() - 1)];
    // Often take the line of a prefetch that has not run yet, so that the
    // prefetch loses its line to the victim
    if ($urandom_range(3) != 0) begin
      foreach (cand[i]) begin
        for (int k = 0; k < N; k++) begin
          if (k != e && ph[k] != M_FREE && e_src[k] == PF && e_pass[k] == PASS_REQ &&
              (ph[k] == M_QUEUED || ph[k] == M_FLIGHT) && content[set][cand[i]] == e_line[k])
            way = cand[i];
        end
      end
    end
    victim = content[set][way];
    r.next = NX_MISS;
    r.claim = 1'b1;
    r.way = WAY_ID_WIDTH'(way);
    r.refill = 1'b1;
    r.no_fetch = e_msg[e].op == OP_IO_STASH_FULL;
    if (victim >= 0) begin
      int kind;
      kind = $urandom_range(3);
      // 0 clean, no L1 copy; 1 dirty; 2 sharers; 3 owner
      if (kind != 0 && !wb_slot_avail && kind != 2) begin
        r = '0;
        r.entry = trk_id_t'(e);
        r.set = MAX_SET_BITS'(set);
        r.kind = RES_WAIT_WB;
        return;
      end
      if (kind != 0) begin
        r.vic_valid = 1'b1;
        r.vic_hold = 1'b1;
        r.vic_addr = mk_line(victim);
        r.vic_part = part_t'($urandom_range(NUM_PARTS - 1));
        begin
          int slots[$];
          for (int w = 0; w < WB_BUF_LINES; w++) begin
            logic used;
            used = 1'b0;
            for (int k = 0; k < N; k++) used |= ph[k] != M_FREE && e_vic[k] && e_vic_wb[k] && e_wb_slot[k] == w;
            if (!used) slots.push_back(w);
          end
          r.wb_slot = WB_SLOT_WIDTH'(slots[$urandom_range(slots.size() - 1)]);
        end
        if (kind == 1) begin
          // Assumed: the victim read is a data command of the entry
          r.data_cmd = 1'b1;
          r.vic_read = 1'b1;
          r.vic_wb = 1'b1;
        end else if (kind == 2) begin
          r.recall_mask = NUM_CORES'($urandom_range(1, 255));
        end else begin
          r.recall_mask = NUM_CORES'(1) << $urandom_range(NUM_CORES - 1);
          r.vic_wb = 1'b1;
        end
      end
    end
  endtask

  // Result of a prefetch pass: a drop, a miss or its fill
  task automatic make_prefetch_result(int e, pass_e pass, int pick, inout result_t r);
    int set;
    set = set_of(e_line[e]);
    if (pass == PASS_FILL) begin
      r.claim = e_claim[e];
      r.way = WAY_ID_WIDTH'(e_claim_way[e]);
      r.data_cmd = 1'b1;
      return;
    end
    if (pass != PASS_REQ) begin
      fail($sformatf("prefetch entry %0d issued pass %0d", e, pass));
      return;
    end
    if (e_displaced[e] || e_stolen_seen[e] || e_pf_cut[e] || e_hit[e] || pick < 5 ||
        !tok_avail[e_part[e]]) begin
      return;
    end
    choose_victim(e, set, r);
    if (r.kind != RES_COMMIT) begin
      r = '0;
      r.entry = trk_id_t'(e);
      r.set = MAX_SET_BITS'(set);
      r.kind = RES_COMMIT;
      r.next = NX_FREE;
      r.snoop_op = FWD_SNP_SHARED;
      r.nodata_op = RSPDN_DATA_S;
    end
  endtask

  // Apply a result to the model
  task automatic apply_result(int e, pass_e pass, result_t r);
    int index;
    int set;
    index = e_line[e];
    set = set_of(index);
    n_res[int'(r.kind)]++;
    case (r.kind)
      RES_RELINK: begin
        if (e_stolen_seen[e]) n_relink_stolen++;
        if (e_holds[e] && holder_req[index] == e) holder_req[index] = -1;
        e_holds[e] = 1'b0;
        ph[e] = M_QUEUED;
        wt[e] = W_LINK;
        e_wake_deadline[e] = -1;
        return;
      end
      RES_REPLAY, RES_WAIT_TOKEN, RES_WAIT_SET, RES_WAIT_RSP, RES_WAIT_WB: begin
        ph[e] = M_QUEUED;
        wt[e] = (r.kind == RES_REPLAY) ? W_REPLAY : (r.kind == RES_WAIT_TOKEN) ? W_TOKEN :
            (r.kind == RES_WAIT_SET) ? W_SET : (r.kind == RES_WAIT_RSP) ? W_RSP : W_WB;
        e_tok_seen[e] = 1'b0;
        e_wait_set[e] = set;
        e_wake_deadline[e] = (r.kind == RES_REPLAY) ? cycle + WAKE_CHECK : -1;
        if (r.kind == RES_WAIT_SET) n_set_wakes++;
        return;
      end
      default: ;
    endcase

    n_commits++;
    wt[e] = W_NONE;
    if (e_src[e] == PF) begin
      if (pass == PASS_REQ && e_stolen_seen[e]) n_pf_stolen++;
      if (pass == PASS_FILL) n_pf_fill++;
      else if (r.next == NX_MISS) n_pf_miss++;
      else n_pf_pass_drop++;
    end
    if (r.claim) begin
      claim_pulse[set][int'(r.way)] = 1'b1;
      claim_owner_pulse[set][int'(r.way)][e] = 1'b1;
      e_claim[e] = 1'b1;
      e_claim_set[e] = set;
      e_claim_way[e] = int'(r.way);
    end
    // Assumed: a queued response without data carries its own header, so
    // the entry may be freed before the response leaves
    if (r.nodata) begin
      nd_entry.push_back(e);
      nd_core.push_back(e_src[e]);
      nd_txn.push_back(e_msg[e].txn);
      nd_op.push_back(r.nodata_op);
      if (r.next == NX_ACK) e_nodata_pend[e]++;
    end
    // Assumed: a fill with a memory error installs nothing and lists
    // nobody, so only a data error on a grant asks for an unlisting pass

    // Data array commands of this pass
    if (r.data_cmd && !r.vic_read) begin
      data_cmd_e kind;
      logic derr;
      kind = (pass == PASS_FILL) ? DC_FILL : (pass == PASS_SNOOP_DONE && e_snp_data[e]) ?
          DC_LB_RSP : (e_msg[e].op == OP_PUTM) ? DC_WRITE : DC_READ_RSP;
      derr = (kind == DC_READ_RSP) && ($urandom_range(99) < 3);
      if (derr) e_err_grant[e] = 1'b1;
      e_done_pend[e]++;
      done_q_entry.push_back(e);
      done_q_kind.push_back(int'(kind));
      done_q_due.push_back(cycle + $urandom_range(2, 12));
      done_q_err.push_back(derr);
    end

    if (pass == PASS_FILL && e_msg[e].op == OP_IO_STASH_FULL) n_stash_fill++;

    // Contents follow the fill
    if (pass == PASS_FILL && e_claim[e]) begin
      content[set][e_claim_way[e]] = e_fill_err[e] ? -1 : index;
    end

    case (r.next)
      NX_FREE: ph[e] = M_DONE;
      NX_ACK: begin
        ph[e] = M_ACK;
        e_ack_due[e] = 1'b0;
        if (!r.data_cmd && !r.nodata) fail("grant without a message");
      end
      NX_SNOOP: begin
        ph[e] = M_SNOOP;
        e_fwd_exp[e] = r.snoop_mask;
        e_snp_pend[e] = $countones(r.snoop_mask);
        e_snp_op[e] = r.snoop_op;
        e_snp_data[e] = 1'b0;
        e_snp_kept[e] = 1'b0;
        e_snp_line[e] = e_msg[e].by_way ? line_index(r.vic_addr) : index;
        if (e_msg[e].by_way) n_snp_by_way++;
        e_lb_beats[e] = 0;
      end
      NX_MISS: begin
        ph[e] = M_MISS;
        e_refill[e] = r.refill;
        e_fill_beats[e] = 0;
        e_fill_err[e] = 1'b0;
        // A stash miss reads nothing and fills from the port
        if (r.no_fetch) begin
          e_fill_beats[e] = 2;
        end else begin
          fill_q_entry.push_back(e);
          fill_q_due.push_back(cycle + $urandom_range(8, 40));
          fill_q_err.push_back($urandom_range(99) < 4);
        end
        if (r.claim) content[set][int'(r.way)] = -1;
        if (r.vic_valid) begin
          int victim;
          victim = line_index(r.vic_addr);
          if (holder_vic[victim] >= 0) fail($sformatf("victim line %0d already held", victim));
          displace(victim, e);
          holder_vic[victim] = e;
          e_vic[e] = 1'b1;
          e_vic_line[e] = victim;
          e_rec_exp[e] = r.recall_mask;
          e_rec_pend[e] = $countones(r.recall_mask);
          e_rec_data_ok[e] = r.vic_wb && !r.vic_read;
          e_rec_data[e] = 1'b0;
          e_wbd_beats[e] = 0;
          e_vic_read_pend[e] = r.vic_read;
          e_vic_read[e] = r.vic_read;
          e_vic_wb[e] = r.vic_wb;
          e_wb_slot[e] = int'(r.wb_slot);
          e_vic_part[e] = r.vic_part;
          e_commit_seen[e] = 1'b0;
          if (r.vic_read) begin
            done_q_entry.push_back(e);
            done_q_kind.push_back(int'(DC_READ_WB));
            done_q_due.push_back(cycle + $urandom_range(2, 12));
            done_q_err.push_back(1'b0);
          end
        end
      end
      default: fail($sformatf("model produced next %0d", r.next));
    endcase
    try_complete(e);
  endtask

  // ---------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------

  function automatic adm_msg_t new_msg(int s);
    adm_msg_t m;
    int pick;
    m = '0;
    m.addr = mk_line($urandom_range(NLINES - 1));
    m.txn = core_txn_t'($urandom);
    pick = $urandom_range(99);
    if (s < NUM_CORES) begin
      m.op = pick < 35 ? OP_READ_SHARED : pick < 55 ? OP_READ_UNIQUE : pick < 70 ? OP_UPGRADE :
          pick < 85 ? OP_EVICT : OP_PUTM;
    end else if (s == ADM_SRC_IO) begin
      m.op = pick < 35 ? OP_IO_READ : pick < 60 ? OP_IO_WRITE_FULL : pick < 70 ? OP_IO_STASH_FULL :
          OP_IO_WRITE_PART;
    end else begin
      m.op = pick < 33 ? OP_MNT_CLEAN : pick < 66 ? OP_MNT_INVAL : OP_MNT_FLUSH;
      m.by_way = $urandom_range(1);
      m.way = WAY_ID_WIDTH'($urandom_range(WAYS - 1));
    end
    return m;
  endfunction

  task automatic new_config();
    for (int c = 0; c < NUM_CORES; c++) core_part[c] = part_t'($urandom_range(3));
    io_part = part_t'($urandom_range(3));
    mnt_part = part_t'($urandom_range(3));
    for (int p = 0; p < NUM_PARTS; p++) slot_quota[p] = QUOTA_WIDTH'($urandom_range(6));
    if ($urandom_range(2) == 0) slot_quota[io_part] = '0;
    if ($urandom_range(3) == 0) slot_quota[core_part[0]] = QUOTA_WIDTH'(TRK_POOL_SIZE);
    config_changed = cycle;
  endtask

  // ---------------------------------------------------------------------
  // Per-cycle sampling: handshakes at the coming clock edge
  // ---------------------------------------------------------------------

  task automatic sample();
    int gsrc;
    int e;
    logic adm_now[SRC];



    // Data array completions
    if (done_valid) begin
      e = int'(done_entry);
      if (trace) $display("%0d done e%0d kind %0d err %0b", cycle, e, done_kind, done_err);
      if (done_kind == DC_READ_WB) begin
        if (!e_vic_read_pend[e]) fail($sformatf("victim read done for entry %0d unexpected", e));
        e_vic_read_pend[e] = 1'b0;
        try_evict_end(e);
      end else begin
        e_done_pend[e]--;
        if (ph[e] == M_ACK) e_ack_due[e] = 1'b1;
        try_complete(e);
      end
    end

    // Refill beats
    if (fill_take) begin
      e = int'(fill_entry);
      e_fill_beats[e]++;
      if (fill_err) e_fill_err[e] = 1'b1;
    end

    // Core responses
    if (rspup_valid && rspup_ready) begin
      rsp_t m;
      m = rsp_q[0];
      e = m.entry;
      if (trace) $display("%0d rspup e%0d core %0d op %0d beat %0b", cycle, e, m.core, m.op, rspup_beat);
      if (stray_pending > 0 && m.core < 0) begin
        // Stray CompAck, only the drop and its log are expected
      end else if (m.op == RSPUP_COMP_ACK) begin
        if (ph[e] != M_ACK) fail($sformatf("CompAck to entry %0d in phase %0d", e, ph[e]));
        if (e_err_grant[e]) begin
          ph[e] = M_QUEUED;
          wt[e] = W_NONE;
          e_pass[e] = PASS_UNLIST;
          e_wake_deadline[e] = cycle + WAKE_CHECK;
        end else begin
          ph[e] = M_DONE;
          try_complete(e);
        end
      end else if (!rspup_beat) begin
        n_snoop_resp++;
        if (m.recall) begin
          e_rec_pend[e]--;
          if (m.op == RSPUP_SNP_RESP_DATA_I || m.op == RSPUP_SNP_RESP_DATA_S) begin
            e_wbd_beats[e] += 2;
            e_rec_data[e] = 1'b1;
            wbd_exp[e][0] = m.d0;
            wbd_exp[e][1] = m.d1;
          end
          try_evict_end(e);
        end else begin
          e_snp_pend[e]--;
          if (m.op == RSPUP_SNP_RESP_DATA_I || m.op == RSPUP_SNP_RESP_DATA_S) begin
            e_lb_beats[e] += 2;
            e_snp_data[e] = 1'b1;
            lb_exp[e][0] = m.d0;
            lb_exp[e][1] = m.d1;
          end
          if (m.op == RSPUP_SNP_RESP_S || m.op == RSPUP_SNP_RESP_DATA_S) e_snp_kept[e] = 1'b1;
        end
      end
      if (m.op == RSPUP_SNP_RESP_DATA_I || m.op == RSPUP_SNP_RESP_DATA_S) begin
        if (rspup_beat) begin
          void'(rsp_q.pop_front());
          rsp_beat = 0;
        end else begin
          rsp_beat = 1;
        end
      end else begin
        void'(rsp_q.pop_front());
        rsp_beat = 0;
      end
    end
    rsp_held = rspup_valid && !rspup_ready;

    // Snoop data into the line buffer and into writeback slots
    if (lb_snp_valid && lb_snp_ready) begin
      e = int'(lb_snp_entry);
      if (e_lb_beats[e] == 0) fail($sformatf("line buffer snoop beat for entry %0d unexpected", e));
      else begin
        if (lb_snp_data != lb_exp[e][lb_snp_beat]) fail($sformatf("snoop data of entry %0d wrong", e));
        e_lb_beats[e]--;
      end
    end
    if (snp_wbd_valid) begin
      int found;
      found = -1;
      if (wbd_busy) fail("recall data sent while the writeback path is busy");
      for (int k = 0; k < N; k++) begin
        if (ph[k] == M_MISS && e_vic[k] && e_wbd_beats[k] > 0 && e_wb_slot[k] == int'(snp_wbd_slot))
          found = k;
      end
      if (found < 0) fail($sformatf("recall data for slot %0d unexpected", snp_wbd_slot));
      else begin
        if (snp_wbd_data != wbd_exp[found][snp_wbd_beat]) fail("recall data wrong");
        e_wbd_beats[found]--;
        try_evict_end(found);
      end
    end

    // Writeback commits
    if (wb_commit_valid) begin
      int found;
      found = -1;
      for (int k = 0; k < N; k++) begin
        if (ph[k] == M_MISS && e_vic[k] && e_vic_wb[k] && !e_commit_seen[k] &&
            e_wb_slot[k] == int'(wb_commit_slot))
          found = k;
      end
      if (found < 0) fail($sformatf("writeback commit of slot %0d unexpected", wb_commit_slot));
      else begin
        if (e_rec_pend[found] != 0 || e_wbd_beats[found] != 0 || e_vic_read_pend[found])
          fail($sformatf("writeback slot of entry %0d committed before its data", found));
        if (wb_commit_addr != mk_line(e_vic_line[found])) fail("writeback commit address wrong");
        if (wb_commit_part != e_vic_part[found]) fail("writeback commit partition wrong");
        if (wb_commit_paid != (e_msg[found].op == OP_IO_WRITE_FULL))
          fail("writeback commit paid flag wrong");
        if (wb_commit_drop != !(e_vic_read[found] || e_rec_data[found]))
          fail($sformatf("writeback commit drop %0b for entry %0d, data read %0b recalled %0b",
                         wb_commit_drop, found, e_vic_read[found], e_rec_data[found]));
        e_commit_seen[found] = 1'b1;
        try_evict_end(found);
      end
    end

    // Snoops to the cores
    if (fwd_valid && fwd_ready) begin
      int c;
      n_fwd++;
      e = int'(fwd.l2_txn.entry);
      c = int'(fwd_core);
      if (trace) $display("%0d fwd e%0d core %0d op %0d line %0d", cycle, e, c, fwd.op, line_index(fwd.addr));
      if (fwd.l2_txn.bank != BANK_ID_WIDTH'(BANK)) fail("snoop names another bank");
      if (ph[e] == M_SNOOP && e_fwd_exp[e][c]) begin
        rsp_t m;
        e_fwd_exp[e][c] = 1'b0;
        if (fwd.op != e_snp_op[e] || fwd.addr != mk_line(e_snp_line[e]))
          fail($sformatf("snoop of entry %0d has wrong op or line", e));
        m.core = c;
        m.entry = e;
        m.recall = 1'b0;
        m.due = cycle + $urandom_range(2, 20);
        m.d0 = rand_beat();
        m.d1 = rand_beat();
        case ($urandom_range(3))
          0: m.op = RSPUP_SNP_RESP_I;
          1: m.op = (fwd.op == FWD_SNP_SHARED) ? RSPUP_SNP_RESP_S : RSPUP_SNP_RESP_I;
          2: m.op = RSPUP_SNP_RESP_DATA_I;
          default: m.op = (fwd.op == FWD_SNP_SHARED) ? RSPUP_SNP_RESP_DATA_S : RSPUP_SNP_RESP_DATA_I;
        endcase
        rsp_q.push_back(m);
      end else if (ph[e] == M_MISS && e_vic[e] && e_rec_exp[e][c]) begin
        rsp_t m;
        e_rec_exp[e][c] = 1'b0;
        if (fwd.op != FWD_SNP_INV || fwd.addr != mk_line(e_vic_line[e]))
          fail($sformatf("recall of entry %0d has wrong op or line", e));
        m.core = c;
        m.entry = e;
        m.recall = 1'b1;
        m.due = cycle + $urandom_range(2, 20);
        m.d0 = rand_beat();
        m.d1 = rand_beat();
        m.op = (e_rec_data_ok[e] && $urandom_range(1)) ? RSPUP_SNP_RESP_DATA_I : RSPUP_SNP_RESP_I;
        rsp_q.push_back(m);
      end else begin
        fail($sformatf("snoop to core %0d for entry %0d unexpected", c, e));
      end
    end

    // Responses without data
    if (nodata_valid && nodata_ready) begin
      int found;
      e = int'(nodata_hdr.l2_txn.entry);
      found = -1;
      foreach (nd_entry[i]) begin
        if (found < 0 && nd_entry[i] == e) found = i;
      end
      if (found < 0) fail($sformatf("response without data for entry %0d unexpected", e));
      else begin
        if (nodata_hdr.op != nd_op[found]) fail("response without data has wrong op");
        if (int'(nodata_core) != nd_core[found] || nodata_hdr.txn != nd_txn[found])
          fail("response without data has wrong core or txn");
        if (nd_op[found] == RSPDN_GRANT_M && ph[e] == M_ACK && e_nodata_pend[e] > 0) begin
          e_nodata_pend[e]--;
          e_ack_due[e] = 1'b1;
        end
        nd_entry.delete(found);
        nd_core.delete(found);
        nd_txn.delete(found);
        nd_op.delete(found);
      end
    end

    // Issue, ahead of the results of the same edge, because the tracker
    // chose it before it saw them
    if (issue_valid && issue_take) begin
      n_issue++;
      e = int'(issue.entry);
      if (trace)
        $display("%0d issue e%0d pass %0d line %0d op %0d: %p", cycle, e, issue.pass, line_index(issue.addr),
                 issue.op, issue);
      if (ph[e] != M_QUEUED) fail($sformatf("issue of entry %0d in phase %0d", e, ph[e]));
      else if (issue.pass != e_pass[e])
        fail($sformatf("entry %0d issued pass %0d, expected %0d", e, issue.pass, e_pass[e]));
      else begin
        if (issue.addr != e_msg[e].addr || issue.op != e_msg[e].op || issue.txn != e_msg[e].txn ||
            int'(issue.src) != e_src[e] || issue.part != e_part[e])
          fail($sformatf("issue of entry %0d does not carry its message", e));
        if (issue.pass == PASS_REQ) begin
          int index;
          index = e_line[e];
          // A pass on a line that another entry holds is legal only when
          // the tracker marks it stolen before its result, so that it gives
          // the line up; checked at the result
          e_conflict[e] = -1;
          if (holder_req[index] >= 0 && holder_req[index] != e) e_conflict[e] = holder_req[index];
          if (holder_vic[index] >= 0) e_conflict[e] = holder_vic[index];
          if (e_msg[e].op == OP_PUTM && !(e_putm_beats[e][0] && e_putm_beats[e][1]))
            fail($sformatf("PutM entry %0d issued before its data", e));
          if (e_conflict[e] < 0) begin
            holder_req[index] = e;
            e_holds[e] = 1'b1;
          end else begin
            e_displaced[e] = 1'b1;
          end
          for (int k = 0; k < N; k++) begin
            if (k != e && ph[k] == M_QUEUED && e_pass[k] == PASS_REQ && e_line[k] == index &&
                (wt[k] == W_NONE || wt[k] == W_LINK))
              e_wake_deadline[k] = -1;
          end
          e_hit_way[e] = find_way(index);
          e_hit[e] = e_hit_way[e] >= 0;
        end
        if (issue.pass == PASS_SNOOP_DONE && issue.snoop_data != e_snp_data[e])
          fail($sformatf("entry %0d snoop data flag %0b, expected %0b", e, issue.snoop_data, e_snp_data[e]));
        if (issue.pass == PASS_FILL && issue.fill_err != e_fill_err[e])
          fail($sformatf("entry %0d fill error flag wrong", e));
        ph[e] = M_FLIGHT;
        wt[e] = W_NONE;
        if (issue.pass != PASS_REQ || e_conflict[e] < 0) e_displaced[e] = 1'b0;
        e_stolen_seen[e] = 1'b0;
        e_wake_deadline[e] = -1;
        pipe_entry.push_back(e);
        pipe_pass.push_back(issue.pass);
        pipe_due.push_back(cycle + 4);
      end
    end

    // Pipeline results
    if (res_valid) begin
      e = int'(res.entry);
      if (pipe_pass[0] == PASS_REQ && e_conflict[e] >= 0 && !e_stolen_seen[e])
        fail($sformatf("entry %0d was issued on line %0d held by entry %0d and not marked stolen", e,
                       e_line[e], e_conflict[e]));
      if (pipe_pass[0] == PASS_REQ) e_conflict[e] = -1;
      if (trace)
        $display("%0d res e%0d pass %0d kind %0d next %0d claim %0b set %0d way %0d dc %0b vic %0b line %0d rec %b read %0b wb %0b",
                 cycle, e, pipe_pass[0], res.kind, res.next, res.claim, res.set, res.way, res.data_cmd,
                 res.vic_valid, line_index(res.vic_addr), res.recall_mask, res.vic_read, res.vic_wb);
      apply_result(e, pipe_pass[0], res);
      void'(pipe_entry.pop_front());
      void'(pipe_due.pop_front());
      void'(pipe_pass.pop_front());
    end

    // Stolen heads
    for (int k = 0; k < N; k++) begin
      if (stolen[k]) begin
        if (trace) $display("%0d stolen e%0d phase %0d", cycle, k, ph[k]);
        n_stolen_pulses++;
        if (ph[k] == M_FLIGHT) e_stolen_seen[k] = 1'b1;
      end
    end

    // Follow-up passes become due
    for (int k = 0; k < N; k++) begin
      if (ph[k] == M_SNOOP && e_snp_pend[k] == 0 && e_fwd_exp[k] == '0 && e_lb_beats[k] == 0) begin
        ph[k] = M_QUEUED;
        e_pass[k] = PASS_SNOOP_DONE;
        e_wake_deadline[k] = cycle + WAKE_CHECK;
      end
      if (ph[k] == M_MISS && e_fill_beats[k] >= 2 && !e_vic[k]) begin
        ph[k] = M_QUEUED;
        e_pass[k] = PASS_FILL;
        e_wake_deadline[k] = cycle + WAKE_CHECK;
      end
    end

    // A prefetch whose line another entry holds is done at its CAM, with no
    // pass. The line must have been held within the free lag, since the
    // model lets entries go a few cycles ahead of the tracker.
    if (u_dut.u_checks.pf_busy_drop) begin
      e = int'(u_dut.u_checks.pf_busy_entry);
      n_pf_busy_drop++;
      if (trace) $display("%0d prefetch e%0d dropped at its CAM, line %0d", cycle, e, e_line[e]);
      if (e_src[e] != PF || ph[e] != M_QUEUED || e_pass[e] != PASS_REQ) begin
        fail($sformatf("busy drop of entry %0d, source %0d phase %0d", e, e_src[e], ph[e]));
      end else begin
        logic held;
        held = cycle - line_busy_cycle[e_line[e]] <= FREE_LAG || holder_vic[e_line[e]] >= 0;
        for (int k = 0; k < N; k++) held |= k != e && ph[k] != M_FREE && e_line[k] == e_line[e];
        if (!held) fail($sformatf("prefetch entry %0d dropped on line %0d, which nothing held", e, e_line[e]));
        ph[e] = M_DONE;
        try_complete(e);
      end
    end

    // Admission, against the state the tracker saw at the clock edge
    for (int s = 0; s < SRC; s++) adm_now[s] = src_valid[s] && src_adm_start[s] && cycle - config_changed > 2;
    gsrc = -1;
    for (int s = 0; s < SRC; s++) begin
      logic g;
      g = (s < NUM_CORES) ? adm_core_grant[s] : (s == ADM_SRC_IO) ? adm_io_grant : adm_maint_grant;
      if (g) begin
        if (gsrc >= 0) fail("two grants in one cycle");
        gsrc = s;
      end
    end
    if (gsrc >= 0) begin
      part_t p;
      e = int'(adm_entry);
      if (trace) begin
        string vs;
        vs = "";
        for (int t = 0; t < SRC; t++) vs = {vs, $sformatf("%0d%s%s ", t, src_valid[t] ? "v" : "-", adm_now[t] ? "a" : "-")};
        $display("%0d grant src %0d entry %0d line %0d op %0d [%s] pool free %0d", cycle, gsrc, e,
                 line_index(src_msg[gsrc].addr), src_msg[gsrc].op, vs, pool_free_count());
      end
      p = src_part(gsrc);
      if (!src_valid[gsrc]) fail($sformatf("grant to idle source %0d", gsrc));
      if (!init_done) fail("grant before initialization ends");
      if (ph[e] != M_FREE) fail($sformatf("entry %0d allocated while in use", e));
      if (is_pool(e)) pool_free_hist[gsrc < NUM_CORES ? 0 : gsrc - NUM_CORES + 1][pool_free_count()]++;
      if (gsrc < NUM_CORES) begin
        if (!is_pool(e) && e / 2 != gsrc) fail($sformatf("core %0d got entry %0d", gsrc, e));
        if (is_pool(e) && core_res_free_start[gsrc])
          fail($sformatf("core %0d got shared entry %0d with a reserved entry free", gsrc, e));
        if (is_pool(e) && pool_count(p) >= int'(slot_quota[p]) && cycle - config_changed > 2)
          fail($sformatf("core %0d over the quota of partition %0d", gsrc, p));
      end else begin
        if (!is_pool(e)) fail($sformatf("source %0d got reserved entry %0d", gsrc, e));
        if (gsrc == ADM_SRC_IO && cycle - config_changed > 2) begin
          if (pool_count(p) >= int'(slot_quota[p])) begin
            if (io_pool_count() != 0) fail("I/O over its quota with a shared entry already held");
            n_io_over_quota++;
          end
        end
      end
      // Wait bound: a waiting admissible source is passed at most once by
      // any other source. Only grants made while the waiting source was
      // admissible count as passes, because a source that cannot be granted
      // is not waiting in the sense of the bound.
      for (int s = 0; s < SRC; s++) begin
        if (s != gsrc && src_valid[s] && adm_now[s] && src_adm_prev[s]) begin
          if (passed[s][gsrc] >= 1)
            fail($sformatf("source %0d passed twice by source %0d while admissible (reserved free %0b, partition %0d holds %0d of quota %0d, pool free %0d, I/O holds %0d)",
                           s, gsrc, s < NUM_CORES ? reserved_free(s) : 1'b0, src_part(s),
                           pool_count(src_part(s)), slot_quota[src_part(s)], pool_free_count(),
                           io_pool_count()));
          passed[s][gsrc]++;
        end
      end
      for (int t = 0; t < SRC; t++) passed[gsrc][t] = 0;
      grant_count[gsrc]++;
      begin
        int waited;
        waited = 0;
        for (int t = 0; t < SRC; t++) waited += passed[gsrc][t];
      end
      // Allocate
      n_admitted++;
      occupancy++;
      if (occupancy > max_occupancy) max_occupancy = occupancy;
      ph[e] = M_QUEUED;
      wt[e] = W_NONE;
      e_pass[e] = PASS_REQ;
      e_src[e] = gsrc;
      e_msg[e] = src_msg[gsrc];
      e_part[e] = p;
      e_line[e] = line_index(src_msg[gsrc].addr);
      e_alloc[e] = cycle;
      e_timeout_seen[e] = 1'b0;
      e_to_made[e] = 1'b0;
      e_tok_seen[e] = 1'b0;
      e_holds[e] = 1'b0;
      e_displaced[e] = 1'b0;
      e_stolen_seen[e] = 1'b0;
      e_wake_deadline[e] = -1;
      e_claim[e] = 1'b0;
      e_vic[e] = 1'b0;
      e_err_grant[e] = 1'b0;
      e_done_pend[e] = 0;
      e_nodata_pend[e] = 0;
      e_ack_due[e] = 1'b0;
      e_putm_beats[e][0] = 1'b0;
      e_putm_beats[e][1] = 1'b0;
      if (src_msg[gsrc].op == OP_PUTM) putm_q_entry.push_back(e);
      src_valid[gsrc] = 1'b0;
      src_gap[gsrc] = $urandom_range(0, 12);
    end

    // Prefetch head. It is granted only in a cycle with no other grant and
    // then names its shared entry on the entry port, while a drop allocates
    // nothing.
    if (adm_pf_take) begin
      part_t p;
      int other;
      p = pf_head.part;
      if (!pf_valid) fail("prefetch head taken with none offered");
      if (!init_done) fail("prefetch head taken before initialization ends");
      if (gsrc < 0 && is_pool(int'(adm_entry))) begin
        e = int'(adm_entry);
        n_pf_grant++;
        if (trace)
          $display("%0d prefetch grant entry %0d line %0d part %0d pool free %0d passes %0d", cycle,
                   e, line_index(pf_head.addr), p, pool_free_count(), recent_passes());
        other = admissible_source(adm_now);
        if (other >= 0) fail($sformatf("prefetch granted while source %0d was admissible", other));
        if (ph[e] != M_FREE) fail($sformatf("prefetch got entry %0d, which is in use", e));
        if (pool_count(p) >= int'(slot_quota[p]) && cycle - config_changed > 2)
          fail($sformatf("prefetch over the quota of partition %0d", p));
        if (pool_free_count() - 1 < PF_FREE_AFTER)
          fail($sformatf("prefetch granted with %0d shared entries free", pool_free_count()));
        if (recent_passes() > PF_LOAD_LIMIT)
          fail($sformatf("prefetch granted after %0d passes in %0d cycles", recent_passes(),
                         PF_LOAD_CYCLES));
        n_admitted++;
        occupancy++;
        if (occupancy > max_occupancy) max_occupancy = occupancy;
        ph[e] = M_QUEUED;
        wt[e] = W_NONE;
        e_pass[e] = PASS_REQ;
        e_src[e] = PF;
        e_msg[e] = '0;
        e_msg[e].op = OP_PREFETCH;
        e_msg[e].addr = pf_head.addr;
        e_part[e] = p;
        e_line[e] = line_index(pf_head.addr);
        e_alloc[e] = cycle;
        e_timeout_seen[e] = 1'b0;
        e_to_made[e] = 1'b0;
        e_tok_seen[e] = 1'b0;
        e_holds[e] = 1'b0;
        e_displaced[e] = 1'b0;
        e_stolen_seen[e] = 1'b0;
        e_pf_cut[e] = 1'b0;
        e_wake_deadline[e] = -1;
        e_claim[e] = 1'b0;
        e_vic[e] = 1'b0;
        e_err_grant[e] = 1'b0;
        e_done_pend[e] = 0;
        e_nodata_pend[e] = 0;
        e_ack_due[e] = 1'b0;
      end else begin
        n_pf_quota_drop++;
        if (trace) $display("%0d prefetch dropped at the quota of partition %0d", cycle, p);
        if (pool_held_upper(p) < int'(slot_quota[p]) && cycle - config_changed > 2)
          fail($sformatf("prefetch of partition %0d dropped with %0d of its quota of %0d held", p,
                         pool_held_upper(p), slot_quota[p]));
      end
      pf_valid = 1'b0;
      pf_gap = $urandom_range(0, 6);
    end

    // The load flag holds a prefetch back only after more than PF_LOAD_LIMIT
    // passes in the last PF_LOAD_CYCLES cycles
    if (u_dut.u_checks.i_pf_load_block) begin
      n_pf_load_block++;
      if (recent_passes() <= PF_LOAD_LIMIT)
        fail($sformatf("prefetch held back by the load after %0d passes", recent_passes()));
    end
    for (int h = PF_LOAD_CYCLES - 1; h > 0; h--) pass_start_hist[h] = pass_start_hist[h-1];
    pass_start_hist[0] = issue_valid && issue_take;
    for (int s = 0; s < SRC; s++) begin
      if (!src_valid[s]) for (int t = 0; t < SRC; t++) passed[s][t] = 0;
      src_adm_prev[s] = adm_now[s];
      src_adm_start_prev[s] = src_adm_start[s];
      src_adm_start[s] = admissible_settled(s);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_res_free_start_prev[c] = core_res_free_start[c];
      core_res_free_start[c] = settled_free(2 * c) || settled_free(2 * c + 1);
    end

    // PutM beats
    if (putm_take) e_putm_beats[int'(putm_entry)][int'(putm_beat)] = 1'b1;

    // Drop the logs owed when the timeout was switched off, after a grace
    // for a log already on its way
    if (trk_timeout == 0 && cycle - timeout_off_cycle == TIMEOUT_OFF_GRACE + 1) begin
      if (to_entry.size() > 0)
        $display("tracker: cycle %0d, %0d timeout logs owed dropped with the timeout off", cycle,
                 to_entry.size());
      to_entry.delete();
      to_alloc.delete();
      to_addr.delete();
      to_due.delete();
      to_slow.delete();
      to_late.delete();
    end

    // Owe a timeout log for every live entry reaching the timeout
    if (trk_timeout != 0) begin
      for (int k = 0; k < N; k++) begin
        if (ph[k] != M_FREE && !e_timeout_seen[k] && !e_to_made[k] &&
            cycle - e_alloc[k] >= int'(trk_timeout)) begin
          e_to_made[k] = 1'b1;
          to_entry.push_back(k);
          to_alloc.push_back(e_alloc[k]);
          to_addr.push_back(e_msg[k].addr);
          to_due.push_back(TIMEOUT_LOG_BOUND +
                           (timeout_write_cycle > e_alloc[k] + int'(trk_timeout) ?
                            timeout_write_cycle : e_alloc[k] + int'(trk_timeout)));
          to_slow.push_back(1'b0);
          to_late.push_back(1'b0);
        end
      end
    end

    // Errors: the timeout report when the merge takes it, and protocol errors
    for (int k = 0; k < 2; k++) begin
      err_evt_t ev;
      ev = (k == 0) ? report : err;
      if (k == 0 ? !(report_valid && report_ready) : !err_valid) continue;
      if (ev.kind == ERR_TRK_TIMEOUT) begin
        int owed;
        e = int'(ev.info[TRK_ID_WIDTH-1:0]);
        n_timeouts++;
        e_log_cycle[e] = cycle;

        // Match the log owed for the live allocation of the entry, then an
        // older one of the same address, then any
        owed = -1;
        for (int i = 0; i < to_entry.size(); i++) begin
          if (to_entry[i] == e && ph[e] != M_FREE && to_alloc[i] == e_alloc[e] && to_addr[i] == ev.addr)
            owed = i;
        end
        for (int i = 0; i < to_entry.size() && owed < 0; i++) begin
          if (to_entry[i] == e && to_addr[i] == ev.addr) owed = i;
        end
        for (int i = 0; i < to_entry.size() && owed < 0; i++) begin
          if (to_entry[i] == e) owed = i;
        end

        if (trk_timeout == 0 && !(owed >= 0 && cycle - timeout_off_cycle <= TIMEOUT_OFF_GRACE)) begin
          fail("timeout reported with the timeout off");
        end else if (owed >= 0) begin
          if (ev.addr != to_addr[owed]) fail($sformatf("timeout log address wrong for entry %0d", e));
          if (to_alloc[owed] == e_alloc[e]) e_timeout_seen[e] = 1'b1;
          to_entry.delete(owed);
          to_alloc.delete(owed);
          to_addr.delete(owed);
          to_due.delete(owed);
          to_slow.delete(owed);
          to_late.delete(owed);
        end else if (ph[e] != M_FREE && e_timeout_seen[e]) begin
          fail($sformatf("timeout of entry %0d reported twice", e));
        end else if (ph[e] != M_FREE) begin
          fail($sformatf("entry %0d logged at age %0d, before the timeout of %0d", e,
                         cycle - e_alloc[e], trk_timeout));
        end else if (!e_timeout_seen[e] && cycle - e_alloc[e] >= int'(trk_timeout) &&
                     timeout_owed_from(e) <= e_free_cycle[e] + FREE_LAG &&
                     cycle <= timeout_owed_from(e) + (slow_recent() ? SLOW_LOG_BOUND : TIMEOUT_LOG_BOUND)) begin
          // Accept an entry freed here that reached the timeout at most a few
          // cycles later. The tracker frees one entry a cycle, lowest first,
          // and holds frees while a new timeout settles, so it can free up to
          // about seven cycles after the model and still owe the log, which
          // then waits its turn behind the other logs.
          if (ev.addr != e_msg[e].addr) fail($sformatf("timeout log address wrong for entry %0d", e));
          e_timeout_seen[e] = 1'b1;
        end else begin
          fail($sformatf("timeout of free entry %0d", e));
        end
      end else if (ev.kind == ERR_PROTOCOL) begin
        n_proto_err++;
        if (stray_pending == 0) fail("protocol error without a stray message");
        else stray_pending--;
      end else begin
        fail($sformatf("unexpected error kind %0d", ev.kind));
      end

    end
    if (stray_pending > 0 && cycle - stray_sent_cycle > 8) begin
      fail("stray CompAck was not logged as a protocol error");
      stray_pending = 0;
    end

    // Way releases
    if (release_valid) begin
      int s;
      s = int'(release_set);
      if (s >= NSETS || release_due[s] < 0) notes++;
      else release_due[s] = -1;
    end
    for (int s = 0; s < NSETS; s++) begin
      if (release_due[s] >= 0 && cycle - release_due[s] > 6) begin
        fail($sformatf("way release of set %0d not reported", s));
        release_due[s] = -1;
      end
    end

    // Busy mask against the claims of the last cycles
    for (int h = 7; h > 0; h--) claims_hist[h] = claims_hist[h-1];
    for (int h = 3; h > 0; h--) begin
      busy_set_hist[h] = busy_set_hist[h-1];
      busy_entry_hist[h] = busy_entry_hist[h-1];
    end
    busy_set_hist[0] = int'(busy_set);
    busy_entry_hist[0] = int'(busy_entry);
    for (int h = 3; h > 0; h--) claim_owners_hist[h] = claim_owners_hist[h-1];
    for (int s = 0; s < NSETS; s++) begin
      for (int w = 0; w < VIC_WAYS; w++) begin
        claims_hist[0][s][w] = 1'b0;
        claim_owners_hist[0][s][w] = '0;
      end
    end
    for (int k = 0; k < N; k++) begin
      if (ph[k] != M_FREE && e_claim[k]) begin
        claims_hist[0][e_claim_set[k]][e_claim_way[k]] = 1'b1;
        claim_owners_hist[0][e_claim_set[k]][e_claim_way[k]][k] = 1'b1;
      end
    end
    for (int s = 0; s < NSETS; s++) begin
      for (int w = 0; w < VIC_WAYS; w++) begin
        claims_hist[0][s][w] |= claim_pulse[s][w];
        claim_owners_hist[0][s][w] |= claim_owner_pulse[s][w];
        claim_pulse[s][w] = 1'b0;
        claim_owner_pulse[s][w] = '0;
      end
    end
    if (busy_set_hist[0] == busy_set_hist[1] && busy_entry_hist[0] == busy_entry_hist[1] &&
        busy_set_hist[1] == busy_set_hist[2] && busy_set_hist[2] == busy_set_hist[3] &&
        busy_entry_hist[1] == busy_entry_hist[3] && busy_entry_hist[2] == busy_entry_hist[3] &&
        busy_set_hist[1] < NSETS) begin
      int s;
      s = busy_set_hist[1];
      for (int w = 0; w < WAYS; w++) begin
        logic always_claimed;
        logic ever_claimed;
        logic [N-1:0] others;
        // Claimed by an entry other than the asking one in each of the four
        // cycles. The owners are kept per cycle because an entry that frees in
        // this cycle has already left the model when the mask is compared.
        others = '1;
        others[busy_entry_hist[1]] = 1'b0;
        always_claimed = w < VIC_WAYS;
        for (int h = 0; h < 4; h++)
          always_claimed &= w < VIC_WAYS && (claim_owners_hist[h][s][w % VIC_WAYS] & others) != '0;
        // A freed entry keeps its way for a few cycles in the tracker
        ever_claimed = 1'b0;
        for (int h = 0; h < 8; h++) ever_claimed |= w < VIC_WAYS && claims_hist[h][s][w];
        if (always_claimed && !busy_mask[w])
          fail($sformatf("claimed way %0d of set %0d missing from the busy mask", w, s));
        if (busy_mask[w] && !ever_claimed)
          fail($sformatf("way %0d of set %0d busy with no claim", w, s));
      end
    end

    // Bounds: entries freed, waits woken
    for (int k = 0; k < N; k++) begin
      if (ph[k] != M_FREE && cycle - e_alloc[k] > FREE_CHECK) begin
        fail($sformatf("entry %0d not freed %0d cycles after allocation (phase %0d wait %0d)", k,
                       FREE_CHECK, ph[k], wt[k]));
        e_alloc[k] = cycle;
      end
      if (ph[k] == M_QUEUED && e_wake_deadline[k] >= 0 && cycle > e_wake_deadline[k]) begin
        fail($sformatf("entry %0d (wait %0d, pass %0d) not issued within %0d cycles", k, wt[k],
                       e_pass[k], WAKE_CHECK));
        e_wake_deadline[k] = -1;
      end
      if (ph[k] == M_QUEUED && e_wake_deadline[k] < 0) begin
        if ((wt[k] == W_TOKEN && tok_avail[e_part[k]]) ||
            (wt[k] == W_RSP && rsp_slot_avail[e_src[k]]) || (wt[k] == W_WB && wb_slot_avail) ||
            ((wt[k] == W_LINK || wt[k] == W_NONE) && e_pass[k] == PASS_REQ &&
             holder_req[e_line[k]] < 0 && holder_vic[e_line[k]] < 0) ||
            (wt[k] == W_NONE && e_pass[k] != PASS_REQ))
          e_wake_deadline[k] = cycle + WAKE_CHECK;
      end
    end
    for (int i = 0; i < to_entry.size(); i++) begin
      if (report_slow && !to_slow[i]) begin
        to_slow[i] = 1'b1;
        n_timeouts_slow++;
      end
      if (!to_late[i] && cycle > to_due[i] + (to_slow[i] ? SLOW_LOG_BOUND - TIMEOUT_LOG_BOUND : 0)) begin
        fail($sformatf("entry %0d older than the timeout (allocated in cycle %0d, line %0d) was not logged within %0d cycles",
                       to_entry[i], to_alloc[i], line_index(to_addr[i]),
                       to_slow[i] ? SLOW_LOG_BOUND : TIMEOUT_LOG_BOUND));
        to_late[i] = 1'b1;
      end
    end

    // Record the lines held in this cycle
    for (int k = 0; k < N; k++) begin
      if (ph[k] != M_FREE) line_busy_cycle[e_line[k]] = cycle;
    end
    for (int i = 0; i < NLINES; i++) begin
      if (holder_vic[i] >= 0) line_busy_cycle[i] = cycle;
    end

    // Check the token waits. The output must be high when a miss of the
    // partition has waited over the whole window with no token offered since
    // it started, and low when none waited in the window. A miss that saw a
    // token and has not yet run again may be counted either way.
    for (int h = TOKEN_WAIT_SLACK; h > 0; h--) begin
      tok_wait_hist[h] = tok_wait_hist[h-1];
      tok_strict_hist[h] = tok_strict_hist[h-1];
      tok_low_hist[h] = tok_low_hist[h-1];
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      tok_wait_hist[0][p] = 1'b0;
      tok_strict_hist[0][p] = 1'b0;
      tok_low_hist[0][p] = !tok_avail[p];
    end
    for (int k = 0; k < N; k++) begin
      if (ph[k] == M_QUEUED && wt[k] == W_TOKEN) begin
        if (tok_avail[e_part[k]]) e_tok_seen[k] = 1'b1;
        tok_wait_hist[0][e_part[k]] = 1'b1;
        if (!e_tok_seen[k]) tok_strict_hist[0][e_part[k]] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic any_wait;
      logic held_wait;
      any_wait = 1'b0;
      held_wait = 1'b1;
      for (int h = 0; h <= TOKEN_WAIT_SLACK; h++) begin
        any_wait |= tok_wait_hist[h][p];
        held_wait &= tok_strict_hist[h][p] && tok_low_hist[h][p];
      end
      if (tok_wait[p]) n_tok_wait_cycles++;
      if (held_wait) n_tok_wait_held++;
      if (held_wait && !tok_wait[p]) begin
        if (!tok_wait_missed[p])
          fail($sformatf("partition %0d has a miss waiting for a token and its token wait is low", p));
        tok_wait_missed[p] = 1'b1;
      end else begin
        tok_wait_missed[p] = 1'b0;
      end
      if (tok_wait[p] && !any_wait) begin
        if (!tok_wait_stray[p])
          fail($sformatf("token wait of partition %0d high with no miss of it waiting", p));
        tok_wait_stray[p] = 1'b1;
      end else begin
        tok_wait_stray[p] = 1'b0;
      end
    end

    // Match each maintenance done pulse to a freed maintenance entry
    if (mnt_done) begin
      n_mnt_done++;
      if (mnt_free_q.size() == 0) fail("maintenance done pulse with no maintenance entry freed");
      else void'(mnt_free_q.pop_front());
    end
    if (mnt_free_q.size() > 0 && cycle - mnt_free_q[0] > MNT_DONE_SLACK) begin
      fail($sformatf("maintenance entry freed in cycle %0d not reported done", mnt_free_q[0]));
      void'(mnt_free_q.pop_front());
    end

    // Match each I/O done report to a freed I/O entry, in order
    if (io_done_valid) begin
      n_io_done++;
      if (io_free_q.size() == 0) begin
        fail("I/O done report with no I/O entry freed");
      end else begin
        // Match by entry, since the tracker frees one entry a cycle, lowest
        // first, and so can report entries freed together in another order
        int match;
        match = -1;
        for (int i = 0; i < io_free_entry_q.size() && match < 0; i++) begin
          if (io_free_entry_q[i] == int'(io_done_entry)) match = i;
        end
        if (match < 0) begin
          fail($sformatf("I/O done report names entry %0d, entry %0d freed", io_done_entry,
                         io_free_entry_q[0]));
          match = 0;
        end
        io_free_q.delete(match);
        io_free_entry_q.delete(match);
      end
    end
    if (io_free_q.size() > 0 && cycle - io_free_q[0] > MNT_DONE_SLACK) begin
      fail($sformatf("I/O entry freed in cycle %0d not reported done", io_free_q[0]));
      void'(io_free_q.pop_front());
      void'(io_free_entry_q.pop_front());
    end
  endtask

  // ---------------------------------------------------------------------
  // Per-cycle driving
  // ---------------------------------------------------------------------

  // The report port was slowed within the last slow bound
  function automatic logic slow_recent();
    return report_slow || cycle - report_slow_end <= SLOW_LOG_BOUND;
  endfunction

  // Windows in which only the prefetch queue sends, so that the bank goes
  // idle and prefetches are granted
  function automatic logic quiet();
    return cycle % 2000 >= 1800;
  endfunction

  task automatic drive();
    init_done = rst_n && cycle > 20;
    // Take timeout reports in one cycle of four while other errors flood the
    // bank's error merge
    report_ready = !report_slow || cycle % REPORT_SLOWDOWN == 0;
    // Sources
    for (int s = 0; s < SRC; s++) begin
      if (!src_valid[s] && traffic_on && !quiet()) begin
        if (src_gap[s] > 0) src_gap[s]--;
        else begin
          src_valid[s] = 1'b1;
          src_msg[s] = new_msg(s);
          src_since[s] = cycle;
        end
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      adm_core_valid[c] = src_valid[c];
      adm_core[c] = src_valid[c] ? src_msg[c] : adm_msg_t'($urandom);
    end
    adm_io_valid = src_valid[ADM_SRC_IO];
    adm_io = src_valid[ADM_SRC_IO] ? src_msg[ADM_SRC_IO] : adm_msg_t'($urandom);
    adm_maint_valid = src_valid[ADM_SRC_MAINT];
    adm_maint = src_valid[ADM_SRC_MAINT] ? src_msg[ADM_SRC_MAINT] : adm_msg_t'($urandom);
    if (!pf_valid && traffic_on) begin
      if (pf_gap > 0) pf_gap--;
      else begin
        pf_valid = 1'b1;
        pf_head.addr = mk_line($urandom_range(NLINES - 1));
        pf_head.part = part_t'($urandom_range(NUM_PARTS - 1));
      end
    end
    adm_pf_valid = pf_valid;
    adm_pf = pf_valid ? pf_head : pf_req_t'({$urandom, $urandom});

    // PutM beats follow the grant
    putm_take = 1'b0;
    putm_entry = '0;
    putm_beat = 1'b0;
    if (putm_q_entry.size() > 0 && $urandom_range(3) != 0) begin
      int e;
      e = putm_q_entry[0];
      putm_take = 1'b1;
      putm_entry = trk_id_t'(e);
      putm_beat = e_putm_beats[e][0];
      if (e_putm_beats[e][0]) void'(putm_q_entry.pop_front());
    end

    // Refill beats
    fill_take = 1'b0;
    fill_entry = '0;
    fill_beat = 1'b0;
    fill_err = 1'b0;
    for (int i = 0; i < fill_q_entry.size(); i++) begin
      if (fill_q_due[i] <= cycle) begin
        int e;
        e = fill_q_entry[i];
        fill_take = 1'b1;
        fill_entry = trk_id_t'(e);
        fill_beat = e_fill_beats[e] == 1;
        fill_err = fill_q_err[i] && e_fill_beats[e] == 0;
        if (e_fill_beats[e] == 1) begin
          fill_q_entry.delete(i);
          fill_q_due.delete(i);
          fill_q_err.delete(i);
        end
        break;
      end
    end

    // Data array completions
    done_valid = 1'b0;
    done_entry = '0;
    done_kind = DC_READ_RSP;
    done_err = 1'b0;
    for (int i = 0; i < done_q_entry.size(); i++) begin
      if (done_q_due[i] <= cycle) begin
        done_valid = 1'b1;
        done_entry = trk_id_t'(done_q_entry[i]);
        done_kind = data_cmd_e'(done_q_kind[i]);
        done_err = done_q_err[i];
        done_q_entry.delete(i);
        done_q_kind.delete(i);
        done_q_due.delete(i);
        done_q_err.delete(i);
        break;
      end
    end

    // CompAcks once the grant has reached the core
    for (int e = 0; e < N; e++) begin
      if (ph[e] == M_ACK && e_ack_due[e] && e_done_pend[e] == 0 && e_nodata_pend[e] == 0) begin
        rsp_t m;
        m.core = e_src[e];
        m.entry = e;
        m.op = RSPUP_COMP_ACK;
        m.recall = 1'b0;
        m.due = cycle + $urandom_range(1, timeout_phase ? TIMEOUT_CYCLES + 60 : 30);
        m.d0 = '0;
        m.d1 = '0;
        rsp_q.push_back(m);
        e_ack_due[e] = 1'b0;
      end
    end

    // Stray CompAck to an entry that waits for none. A response offered and
    // not yet taken stays at the head, since the channel must hold it.
    if (traffic_on && stray_pending == 0 && rsp_beat == 0 && !rsp_held && $urandom_range(999) < 3) begin
      for (int e = 0; e < N; e++) begin
        if (ph[e] == M_QUEUED && wt[e] == W_LINK) begin
          rsp_t m;
          m.core = -1;
          m.entry = e;
          m.op = RSPUP_COMP_ACK;
          m.recall = 1'b0;
          m.due = cycle;
          m.d0 = '0;
          m.d1 = '0;
          rsp_q.push_front(m);
          stray_pending = 1;
          stray_sent_cycle = cycle;
          break;
        end
      end
    end

    // Response channel: the head message once due, beats back to back
    rspup_valid = 1'b0;
    rspup_core = '0;
    rspup = '0;
    rspup_beat = 1'b0;
    if (rsp_q.size() > 0) begin
      // Bring a due message forward unless a data message is half sent
      if (rsp_beat == 0 && rsp_q[0].due > cycle) begin
        for (int i = 1; i < rsp_q.size(); i++) begin
          if (rsp_q[i].due <= cycle) begin
            rsp_t m;
            m = rsp_q[i];
            rsp_q.delete(i);
            rsp_q.push_front(m);
            break;
          end
        end
      end
      if (rsp_q[0].due <= cycle || rsp_beat == 1) begin
        rspup_valid = 1'b1;
        rspup_core = CORE_ID_WIDTH'(rsp_q[0].core < 0 ? $urandom_range(7) : rsp_q[0].core);
        rspup.op = rsp_q[0].op;
        rspup.l2_txn.bank = BANK_ID_WIDTH'(BANK);
        rspup.l2_txn.entry = trk_id_t'(rsp_q[0].entry);
        rspup_beat = rsp_beat[0];
        rspup.data = rsp_beat ? rsp_q[0].d1 : rsp_q[0].d0;
      end
    end

    // Neighbour readiness and resources
    lb_snp_ready = $urandom_range(9) != 0;
    wbd_busy = $urandom_range(4) == 0;
    fwd_ready = $urandom_range(4) != 0;
    nodata_ready = $urandom_range(4) != 0;
    issue_ready = $urandom_range(9) != 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if ($urandom_range(19) == 0) tok_avail[p] = !tok_avail[p];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if ($urandom_range(19) == 0) rsp_slot_avail[c] = !rsp_slot_avail[c];
    end
    if ($urandom_range(19) == 0) wb_slot_avail = !wb_slot_avail;
    if (!traffic_on) begin
      tok_avail = '1;
      rsp_slot_avail = '1;
      wb_slot_avail = 1'b1;
    end

    // Busy mask request, held for four cycles
    if (cycle % 4 == 0) begin
      busy_set = MAX_SET_BITS'($urandom_range(NSETS - 1));
      busy_entry = trk_id_t'($urandom_range(N - 1));
    end

    // Pipeline result at its stage
    res_valid = 1'b0;
    res = '0;
    if (pipe_due.size() > 0 && pipe_due[0] <= cycle) begin
      result_t r;
      int e;
      e = pipe_entry[0];
      make_result(e, pipe_pass[0], r);
      res_valid = 1'b1;
      res = r;
    end
  endtask

  // ---------------------------------------------------------------------
  // Clock, reset and run
  // ---------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Atomic admission against the operand slots. An atomic waits while no
  // slot is free and other sources pass it, a malformed atomic needs no slot,
  // and the slot offered at the grant reaches the atomic's issue.
  task automatic t_atomic_admit();
    int granted[NUM_CORES];
    bit issued;
    adm_core_valid = '0;
    adm_io_valid = 1'b0;
    adm_maint_valid = 1'b0;
    adm_pf_valid = 1'b0;
    at_free = 1'b0;
    at_slot = AT_SLOT_WIDTH'(5);
    issue_ready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (24) begin
      @(negedge clk);
      cycle++;
      init_done = cycle > 20;
    end
    $display("tracker: atomic admission, every operand slot taken");
    for (int c = 0; c < NUM_CORES; c++) begin
      granted[c] = -1;
      adm_core[c] = '0;
      adm_core[c].addr = line_addr_t'(64 + c * NUM_BANKS);
      adm_core[c].txn = core_txn_t'(c + 1);
    end
    adm_core[0].op = OP_ATOMIC;
    adm_core[1].op = OP_ATOMIC_BAD;
    adm_core[2].op = OP_READ_SHARED;
    adm_core_valid[2:0] = 3'b111;

    // Read each grant between the edges, before the edge that takes it
    for (int t = 0; t < 40; t++) begin
      #1;
      for (int c = 0; c < 3; c++) begin
        if (adm_core_grant[c]) begin
          granted[c] = int'(adm_entry);
          if (at_alloc != (c == 0)) fail($sformatf("slot allocation %0b on a grant to core %0d", at_alloc, c));
        end
      end
      if (at_alloc && !adm_core_grant[0]) fail("slot allocated without an atomic's grant");
      @(negedge clk);
      cycle++;
      for (int c = 0; c < 3; c++) if (granted[c] >= 0) adm_core_valid[c] = 1'b0;
    end
    if (granted[0] >= 0) fail("atomic granted with no operand slot free");
    if (granted[1] < 0) fail("malformed atomic held back by the operand slots");
    if (granted[2] < 0) fail("read held back behind a waiting atomic");

    $display("tracker: atomic admission, a slot frees");
    at_free = 1'b1;
    issued = 1'b0;
    for (int t = 0; t < 40 && !issued; t++) begin
      #1;
      if (adm_core_grant[0]) begin
        granted[0] = int'(adm_entry);
        if (!at_alloc) fail("atomic granted without its slot allocation");
      end
      if (granted[0] >= 0 && issue_valid && int'(issue.entry) == granted[0]) begin
        issued = 1'b1;
        if (issue.op != OP_ATOMIC || issue.at_slot != AT_SLOT_WIDTH'(5))
          fail($sformatf("atomic issued as op %0d with slot %0d", issue.op, issue.at_slot));
      end
      @(negedge clk);
      cycle++;
      if (granted[0] >= 0) begin
        adm_core_valid[0] = 1'b0;
        at_slot = '0;
      end
    end
    if (granted[0] < 0) fail("atomic not granted once a slot was free");
    if (!issued) fail("atomic not issued");
    if (granted[0] >= TRK_RESERVED_PER_CORE)
      fail($sformatf("atomic took entry %0d, not its core's reserved one", granted[0]));
    if (errors == 0) $display("tracker: TEST PASSED");
    else $display("tracker: TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  initial begin
    int drain_start;
    string test_name;
    trace = $test$plusargs("trace");
    // Diagnostic only: keep victims off the line issued at the same edge, to
    // look past the known failure of that case
    avoid_same_edge = $test$plusargs("avoid_same_edge_victim");
    errors = 0;
    notes = 0;
    cycle = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    traffic_on = 1'b0;
    timeout_phase = 1'b0;
    report_slow = 1'b0;
    report_slow_end = -1000;
    trk_timeout = '0;
    timeout_write_cycle = 0;
    timeout_off_cycle = -1000;
    n_timeouts_slow = 0;
    n_mnt_done = 0;
    n_io_done = 0;
    n_tok_wait_cycles = 0;
    n_tok_wait_held = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      tok_wait_missed[p] = 1'b0;
      tok_wait_stray[p] = 1'b0;
      for (int h = 0; h <= TOKEN_WAIT_SLACK; h++) begin
        tok_wait_hist[h][p] = 1'b0;
        tok_strict_hist[h][p] = 1'b0;
        tok_low_hist[h][p] = 1'b0;
      end
    end
    tok_avail = '1;
    rsp_slot_avail = '1;
    wb_slot_avail = 1'b1;
    busy_set = '0;
    busy_entry = '0;
    issue_ready = 1'b0;
    rsp_beat = 0;
    rsp_held = 1'b0;
    stray_pending = 0;
    stray_sent_cycle = 0;
    occupancy = 0;
    max_occupancy = 0;
    max_entry_age = 0;
    n_admitted = 0;
    n_completed = 0;
    pf_valid = 1'b0;
    pf_gap = 0;
    pf_head = '0;
    for (int h = 0; h < PF_LOAD_CYCLES; h++) pass_start_hist[h] = 1'b0;
    for (int i = 0; i < NLINES; i++) line_busy_cycle[i] = -1000;
    n_pf_grant = 0;
    n_pf_quota_drop = 0;
    n_pf_busy_drop = 0;
    n_pf_cut = 0;
    n_pf_pass_drop = 0;
    n_pf_miss = 0;
    n_pf_fill = 0;
    n_pf_load_block = 0;
    n_pf_stolen = 0;
    for (int s = 0; s < SRC; s++) begin
      src_valid[s] = 1'b0;
      src_gap[s] = $urandom_range(3);
      src_adm_prev[s] = 1'b0;
      src_adm_start[s] = 1'b0;
      src_adm_start_prev[s] = 1'b0;
      grant_count[s] = 0;
      for (int t = 0; t < SRC; t++) passed[s][t] = 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_res_free_start[c] = 1'b0;
      core_res_free_start_prev[c] = 1'b0;
    end
    for (int e = 0; e < N; e++) begin
      e_free_cycle[e] = -100;
      e_log_cycle[e] = -100;
      e_timeout_seen[e] = 1'b0;
      e_to_made[e] = 1'b0;
      e_conflict[e] = -1;
      e_pf_cut[e] = 1'b0;
      e_src[e] = 0;
      ph[e] = M_FREE;
      wt[e] = W_NONE;
      e_claim[e] = 1'b0;
      e_vic[e] = 1'b0;
      e_holds[e] = 1'b0;
      e_done_pend[e] = 0;
      e_nodata_pend[e] = 0;
    end
    for (int i = 0; i < NLINES; i++) begin
      holder_req[i] = -1;
      holder_vic[i] = -1;
    end
    for (int s = 0; s < NSETS; s++) begin
      release_due[s] = -1;
      for (int w = 0; w < VIC_WAYS; w++) content[s][w] = (w < 3) ? s * NTAGS + w : -1;
    end
    for (int h = 0; h < 4; h++) begin
      busy_set_hist[h] = 0;
      busy_entry_hist[h] = 0;
    end
    for (int h = 0; h < 8; h++) begin
      for (int s = 0; s < NSETS; s++) for (int w = 0; w < VIC_WAYS; w++) claims_hist[h][s][w] = 1'b0;
    end
    for (int s = 0; s < NSETS; s++) begin
      for (int w = 0; w < VIC_WAYS; w++) begin
        claim_pulse[s][w] = 1'b0;
        claim_owner_pulse[s][w] = '0;
        for (int h = 0; h < 4; h++) claim_owners_hist[h][s][w] = '0;
      end
    end
    at_free = 1'b1;
    at_slot = '0;
    new_config();
    drive();
    if ($value$plusargs("TEST=%s", test_name) && test_name == "atomic_admit") begin
      t_atomic_admit();
    end

    // Reset, then initialization with sources already waiting
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    traffic_on = 1'b1;
    $display("tracker: reset released, traffic starts before initialization ends");
    repeat (20) begin
      @(negedge clk);
      cycle++;
      drive();
      #4;
      sample();
    end

    while (cycle < TRAFFIC_CYCLES + 20) begin
      @(negedge clk);
      cycle++;
      if (cycle % 4000 == 0) begin
        new_config();
        $display("tracker: cycle %0d, %0d admitted, %0d completed, %0d errors, new partition config",
                 cycle, n_admitted, n_completed, errors);
      end
      // Set the timeout, lower it, then switch it off
      if (cycle == TRAFFIC_CYCLES / 2) begin
        timeout_phase = 1'b1;
        trk_timeout = 32'(TIMEOUT_CYCLES);
        timeout_write_cycle = cycle;
        $display("tracker: cycle %0d, tracker timeout set to %0d cycles", cycle, TIMEOUT_CYCLES);
      end
      if (cycle == TRAFFIC_CYCLES * 5 / 8) begin
        report_slow = 1'b1;
        $display("tracker: cycle %0d, timeout reports taken one cycle in %0d", cycle, REPORT_SLOWDOWN);
      end
      if (cycle == TRAFFIC_CYCLES * 11 / 16) begin
        report_slow = 1'b0;
        report_slow_end = cycle;
        $display("tracker: cycle %0d, timeout reports taken every cycle", cycle);
      end
      if (cycle == TRAFFIC_CYCLES * 3 / 4) begin
        trk_timeout = 32'(TIMEOUT_LOWER_CYCLES);
        timeout_write_cycle = cycle;
        $display("tracker: cycle %0d, tracker timeout lowered to %0d cycles", cycle, TIMEOUT_LOWER_CYCLES);
      end
      if (cycle == TRAFFIC_CYCLES * 11 / 12) begin
        trk_timeout = '0;
        timeout_off_cycle = cycle;
        $display("tracker: cycle %0d, tracker timeout off", cycle);
      end
      drive();
      #4;
      sample();
      if (errors > 20) break;
    end

    // Drain
    traffic_on = 1'b0;
    $display("tracker: cycle %0d, traffic stops, draining", cycle);
    drain_start = cycle;
    while (cycle < drain_start + DRAIN_CYCLES) begin
      logic busy;
      @(negedge clk);
      cycle++;
      drive();
      #4;
      sample();
      busy = 1'b0;
      for (int s = 0; s < SRC; s++) busy |= src_valid[s];
      busy |= pf_valid;
      for (int e = 0; e < N; e++) busy |= ph[e] != M_FREE;
      busy |= rsp_q.size() > 0;
      busy |= nd_entry.size() > 0;
      busy |= mnt_free_q.size() > 0 || io_free_q.size() > 0;
      if (!busy) break;
      if (errors > 20) break;
    end
    for (int s = 0; s < SRC; s++) if (src_valid[s]) fail($sformatf("source %0d never granted", s));
    if (pf_valid) fail("prefetch head never taken");
    // Fail timeout logs never sent, unless already failed as late
    for (int i = 0; i < to_entry.size(); i++) begin
      if (!to_late[i])
        fail($sformatf("timeout of entry %0d allocated in cycle %0d never logged", to_entry[i], to_alloc[i]));
    end
    for (int e = 0; e < N; e++) begin
      if (ph[e] != M_FREE)
        fail($sformatf("entry %0d still live after the drain (phase %0d wait %0d pass %0d)", e, ph[e], wt[e],
                       e_pass[e]));
    end
    repeat (10) begin
      @(negedge clk);
      cycle++;
      drive();
      #4;
      sample();
      if (issue_valid || fwd_valid || nodata_valid || lb_snp_valid || snp_wbd_valid || wb_commit_valid ||
          tok_wait != '0 || mnt_done)
        fail("tracker output active after the drain");
    end
    if (n_admitted != n_completed)
      fail($sformatf("%0d messages admitted, %0d completed", n_admitted, n_completed));
    if (n_snp_by_way == 0) fail("no set and way entry snooped");
    if (n_stash_fill == 0) fail("no stash miss filled from the port");
    if (n_pf_grant == 0 || n_pf_quota_drop == 0 || n_pf_busy_drop == 0 || n_pf_fill == 0 ||
        n_pf_load_block == 0)
      fail("prefetch grants, quota drops, busy drops, fills or load holds not reached");

    $display("tracker: %0d admitted, %0d completed, %0d issues, %0d commits, %0d snoops, %0d snoop answers",
             n_admitted, n_completed, n_issue, n_commits, n_fwd, n_snoop_resp);
    $display("tracker: results relink %0d replay %0d token %0d set %0d rsp %0d wb %0d", n_res[RES_RELINK],
             n_res[RES_REPLAY], n_res[RES_WAIT_TOKEN], n_res[RES_WAIT_SET], n_res[RES_WAIT_RSP],
             n_res[RES_WAIT_WB]);
    $display("tracker: stolen pulses %0d, relinks after stolen %0d, timeouts %0d (%0d owed while reports were slowed), protocol errors %0d",
             n_stolen_pulses, n_relink_stolen, n_timeouts, n_timeouts_slow, n_proto_err);
    $display("tracker: I/O grants beyond quota %0d, peak occupancy %0d, oldest entry %0d cycles, notes %0d",
             n_io_over_quota, max_occupancy, max_entry_age, notes);
    $display("tracker: maintenance done pulses %0d, I/O done reports %0d, token wait high %0d and required %0d partition cycles",
             n_mnt_done, n_io_done, n_tok_wait_cycles, n_tok_wait_held);
    $display("tracker: set and way entries snooping with their way's line %0d", n_snp_by_way);
    $display("tracker: stash misses filled from the port %0d", n_stash_fill);
    $display("tracker: prefetches granted %0d, dropped at quota %0d, dropped at the CAM %0d, cut by a victim %0d",
             n_pf_grant, n_pf_quota_drop, n_pf_busy_drop, n_pf_cut);
    $display("tracker: prefetch passes dropped %0d (%0d stolen), misses %0d, fills %0d",
             n_pf_pass_drop, n_pf_stolen, n_pf_miss, n_pf_fill);
    $display("tracker: cycles in which the load flag held a prefetch back %0d", n_pf_load_block);
    for (int k = 0; k < 3; k++) begin
      string line;
      line = "";
      for (int f = 0; f <= TRK_POOL_SIZE; f++) line = {line, $sformatf(" %0d", pool_free_hist[k][f])};
      $display("tracker: shared grants to %s by free shared entries 0..16:%s",
               k == 0 ? "cores" : k == 1 ? "I/O" : "maintenance", line);
    end
    if (errors == 0) $display("tracker: TEST PASSED");
    else $display("tracker: TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tracker: watchdog expired");
  end

  // ---------------------------------------------------------------------
  // Interface assertions
  // ---------------------------------------------------------------------

  logic [SRC-1:0] grants;
  assign grants = {adm_maint_grant, adm_io_grant, adm_core_grant};

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants))
  else $error("tracker: more than one admission grant");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grants & ~{adm_maint_valid, adm_io_valid, adm_core_valid}) == '0)
  else $error("tracker: grant without a request");

  a_no_grant_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> grants == '0)
  else $error("tracker: grant before initialization ends");

  // The way of a pass that claims none is not checked for unknown bits
  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> !$isunknown({issue.entry, issue.pass, issue.op, issue.addr, issue.src, issue.txn,
                                 issue.part, issue.by_way, issue.snoop_data, issue.owner_kept,
                                 issue.fill_err, issue.err_grant}))
  else $error("tracker: issue carries unknown bits");

  a_fwd_known :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid |-> !$isunknown({fwd_core, fwd}))
  else $error("tracker: snoop carries unknown bits");

  a_fwd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid && !fwd_ready |=> fwd_valid && $stable({fwd_core, fwd}))
  else $error("tracker: snoop withdrawn or changed before it was taken");

  a_nodata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    nodata_valid && !nodata_ready |=> nodata_valid && $stable({nodata_core, nodata_hdr}))
  else $error("tracker: response without data withdrawn before it was taken");

  a_lb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_snp_valid && !lb_snp_ready |=> lb_snp_valid)
  else $error("tracker: snoop data beat withdrawn before it was taken");

  a_wbd_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) snp_wbd_valid |-> !wbd_busy)
  else $error("tracker: recall data sent while the writeback path is busy");

  a_stolen_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stolen))
  else $error("tracker: stolen vector unknown");

endmodule
