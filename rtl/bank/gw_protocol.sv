// Bank protocol engine

module gw_protocol
  import gw_pkg::*;
  import gw_bank_pkg::*;
(
    input pass_e                          i_pass,
    input bank_op_e                       i_op,
    input logic       [ADM_SRC_WIDTH-1:0] i_src,
    input logic                           i_by_way,
    input logic                           i_hit,
    input logic                           i_hit_locked,
    input way_state_t                     i_state,
    input sharers_t                       i_sharers,
    input logic                           i_set_retired,
    input logic                           i_snoop_data,
    input logic                           i_owner_kept,
    input logic                           i_fill_err,

    output action_t o_act
);

  logic                          from_core;
  logic      [CORE_ID_WIDTH-1:0] core;
  sharers_t                      requester;
  sharers_t                      others;
  logic                          listed;
  logic                          owned;
  logic                          retired;
  logic                          unique_op;
  rspdn_op_e                     miss_rsp;

  assign from_core = int'(i_src) < NUM_CORES;
  assign core      = i_src[CORE_ID_WIDTH-1:0];
  assign requester = from_core ? sharers_t'(1) << core : '0;
  assign others    = i_sharers & ~requester;
  assign listed    = i_hit && (i_sharers & requester) != '0;
  assign owned     = i_hit && i_state.dir == DIR_X;
  assign retired   = !i_state.valid && i_state.dirty;
  assign unique_op = i_op == OP_READ_UNIQUE || i_op == OP_UPGRADE;
  assign miss_rsp  = unique_op ? RSPDN_DATA_M : RSPDN_DATA_E;

  // Grant from the array with a new directory entry
  function automatic action_t grant_array(action_t act, rspdn_op_e rsp_op, dir_state_e dir,
                                          sharers_t sharers, logic dirty);
    action_t result;
    result                 = act;
    result.claim           = 1'b1;
    result.rsp             = 1'b1;
    result.rsp_op          = rsp_op;
    result.dc              = 1'b1;
    result.dc_kind         = DC_READ_RSP;
    result.upd             = 1'b1;
    result.upd_state.valid = 1'b1;
    result.upd_state.dirty = dirty;
    result.upd_state.dir   = dir;
    result.upd_sharers     = sharers;
    result.touch           = 1'b1;
    result.next            = NX_ACK;
    return result;
  endfunction

  // Write a whole line for the I/O port, leaving it dirty with no L1 copy
  function automatic action_t io_write(action_t act, data_cmd_e kind);
    action_t result;
    result                 = act;
    result.claim           = 1'b1;
    result.dc              = 1'b1;
    result.dc_kind         = kind;
    result.upd             = 1'b1;
    result.upd_state.valid = 1'b1;
    result.upd_state.dirty = 1'b1;
    result.upd_state.dir   = DIR_I;
    result.upd_sharers     = '0;
    result.touch           = 1'b1;
    result.next            = NX_FREE;
    return result;
  endfunction

  // Perform an atomic and answer with the line as it was. Over an array line
  // that was clean the entry keeps the line until the command is done,
  // because a bad word there sends the atomic back as a miss.
  function automatic action_t atomic(action_t act, data_cmd_e kind, logic clean_base);
    action_t result;
    result            = io_write(act, kind);
    result.rsp        = 1'b1;
    result.rsp_op     = RSPDN_ATOMIC_DATA;
    result.clean_base = clean_base;
    result.early      = !clean_base;
    return result;
  endfunction

  // Answer an atomic with the error flag and no data
  function automatic action_t atomic_err(action_t act);
    action_t result;
    result         = act;
    result.rsp     = 1'b1;
    result.rsp_op  = RSPDN_ATOMIC_DATA;
    result.rsp_err = 1'b1;
    result.io_err  = 1'b1;
    result.dc      = 1'b1;
    result.dc_kind = DC_LB_RSP;
    result.next    = NX_FREE;
    return result;
  endfunction

  // Claim the way and snoop the L1 copies first
  function automatic action_t snoop(action_t act, sharers_t mask, fwd_op_e op);
    action_t result;
    result            = act;
    result.claim      = 1'b1;
    result.snoop_mask = mask;
    result.snoop_op   = op;
    result.next       = NX_SNOOP;
    return result;
  endfunction

  always_comb begin
    o_act             = '0;
    o_act.rsp_op      = RSPDN_DATA_E;
    o_act.nodata_op   = RSPDN_WB_ACK;
    o_act.dc_kind     = DC_READ_RSP;
    o_act.snoop_op    = FWD_SNP_SHARED;
    o_act.next        = NX_FREE;
    o_act.upd_state   = i_state;
    o_act.upd_sharers = i_sharers;

    case (i_pass)

      // First pass of a request. A set and way operation waits for a claim
      // on its way even when the way holds no valid line, because a refill
      // may be about to install one there.
      PASS_REQ: begin
        o_act.uses_way = (i_hit || i_by_way) && i_op != OP_ATOMIC_BAD;
        case (i_op)
          OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE: begin
            if (!i_hit && i_set_retired) begin
              o_act.rsp       = 1'b1;
              o_act.rsp_op    = miss_rsp;
              o_act.rsp_err   = 1'b1;
              o_act.err_grant = 1'b1;
              o_act.dc        = 1'b1;
              o_act.dc_kind   = DC_LB_RSP;
              o_act.next      = NX_ACK;
            end else if (!i_hit) begin
              o_act.miss = 1'b1;
              o_act.next = NX_MISS;
            end else if (owned && listed) begin
              o_act.proto_err = 1'b1;
            end else if (owned) begin
              o_act = snoop(o_act, i_sharers, unique_op ? FWD_SNP_INV : FWD_SNP_SHARED);
            end else if (i_state.dir == DIR_S && !unique_op) begin
              o_act = grant_array(o_act, RSPDN_DATA_S, DIR_S, i_sharers | requester, i_state.dirty);
            end else if (i_state.dir == DIR_S && others != '0) begin
              o_act = snoop(o_act, others, FWD_SNP_INV);
            end else if (i_state.dir == DIR_S && listed) begin
              o_act.claim         = 1'b1;
              o_act.nodata        = 1'b1;
              o_act.nodata_op     = RSPDN_GRANT_M;
              o_act.upd           = 1'b1;
              o_act.upd_state.dir = DIR_X;
              o_act.upd_sharers   = requester;
              o_act.touch         = 1'b1;
              o_act.next          = NX_ACK;
            end else begin
              o_act = grant_array(o_act, unique_op ? RSPDN_DATA_M : RSPDN_DATA_E, DIR_X, requester,
                                  i_state.dirty);
            end
          end

          OP_EVICT: begin
            if (listed) begin
              o_act.upd         = 1'b1;
              o_act.upd_sharers = others;
              if (others == '0) begin
                o_act.upd_state.dir = DIR_I;
              end
            end
          end

          OP_PUTM: begin
            o_act.nodata    = 1'b1;
            o_act.nodata_op = RSPDN_WB_ACK;
            o_act.next      = NX_FREE;
            if (owned && listed) begin
              o_act.claim           = 1'b1;
              o_act.dc              = 1'b1;
              o_act.dc_kind         = DC_WRITE;
              o_act.upd             = 1'b1;
              o_act.upd_state.dirty = 1'b1;
              o_act.upd_state.dir   = DIR_I;
              o_act.upd_sharers     = '0;
            end else if (!i_hit && i_set_retired) begin
              o_act.putm_lost = 1'b1;
            end
          end

          // A read miss fetches the line into the line buffer and installs
          // nothing, so it needs a token but no victim
          OP_IO_READ: begin
            if (!i_hit && i_set_retired) begin
              o_act.err_grant = 1'b1;
              o_act.io_err    = 1'b1;
              o_act.dc        = 1'b1;
              o_act.dc_kind   = DC_LB_IO;
            end else if (!i_hit) begin
              o_act.refill_only = 1'b1;
              o_act.next        = NX_MISS;
            end else if (owned) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_SHARED);
            end else begin
              o_act.claim   = 1'b1;
              o_act.dc      = 1'b1;
              o_act.dc_kind = DC_READ_IO;
              o_act.touch   = 1'b1;
            end
          end

          // A full-line write miss goes to memory through a writeback slot
          OP_IO_WRITE_FULL: begin
            if (!i_hit && i_set_retired) begin
              o_act.err_grant = 1'b1;
            end else if (!i_hit) begin
              o_act.wb_only = 1'b1;
              o_act.dc      = 1'b1;
              o_act.dc_kind = DC_IO_WB;
              o_act.next    = NX_MISS;
            end else if (i_sharers != '0) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_INV);
            end else begin
              o_act = io_write(o_act, DC_IO_WRITE);
            end
          end

          // A partial write miss allocates like a core miss and merges in
          // the fill pass
          OP_IO_WRITE_PART: begin
            if (!i_hit && i_set_retired) begin
              o_act.err_grant = 1'b1;
            end else if (!i_hit) begin
              o_act.miss = 1'b1;
              o_act.next = NX_MISS;
            end else if (i_sharers != '0) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_INV);
            end else begin
              o_act            = io_write(o_act, DC_MERGE);
              o_act.clean_base = !i_state.dirty;
            end
          end

          // Every L1 copy is snooped away first, the requester's own
          // included, and a miss allocates and performs in its fill pass
          OP_ATOMIC: begin
            if (!i_hit && i_set_retired) begin
              o_act = atomic_err(o_act);
            end else if (!i_hit) begin
              o_act.miss = 1'b1;
              o_act.next = NX_MISS;
            end else if (i_sharers != '0) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_INV);
            end else begin
              o_act = atomic(o_act, DC_ATOMIC, !i_state.dirty);
            end
          end

          OP_ATOMIC_BAD: begin
            o_act = atomic_err(o_act);
          end

          // A full-line stash miss allocates as a partial write miss does,
          // and its fill pass writes the port's line without a memory read
          OP_IO_STASH_FULL: begin
            if (!i_hit && i_set_retired) begin
              o_act.err_grant = 1'b1;
            end else if (!i_hit) begin
              o_act.miss     = 1'b1;
              o_act.no_fetch = 1'b1;
              o_act.next     = NX_MISS;
            end else if (i_sharers != '0) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_INV);
            end else begin
              o_act = io_write(o_act, DC_IO_WRITE);
            end
          end

          OP_MNT_CLEAN: begin
            if (owned) begin
              o_act = snoop(o_act, i_sharers, FWD_SNP_SHARED);
            end else if (i_hit && i_state.dirty) begin
              o_act.claim           = 1'b1;
              o_act.evict           = 1'b1;
              o_act.evict_data      = 1'b1;
              o_act.upd             = 1'b1;
              o_act.upd_state.dirty = 1'b0;
              o_act.next            = NX_EVICT;
            end
          end

          OP_MNT_INVAL, OP_MNT_FLUSH: begin
            if (i_hit) begin
              o_act.claim       = 1'b1;
              o_act.evict       = 1'b1;
              o_act.evict_inval = 1'b1;
              o_act.evict_data  = i_op == OP_MNT_FLUSH;
              o_act.snoop_mask  = i_state.dir == DIR_I ? '0 : i_sharers;
              o_act.upd         = 1'b1;
              o_act.upd_state   = '0;
              o_act.upd_sharers = '0;
              o_act.next        = NX_EVICT;
            end else if (i_by_way && retired) begin
              o_act.uses_way  = 1'b1;
              o_act.upd       = 1'b1;
              o_act.upd_state = '0;
            end
          end

          // A prefetch never waits. A hit or a retired way in the set drops
          // it here, and the commit stage drops it for every refusal.
          OP_PREFETCH: begin
            if (!i_hit && !i_set_retired) begin
              o_act.miss = 1'b1;
              o_act.next = NX_MISS;
            end
          end

          // A Load leaves a line in a locked way alone. The commit stage
          // chooses the locked way for a move or a refill, or ends the Load
          // short when the set has none.
          OP_MNT_LOAD: begin
            if (!i_hit && i_set_retired) begin
              o_act.load_short = 1'b1;
            end else if (!(i_hit && i_hit_locked)) begin
              o_act.load = 1'b1;
            end
          end

          default: begin
          end
        endcase
      end

      // Snoops answered
      PASS_SNOOP_DONE: begin
        o_act.upd             = 1'b1;
        o_act.upd_state.dirty = i_state.dirty || i_snoop_data;
        case (i_op)
          OP_READ_SHARED: begin
            o_act.claim         = 1'b1;
            o_act.rsp           = 1'b1;
            o_act.rsp_op        = i_owner_kept ? RSPDN_DATA_S : RSPDN_DATA_E;
            o_act.dc            = 1'b1;
            o_act.dc_kind       = i_snoop_data ? DC_FILL : DC_READ_RSP;
            o_act.upd_state.dir = i_owner_kept ? DIR_S : DIR_X;
            o_act.upd_sharers   = requester | (i_owner_kept ? i_sharers : '0);
            o_act.touch         = 1'b1;
            o_act.next          = NX_ACK;
          end
          OP_READ_UNIQUE, OP_UPGRADE: begin
            o_act.claim         = 1'b1;
            o_act.upd_state.dir = DIR_X;
            o_act.upd_sharers   = requester;
            o_act.touch         = 1'b1;
            o_act.next          = NX_ACK;
            if (listed) begin
              o_act.nodata    = 1'b1;
              o_act.nodata_op = RSPDN_GRANT_M;
            end else begin
              o_act.rsp     = 1'b1;
              o_act.rsp_op  = RSPDN_DATA_M;
              o_act.dc      = 1'b1;
              o_act.dc_kind = i_snoop_data ? DC_FILL : DC_READ_RSP;
            end
          end
          OP_IO_READ: begin
            o_act.claim         = 1'b1;
            o_act.dc            = 1'b1;
            o_act.dc_kind       = i_snoop_data ? DC_WRITE_IO : DC_READ_IO;
            o_act.upd_state.dir = i_owner_kept ? DIR_S : DIR_I;
            o_act.upd_sharers   = i_owner_kept ? i_sharers : '0;
          end
          OP_IO_WRITE_FULL, OP_IO_STASH_FULL: begin
            o_act = io_write(o_act, DC_IO_WRITE);
          end
          OP_IO_WRITE_PART: begin
            o_act            = io_write(o_act, i_snoop_data ? DC_MERGE_LB : DC_MERGE);
            o_act.clean_base = !i_snoop_data && !i_state.dirty;
          end
          OP_ATOMIC: begin
            o_act = atomic(o_act, i_snoop_data ? DC_ATOMIC_LB : DC_ATOMIC,
                           !i_snoop_data && !i_state.dirty);
          end
          OP_MNT_CLEAN: begin
            o_act.claim         = i_snoop_data;
            o_act.dc            = i_snoop_data;
            o_act.dc_kind       = DC_WRITE;
            o_act.upd_state.dir = i_owner_kept ? DIR_S : DIR_I;
            o_act.upd_sharers   = i_owner_kept ? i_sharers : '0;
            o_act.next          = NX_REPLAY;
          end
          default: begin
            o_act.claim         = i_snoop_data;
            o_act.dc            = i_snoop_data;
            o_act.dc_kind       = DC_WRITE;
            o_act.upd_state.dir = DIR_I;
            o_act.upd_sharers   = '0;
          end
        endcase
      end

      // Refill in the line buffer, victim gone
      PASS_FILL: begin
        case (i_op)
          OP_IO_READ: begin
            o_act.dc        = 1'b1;
            o_act.dc_kind   = DC_LB_IO;
            o_act.io_err    = i_fill_err;
            o_act.err_grant = i_fill_err;
            o_act.mem_err   = i_fill_err;
          end

          // A refill error leaves the victim's way invalid and the write
          // not performed
          OP_IO_WRITE_PART: begin
            if (i_fill_err) begin
              o_act.claim     = 1'b1;
              o_act.err_grant = 1'b1;
              o_act.mem_err   = 1'b1;
            end else begin
              o_act         = io_write(o_act, DC_MERGE_LB);
              o_act.install = 1'b1;
            end
          end

          // A refill error leaves the victim's way invalid and the atomic
          // not performed
          OP_ATOMIC: begin
            if (i_fill_err) begin
              o_act         = atomic_err(o_act);
              o_act.claim   = 1'b1;
              o_act.mem_err = 1'b1;
            end else begin
              o_act         = atomic(o_act, DC_ATOMIC_LB, 1'b0);
              o_act.install = 1'b1;
            end
          end

          // Every strobe is set, so the write reads no base and the stale
          // contents of the victim's way never matter
          OP_IO_STASH_FULL: begin
            o_act         = io_write(o_act, DC_IO_WRITE);
            o_act.install = 1'b1;
          end

          // Install the line clean for no core, leaving the pseudo-LRU order
          // as it was. A refill error leaves the victim's way invalid.
          OP_PREFETCH: begin
            o_act.claim = 1'b1;
            if (i_fill_err) begin
              o_act.mem_err = 1'b1;
            end else begin
              o_act.dc              = 1'b1;
              o_act.dc_kind         = DC_WRITE;
              o_act.install         = 1'b1;
              o_act.prefetched      = 1'b1;
              o_act.upd             = 1'b1;
              o_act.upd_state.valid = 1'b1;
              o_act.upd_state.dirty = 1'b0;
              o_act.upd_state.dir   = DIR_I;
              o_act.upd_sharers     = '0;
            end
          end

          // A refill error leaves the locked way invalid
          OP_MNT_LOAD: begin
            o_act.claim = 1'b1;
            if (i_fill_err) begin
              o_act.mem_err    = 1'b1;
              o_act.load_short = 1'b1;
            end else begin
              o_act.dc              = 1'b1;
              o_act.dc_kind         = DC_WRITE;
              o_act.install         = 1'b1;
              o_act.upd             = 1'b1;
              o_act.upd_state.valid = 1'b1;
              o_act.upd_state.dirty = 1'b0;
              o_act.upd_state.dir   = DIR_I;
              o_act.upd_sharers     = '0;
              o_act.touch           = 1'b1;
            end
          end

          default: begin
            o_act.claim  = 1'b1;
            o_act.rsp    = 1'b1;
            o_act.rsp_op = miss_rsp;
            o_act.dc     = 1'b1;
            o_act.next   = NX_ACK;
            if (i_fill_err) begin
              o_act.rsp_err   = 1'b1;
              o_act.err_grant = 1'b1;
              o_act.mem_err   = 1'b1;
              o_act.dc_kind   = DC_LB_RSP;
            end else begin
              o_act.dc_kind         = DC_FILL;
              o_act.install         = 1'b1;
              o_act.upd             = 1'b1;
              o_act.upd_state.valid = 1'b1;
              o_act.upd_state.dirty = 1'b0;
              o_act.upd_state.dir   = DIR_X;
              o_act.upd_sharers     = requester;
              o_act.touch           = 1'b1;
            end
          end
        endcase
      end

      // Error grant taken back from the directory, or a partial write or an
      // atomic undone by dropping its line. That line was clean before, so
      // memory still holds its value.
      default: begin
        o_act.upd         = 1'b1;
        o_act.upd_sharers = others;
        if (others == '0) begin
          o_act.upd_state.dir = DIR_I;
        end
        if (i_op == OP_IO_WRITE_PART || i_op == OP_ATOMIC) begin
          o_act.drop        = 1'b1;
          o_act.upd_state   = '0;
          o_act.upd_sharers = '0;
        end

        // Decide the atomic again, now a miss that refills memory's copy
        if (i_op == OP_ATOMIC) begin
          o_act.next = NX_REPLAY;
        end
      end
    endcase
  end

endmodule
