// Gromwell-L2 top level

module gw_l2
  import gw_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core request channel
    input  logic     [NUM_CORES-1:0] i_req_valid,
    input  req_msg_t [NUM_CORES-1:0] i_req,
    output logic     [NUM_CORES-1:0] o_req_credit,

    // Core writeback channel
    input  logic    [NUM_CORES-1:0] i_wb_valid,
    input  wb_msg_t [NUM_CORES-1:0] i_wb,
    output logic    [NUM_CORES-1:0] o_wb_credit,

    // Core response channel towards the L2
    input  logic       [NUM_CORES-1:0] i_rspup_valid,
    input  rspup_msg_t [NUM_CORES-1:0] i_rspup,
    output logic       [NUM_CORES-1:0] o_rspup_credit,

    // Forward channel towards the cores
    output logic     [NUM_CORES-1:0] o_fwd_valid,
    output fwd_msg_t [NUM_CORES-1:0] o_fwd,
    input  logic     [NUM_CORES-1:0] i_fwd_credit,

    // Response channel towards the cores
    output logic       [NUM_CORES-1:0] o_rspdn_valid,
    output rspdn_msg_t [NUM_CORES-1:0] o_rspdn,
    input  logic       [NUM_CORES-1:0] i_rspdn_credit,

    // AXI4 memory masters, port 0 for banks 0 and 1, port 1 for banks 2 and 3
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_awvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_awready,
    output logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_awid,
    output logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_awaddr,
    output logic [NUM_MEM_PORTS-1:0][               7:0] o_mem_awlen,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_awsize,
    output logic [NUM_MEM_PORTS-1:0][               1:0] o_mem_awburst,
    output logic [NUM_MEM_PORTS-1:0][               3:0] o_mem_awcache,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_awprot,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_wvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_wready,
    output logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata,
    output logic [NUM_MEM_PORTS-1:0][MEM_STRB_WIDTH-1:0] o_mem_wstrb,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_wlast,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_bvalid,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_bready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_bid,
    input  logic [NUM_MEM_PORTS-1:0][               1:0] i_mem_bresp,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_arvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_arready,
    output logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_arid,
    output logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_araddr,
    output logic [NUM_MEM_PORTS-1:0][               7:0] o_mem_arlen,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_arsize,
    output logic [NUM_MEM_PORTS-1:0][               1:0] o_mem_arburst,
    output logic [NUM_MEM_PORTS-1:0][               3:0] o_mem_arcache,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_arprot,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_rvalid,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_rready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_rid,
    input  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata,
    input  logic [NUM_MEM_PORTS-1:0][               1:0] i_mem_rresp,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_rlast,

    // AXI4 I/O-coherent slave
    input  logic                     i_io_awvalid,
    output logic                     o_io_awready,
    input  logic [  IO_ID_WIDTH-1:0] i_io_awid,
    input  logic [     PA_WIDTH-1:0] i_io_awaddr,
    input  logic [              7:0] i_io_awlen,
    input  logic [              2:0] i_io_awsize,
    input  logic [              1:0] i_io_awburst,
    input  logic                     i_io_awlock,
    input  logic [              3:0] i_io_awcache,
    input  logic [              2:0] i_io_awprot,
    input  logic [IO_USER_WIDTH-1:0] i_io_awuser,
    input  logic                     i_io_wvalid,
    output logic                     o_io_wready,
    input  logic [IO_DATA_WIDTH-1:0] i_io_wdata,
    input  logic [IO_STRB_WIDTH-1:0] i_io_wstrb,
    input  logic                     i_io_wlast,
    output logic                     o_io_bvalid,
    input  logic                     i_io_bready,
    output logic [  IO_ID_WIDTH-1:0] o_io_bid,
    output logic [              1:0] o_io_bresp,
    input  logic                     i_io_arvalid,
    output logic                     o_io_arready,
    input  logic [  IO_ID_WIDTH-1:0] i_io_arid,
    input  logic [     PA_WIDTH-1:0] i_io_araddr,
    input  logic [              7:0] i_io_arlen,
    input  logic [              2:0] i_io_arsize,
    input  logic [              1:0] i_io_arburst,
    input  logic                     i_io_arlock,
    input  logic [              3:0] i_io_arcache,
    input  logic [              2:0] i_io_arprot,
    output logic                     o_io_rvalid,
    input  logic                     i_io_rready,
    output logic [  IO_ID_WIDTH-1:0] o_io_rid,
    output logic [IO_DATA_WIDTH-1:0] o_io_rdata,
    output logic [              1:0] o_io_rresp,
    output logic                     o_io_rlast,

    // APB control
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

    output logic o_irq
);

  // Configuration from the control registers
  localparam int BW_WIDTH = 16;
  localparam int TIMEOUT_WIDTH = 32;
  localparam int MNT_INTERVAL_WIDTH = 16;

  part_t      [         NUM_CORES-1:0]                     core_part;
  part_t                                                   io_part;
  way_mask_t  [         NUM_PARTS-1:0]                     way_mask;
  logic       [         NUM_PARTS-1:0][   QUOTA_WIDTH-1:0] slot_quota;
  logic       [                  31:0]                     trk_timeout;
  logic       [         NUM_BANKS-1:0][     NUM_PARTS-1:0] tok_avail;
  logic       [         NUM_BANKS-1:0][     NUM_PARTS-1:0] tok_own;
  logic       [         NUM_PARTS-1:0]                     bw_unlimited;
  logic       [         NUM_PARTS-1:0][      BW_WIDTH-1:0] bw_rate;
  logic       [         NUM_PARTS-1:0][      BW_WIDTH-1:0] bw_burst;


  // Bank side signals
  logic       [         NUM_BANKS-1:0]                     init_done;

  logic       [         NUM_BANKS-1:0][     NUM_CORES-1:0] adm_core_valid;
  adm_msg_t   [         NUM_BANKS-1:0][     NUM_CORES-1:0] adm_core;
  logic       [         NUM_BANKS-1:0][     NUM_CORES-1:0] adm_core_grant;
  trk_id_t    [         NUM_BANKS-1:0]                     adm_entry;

  logic       [         NUM_BANKS-1:0]                     putm_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     putm_entry;
  logic       [         NUM_BANKS-1:0]                     putm_beat;
  beat_t      [         NUM_BANKS-1:0]                     putm_data;
  logic       [         NUM_BANKS-1:0]                     putm_ready;
  logic       [         NUM_BANKS-1:0]                     putm_atomic;
  logic       [         NUM_BANKS-1:0]                     bank_at_free;

  logic       [         NUM_BANKS-1:0]                     bank_rspup_valid;
  logic       [         NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] bank_rspup_core;
  rspup_msg_t [         NUM_BANKS-1:0]                     bank_rspup;
  logic       [         NUM_BANKS-1:0]                     bank_rspup_beat;
  logic       [         NUM_BANKS-1:0]                     bank_rspup_ready;

  logic       [         NUM_BANKS-1:0]                     bank_fwd_valid;
  logic       [         NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] bank_fwd_core;
  fwd_msg_t   [         NUM_BANKS-1:0]                     bank_fwd;
  logic       [         NUM_BANKS-1:0]                     bank_fwd_ready;

  logic       [         NUM_BANKS-1:0][     NUM_CORES-1:0] rsp_slot_avail;
  logic       [         NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_slot_id;
  logic       [         NUM_BANKS-1:0]                     rsp_slot_alloc;
  logic       [         NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] rsp_slot_core;
  rspdn_hdr_t [         NUM_BANKS-1:0]                     rsp_slot_hdr;

  logic       [         NUM_BANKS-1:0]                     rsp_wr_valid;
  logic       [         NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_wr_slot;
  logic       [         NUM_BANKS-1:0]                     rsp_wr_beat;
  beat_t      [         NUM_BANKS-1:0]                     rsp_wr_data;
  logic       [         NUM_BANKS-1:0]                     rsp_wr_err;
  logic       [         NUM_BANKS-1:0]                     rsp_next_valid;
  logic       [         NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_next_slot;

  logic       [         NUM_BANKS-1:0]                     nodata_valid;
  logic       [         NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] nodata_core;
  rspdn_hdr_t [         NUM_BANKS-1:0]                     nodata_hdr;
  logic       [         NUM_BANKS-1:0]                     nodata_ready;

  logic       [         NUM_BANKS-1:0]                     rd_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     rd_entry;
  line_addr_t [         NUM_BANKS-1:0]                     rd_addr;
  part_t      [         NUM_BANKS-1:0]                     rd_part;

  logic       [         NUM_BANKS-1:0]                     fill_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     fill_entry;
  logic       [         NUM_BANKS-1:0]                     fill_beat;
  beat_t      [         NUM_BANKS-1:0]                     fill_data;
  logic       [         NUM_BANKS-1:0]                     fill_err;
  logic       [         NUM_BANKS-1:0]                     fill_ready;

  logic       [         NUM_BANKS-1:0]                     wb_slot_avail;
  logic       [         NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] wb_slot_id;
  logic       [         NUM_BANKS-1:0]                     wb_slot_alloc;

  logic       [         NUM_BANKS-1:0]                     wbd_valid;
  logic       [         NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] wbd_slot;
  logic       [         NUM_BANKS-1:0]                     wbd_beat;
  beat_t      [         NUM_BANKS-1:0]                     wbd_data;

  logic       [         NUM_BANKS-1:0]                     wb_commit_valid;
  logic       [         NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] wb_commit_slot;
  logic       [         NUM_BANKS-1:0]                     wb_commit_drop;
  line_addr_t [         NUM_BANKS-1:0]                     wb_commit_addr;
  part_t      [         NUM_BANKS-1:0]                     wb_commit_part;
  logic       [         NUM_BANKS-1:0]                     wb_commit_paid;

  // Partition counters, errors and memory tokens
  logic       [         NUM_BANKS-1:0]                     tok_spend;
  part_t      [         NUM_BANKS-1:0]                     tok_part;
  logic       [         NUM_BANKS-1:0]                     bank_err_valid;
  err_evt_t   [         NUM_BANKS-1:0]                     bank_err;
  logic       [         NUM_BANKS-1:0]                     occ_inc;
  part_t      [         NUM_BANKS-1:0]                     occ_inc_part;
  logic       [         NUM_BANKS-1:0]                     occ_dec;
  part_t      [         NUM_BANKS-1:0]                     occ_dec_part;
  logic       [         NUM_BANKS-1:0]                     miss;
  part_t      [         NUM_BANKS-1:0]                     miss_part;
  logic                                                    ingress_err_valid;
  err_evt_t                                                ingress_err;
  logic                                                    mem_err_valid;
  err_evt_t                                                mem_err;

  // Maintenance command, line operations and token waits
  logic                                                    mnt_start;
  logic                                                    mnt_issue;
  logic                                                    mnt_done;
  logic       [      MNT_OP_WIDTH-1:0]                     mnt_op;
  logic       [                   1:0]                     mnt_range;
  part_t                                                   mnt_part;
  logic                                                    mnt_short;
  line_addr_t                                              mnt_addr_start;
  line_addr_t                                              mnt_addr_end;
  logic       [      MAX_SET_BITS-1:0]                     mnt_set_first;
  logic       [      MAX_SET_BITS-1:0]                     mnt_set_last;
  logic       [      WAY_ID_WIDTH-1:0]                     mnt_way_first;
  logic       [      WAY_ID_WIDTH-1:0]                     mnt_way_last;
  logic       [         NUM_BANKS-1:0]                     mnt_banks;
  logic       [MNT_INTERVAL_WIDTH-1:0]                     mnt_interval;
  logic       [         NUM_BANKS-1:0]                     adm_maint_valid;
  adm_msg_t                                                adm_maint;
  logic       [         NUM_BANKS-1:0]                     adm_maint_grant;
  logic       [         NUM_BANKS-1:0]                     mnt_line_done;
  logic       [         NUM_BANKS-1:0]                     mnt_line_short;
  logic       [         NUM_BANKS-1:0]                     lock_replaced;
  way_mask_t                                               way_lock;
  logic       [         NUM_BANKS-1:0]                     wb_resp_valid;
  logic       [         NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] wb_resp_slot;
  logic       [         NUM_BANKS-1:0][     NUM_PARTS-1:0] tok_wait;
  // I/O line operations
  logic       [         NUM_BANKS-1:0]                     adm_io_valid;
  adm_msg_t   [         NUM_BANKS-1:0]                     adm_io;
  logic       [         NUM_BANKS-1:0]                     adm_io_grant;
  logic       [         NUM_BANKS-1:0]                     io_rd_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     io_rd_entry;
  logic       [         NUM_BANKS-1:0]                     io_rd_beat;
  beat_t      [         NUM_BANKS-1:0]                     io_rd_data;
  logic       [         NUM_BANKS-1:0]                     io_rd_err;
  logic       [         NUM_BANKS-1:0]                     io_wd_req_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     io_wd_req_entry;
  logic       [         NUM_BANKS-1:0]                     io_wd_req_beat;
  beat_t      [         NUM_BANKS-1:0]                     io_wd_data;
  beat_strb_t [         NUM_BANKS-1:0]                     io_wd_strb;
  logic       [         NUM_BANKS-1:0]                     io_done_valid;
  trk_id_t    [         NUM_BANKS-1:0]                     io_done_entry;
  logic       [         NUM_BANKS-1:0]                     io_done_err;

  // Stashing
  logic       [         NUM_CORES-1:0]                     stash_ctrl;
  logic       [         NUM_BANKS-1:0]                     hint_valid;
  logic       [         NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] hint_core;
  line_addr_t [         NUM_BANKS-1:0]                     hint_addr;
  logic       [         NUM_BANKS-1:0]                     stash_sent;
  logic       [         NUM_BANKS-1:0]                     stash_dropped;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [         NUM_BANKS-1:0]                     wb_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefetching
  pf_ctrl_t   [         NUM_PARTS-1:0]                     pf_ctrl;
  logic       [         NUM_PARTS-1:0]                     pf_ctrl_write;
  logic       [         NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] pf_cur_distance;
  logic       [         NUM_BANKS-1:0]                     pf_event_valid;
  pf_event_t  [         NUM_BANKS-1:0]                     pf_event;
  logic       [         NUM_BANKS-1:0]                     pf_valid;
  pf_req_t    [         NUM_BANKS-1:0]                     pf_req;
  logic       [         NUM_BANKS-1:0]                     pf_take;

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    gw_bank #(
        .SETS   (SETS),
        .BANK_ID(b)
    ) u_bank (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (init_done[b]),
        .i_core_part      (core_part),
        .i_io_part        (io_part),
        .i_way_mask       (way_mask),
        .i_slot_quota     (slot_quota),
        .i_trk_timeout    (trk_timeout),
        .i_way_lock       (way_lock),
        .i_mnt_part       (mnt_part),
        .i_tok_avail      (tok_avail[b]),
        .i_tok_own        (tok_own[b]),
        .o_tok_spend      (tok_spend[b]),
        .o_tok_part       (tok_part[b]),
        .i_adm_core_valid (adm_core_valid[b]),
        .i_adm_core       (adm_core[b]),
        .o_adm_core_grant (adm_core_grant[b]),
        .i_adm_io_valid   (adm_io_valid[b]),
        .i_adm_io         (adm_io[b]),
        .o_adm_io_grant   (adm_io_grant[b]),
        .i_adm_maint_valid(adm_maint_valid[b]),
        .i_adm_maint      (adm_maint),
        .o_adm_maint_grant(adm_maint_grant[b]),
        .i_adm_pf_valid   (pf_valid[b]),
        .i_adm_pf         (pf_req[b]),
        .o_adm_pf_take    (pf_take[b]),
        .o_adm_entry      (adm_entry[b]),
        .i_putm_valid     (putm_valid[b]),
        .i_putm_atomic    (putm_atomic[b]),
        .o_at_free        (bank_at_free[b]),
        .i_putm_entry     (putm_entry[b]),
        .i_putm_beat      (putm_beat[b]),
        .i_putm_data      (putm_data[b]),
        .o_putm_ready     (putm_ready[b]),
        .i_rspup_valid    (bank_rspup_valid[b]),
        .i_rspup_core     (bank_rspup_core[b]),
        .i_rspup          (bank_rspup[b]),
        .i_rspup_beat     (bank_rspup_beat[b]),
        .o_rspup_ready    (bank_rspup_ready[b]),
        .o_fwd_valid      (bank_fwd_valid[b]),
        .o_fwd_core       (bank_fwd_core[b]),
        .o_fwd            (bank_fwd[b]),
        .i_fwd_ready      (bank_fwd_ready[b]),
        .i_rsp_slot_avail (rsp_slot_avail[b]),
        .i_rsp_slot_id    (rsp_slot_id[b]),
        .o_rsp_slot_alloc (rsp_slot_alloc[b]),
        .o_rsp_slot_core  (rsp_slot_core[b]),
        .o_rsp_slot_hdr   (rsp_slot_hdr[b]),
        .o_rsp_wr_valid   (rsp_wr_valid[b]),
        .o_rsp_wr_slot    (rsp_wr_slot[b]),
        .o_rsp_wr_beat    (rsp_wr_beat[b]),
        .o_rsp_wr_data    (rsp_wr_data[b]),
        .o_rsp_wr_err     (rsp_wr_err[b]),
        .o_rsp_next_valid (rsp_next_valid[b]),
        .o_rsp_next_slot  (rsp_next_slot[b]),
        .o_nodata_valid   (nodata_valid[b]),
        .o_nodata_core    (nodata_core[b]),
        .o_nodata_hdr     (nodata_hdr[b]),
        .i_nodata_ready   (nodata_ready[b]),
        .o_rd_valid       (rd_valid[b]),
        .o_rd_entry       (rd_entry[b]),
        .o_rd_addr        (rd_addr[b]),
        .o_rd_part        (rd_part[b]),
        .i_fill_valid     (fill_valid[b]),
        .i_fill_entry     (fill_entry[b]),
        .i_fill_beat      (fill_beat[b]),
        .i_fill_data      (fill_data[b]),
        .i_fill_err       (fill_err[b]),
        .o_fill_ready     (fill_ready[b]),
        .i_wb_slot_avail  (wb_slot_avail[b]),
        .i_wb_slot_id     (wb_slot_id[b]),
        .o_wb_slot_alloc  (wb_slot_alloc[b]),
        .o_wbd_valid      (wbd_valid[b]),
        .o_wbd_slot       (wbd_slot[b]),
        .o_wbd_beat       (wbd_beat[b]),
        .o_wbd_data       (wbd_data[b]),
        .o_io_rd_valid    (io_rd_valid[b]),
        .o_io_rd_entry    (io_rd_entry[b]),
        .o_io_rd_beat     (io_rd_beat[b]),
        .o_io_rd_data     (io_rd_data[b]),
        .o_io_rd_err      (io_rd_err[b]),
        .o_io_wd_req_valid(io_wd_req_valid[b]),
        .o_io_wd_req_entry(io_wd_req_entry[b]),
        .o_io_wd_req_beat (io_wd_req_beat[b]),
        .i_io_wd_data     (io_wd_data[b]),
        .i_io_wd_strb     (io_wd_strb[b]),
        .o_io_done_valid  (io_done_valid[b]),
        .o_io_done_entry  (io_done_entry[b]),
        .o_io_done_err    (io_done_err[b]),
        .o_wb_commit_valid(wb_commit_valid[b]),
        .o_wb_commit_slot (wb_commit_slot[b]),
        .o_wb_commit_drop (wb_commit_drop[b]),
        .o_wb_commit_addr (wb_commit_addr[b]),
        .o_wb_commit_part (wb_commit_part[b]),
        .o_wb_commit_paid (wb_commit_paid[b]),
        .o_err_valid      (bank_err_valid[b]),
        .o_err            (bank_err[b]),
        .o_occ_inc        (occ_inc[b]),
        .o_occ_inc_part   (occ_inc_part[b]),
        .o_occ_dec        (occ_dec[b]),
        .o_occ_dec_part   (occ_dec_part[b]),
        .o_miss           (miss[b]),
        .o_miss_part      (miss_part[b]),
        .o_tok_wait       (tok_wait[b]),
        .o_mnt_done       (mnt_line_done[b]),
        .o_mnt_short      (mnt_line_short[b]),
        .o_lock_replaced  (lock_replaced[b]),
        .o_pf_event_valid (pf_event_valid[b]),
        .o_pf_event       (pf_event[b])
    );
  end

  // Core ingress
  gw_core_ingress u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_req_valid       (i_req_valid),
      .i_req             (i_req),
      .o_req_credit      (o_req_credit),
      .i_wb_valid        (i_wb_valid),
      .i_wb              (i_wb),
      .o_wb_credit       (o_wb_credit),
      .i_rspup_valid     (i_rspup_valid),
      .i_rspup           (i_rspup),
      .o_rspup_credit    (o_rspup_credit),
      .o_adm_core_valid  (adm_core_valid),
      .o_adm_core        (adm_core),
      .i_adm_core_grant  (adm_core_grant),
      .i_bank_at_free    (bank_at_free),
      .i_adm_entry       (adm_entry),
      .o_putm_valid      (putm_valid),
      .o_putm_entry      (putm_entry),
      .o_putm_beat       (putm_beat),
      .o_putm_data       (putm_data),
      .o_putm_atomic     (putm_atomic),
      .i_putm_ready      (putm_ready),
      .o_bank_rspup_valid(bank_rspup_valid),
      .o_bank_rspup_core (bank_rspup_core),
      .o_bank_rspup      (bank_rspup),
      .o_bank_rspup_beat (bank_rspup_beat),
      .i_bank_rspup_ready(bank_rspup_ready),
      .o_err_valid       (ingress_err_valid),
      .o_err             (ingress_err)
  );

  // Core egress
  gw_core_egress u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank_fwd_valid(bank_fwd_valid),
      .i_bank_fwd_core (bank_fwd_core),
      .i_bank_fwd      (bank_fwd),
      .o_bank_fwd_ready(bank_fwd_ready),
      .i_hint_valid    (hint_valid),
      .i_hint_core     (hint_core),
      .i_hint_addr     (hint_addr),
      .o_stash_sent    (stash_sent),
      .o_stash_dropped (stash_dropped),
      .o_rsp_slot_avail(rsp_slot_avail),
      .o_rsp_slot_id   (rsp_slot_id),
      .i_rsp_slot_alloc(rsp_slot_alloc),
      .i_rsp_slot_core (rsp_slot_core),
      .i_rsp_slot_hdr  (rsp_slot_hdr),
      .i_rsp_wr_valid  (rsp_wr_valid),
      .i_rsp_wr_slot   (rsp_wr_slot),
      .i_rsp_wr_beat   (rsp_wr_beat),
      .i_rsp_wr_data   (rsp_wr_data),
      .i_rsp_wr_err    (rsp_wr_err),
      .i_rsp_next_valid(rsp_next_valid),
      .i_rsp_next_slot (rsp_next_slot),
      .i_nodata_valid  (nodata_valid),
      .i_nodata_core   (nodata_core),
      .i_nodata_hdr    (nodata_hdr),
      .o_nodata_ready  (nodata_ready),
      .o_fwd_valid     (o_fwd_valid),
      .o_fwd           (o_fwd),
      .i_fwd_credit    (i_fwd_credit),
      .o_rspdn_valid   (o_rspdn_valid),
      .o_rspdn         (o_rspdn),
      .i_rspdn_credit  (i_rspdn_credit)
  );

  // Memory interface
  gw_mem_if u_mem_if (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_valid       (rd_valid),
      .i_rd_entry       (rd_entry),
      .i_rd_addr        (rd_addr),
      .i_rd_part        (rd_part),
      .o_fill_valid     (fill_valid),
      .o_fill_entry     (fill_entry),
      .o_fill_beat      (fill_beat),
      .o_fill_data      (fill_data),
      .o_fill_err       (fill_err),
      .i_fill_ready     (fill_ready),
      .o_wb_slot_avail  (wb_slot_avail),
      .o_wb_slot_id     (wb_slot_id),
      .i_wb_slot_alloc  (wb_slot_alloc),
      .i_wbd_valid      (wbd_valid),
      .i_wbd_slot       (wbd_slot),
      .i_wbd_beat       (wbd_beat),
      .i_wbd_data       (wbd_data),
      .i_wb_commit_valid(wb_commit_valid),
      .i_wb_commit_slot (wb_commit_slot),
      .i_wb_commit_drop (wb_commit_drop),
      .i_wb_commit_addr (wb_commit_addr),
      .i_wb_commit_part (wb_commit_part),
      .o_mem_awvalid    (o_mem_awvalid),
      .i_mem_awready    (i_mem_awready),
      .o_mem_awid       (o_mem_awid),
      .o_mem_awaddr     (o_mem_awaddr),
      .o_mem_awlen      (o_mem_awlen),
      .o_mem_awsize     (o_mem_awsize),
      .o_mem_awburst    (o_mem_awburst),
      .o_mem_awcache    (o_mem_awcache),
      .o_mem_awprot     (o_mem_awprot),
      .o_mem_wvalid     (o_mem_wvalid),
      .i_mem_wready     (i_mem_wready),
      .o_mem_wdata      (o_mem_wdata),
      .o_mem_wstrb      (o_mem_wstrb),
      .o_mem_wlast      (o_mem_wlast),
      .i_mem_bvalid     (i_mem_bvalid),
      .o_mem_bready     (o_mem_bready),
      .i_mem_bid        (i_mem_bid),
      .i_mem_bresp      (i_mem_bresp),
      .o_mem_arvalid    (o_mem_arvalid),
      .i_mem_arready    (i_mem_arready),
      .o_mem_arid       (o_mem_arid),
      .o_mem_araddr     (o_mem_araddr),
      .o_mem_arlen      (o_mem_arlen),
      .o_mem_arsize     (o_mem_arsize),
      .o_mem_arburst    (o_mem_arburst),
      .o_mem_arcache    (o_mem_arcache),
      .o_mem_arprot     (o_mem_arprot),
      .i_mem_rvalid     (i_mem_rvalid),
      .o_mem_rready     (o_mem_rready),
      .i_mem_rid        (i_mem_rid),
      .i_mem_rdata      (i_mem_rdata),
      .i_mem_rresp      (i_mem_rresp),
      .i_mem_rlast      (i_mem_rlast),
      .o_err_valid      (mem_err_valid),
      .o_err            (mem_err),
      .o_wb_busy        (wb_busy)
  );

  // I/O-coherent port
  gw_io_port u_io_port (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (&init_done),
      .i_io_awvalid     (i_io_awvalid),
      .o_io_awready     (o_io_awready),
      .i_io_awid        (i_io_awid),
      .i_io_awaddr      (i_io_awaddr),
      .i_io_awlen       (i_io_awlen),
      .i_io_awsize      (i_io_awsize),
      .i_io_awburst     (i_io_awburst),
      .i_io_awlock      (i_io_awlock),
      .i_io_awcache     (i_io_awcache),
      .i_io_awprot      (i_io_awprot),
      .i_io_awuser      (i_io_awuser),
      .i_io_wvalid      (i_io_wvalid),
      .o_io_wready      (o_io_wready),
      .i_io_wdata       (i_io_wdata),
      .i_io_wstrb       (i_io_wstrb),
      .i_io_wlast       (i_io_wlast),
      .o_io_bvalid      (o_io_bvalid),
      .i_io_bready      (i_io_bready),
      .o_io_bid         (o_io_bid),
      .o_io_bresp       (o_io_bresp),
      .i_io_arvalid     (i_io_arvalid),
      .o_io_arready     (o_io_arready),
      .i_io_arid        (i_io_arid),
      .i_io_araddr      (i_io_araddr),
      .i_io_arlen       (i_io_arlen),
      .i_io_arsize      (i_io_arsize),
      .i_io_arburst     (i_io_arburst),
      .i_io_arlock      (i_io_arlock),
      .i_io_arcache     (i_io_arcache),
      .i_io_arprot      (i_io_arprot),
      .o_io_rvalid      (o_io_rvalid),
      .i_io_rready      (i_io_rready),
      .o_io_rid         (o_io_rid),
      .o_io_rdata       (o_io_rdata),
      .o_io_rresp       (o_io_rresp),
      .o_io_rlast       (o_io_rlast),
      .o_adm_io_valid   (adm_io_valid),
      .o_adm_io         (adm_io),
      .i_adm_io_grant   (adm_io_grant),
      .i_adm_entry      (adm_entry),
      .i_io_rd_valid    (io_rd_valid),
      .i_io_rd_entry    (io_rd_entry),
      .i_io_rd_beat     (io_rd_beat),
      .i_io_rd_data     (io_rd_data),
      .i_io_rd_err      (io_rd_err),
      .i_io_wd_req_valid(io_wd_req_valid),
      .i_io_wd_req_entry(io_wd_req_entry),
      .i_io_wd_req_beat (io_wd_req_beat),
      .o_io_wd_data     (io_wd_data),
      .o_io_wd_strb     (io_wd_strb),
      .i_io_done_valid  (io_done_valid),
      .i_io_done_entry  (io_done_entry),
      .i_io_done_err    (io_done_err),
      .i_stash_ctrl     (stash_ctrl),
      .o_hint_valid     (hint_valid),
      .o_hint_core      (hint_core),
      .o_hint_addr      (hint_addr)
  );

  // Control registers
  gw_ctrl_regs #(
      .SETS              (SETS),
      .BW_WIDTH          (BW_WIDTH),
      .TIMEOUT_WIDTH     (TIMEOUT_WIDTH),
      .MNT_INTERVAL_WIDTH(MNT_INTERVAL_WIDTH)
  ) u_ctrl_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pready       (o_apb_pready),
      .o_apb_pslverr      (o_apb_pslverr),
      .i_init_done        (init_done),
      .o_core_part        (core_part),
      .o_io_part          (io_part),
      .o_way_mask         (way_mask),
      .o_slot_quota       (slot_quota),
      .o_bw_unlimited     (bw_unlimited),
      .o_bw_rate          (bw_rate),
      .o_bw_burst         (bw_burst),
      .o_trk_timeout      (trk_timeout),
      .o_way_lock         (way_lock),
      .o_mnt_start        (mnt_start),
      .o_mnt_op           (mnt_op),
      .o_mnt_range        (mnt_range),
      .o_mnt_part         (mnt_part),
      .o_mnt_addr_start   (mnt_addr_start),
      .o_mnt_addr_end     (mnt_addr_end),
      .o_mnt_set_first    (mnt_set_first),
      .o_mnt_set_last     (mnt_set_last),
      .o_mnt_way_first    (mnt_way_first),
      .o_mnt_way_last     (mnt_way_last),
      .o_mnt_banks        (mnt_banks),
      .o_mnt_interval     (mnt_interval),
      .i_mnt_issue        (mnt_issue),
      .i_mnt_done         (mnt_done),
      .i_mnt_short        (mnt_short),
      .i_bank_err_valid   (bank_err_valid),
      .i_bank_err         (bank_err),
      .i_mem_err_valid    (mem_err_valid),
      .i_mem_err          (mem_err),
      .i_ingress_err_valid(ingress_err_valid),
      .i_ingress_err      (ingress_err),
      .i_occ_inc          (occ_inc),
      .i_occ_inc_part     (occ_inc_part),
      .i_occ_dec          (occ_dec),
      .i_occ_dec_part     (occ_dec_part),
      .i_miss             (miss),
      .i_miss_part        (miss_part),
      .o_stash_ctrl       (stash_ctrl),
      .i_stash_sent       (stash_sent),
      .i_stash_dropped    (stash_dropped),
      .i_lock_replaced    (lock_replaced),
      .o_pf_ctrl          (pf_ctrl),
      .o_pf_ctrl_write    (pf_ctrl_write),
      .i_pf_cur_distance  (pf_cur_distance),
      .i_pf_event_valid   (pf_event_valid),
      .i_pf_event         (pf_event),
      .o_irq              (o_irq)
  );

  // Prefetcher
  gw_prefetch u_prefetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_core_part   (core_part),
      .i_ctrl        (pf_ctrl),
      .i_ctrl_write  (pf_ctrl_write),
      .o_cur_distance(pf_cur_distance),
      .i_event_valid (pf_event_valid),
      .i_event       (pf_event),
      .o_pf_valid    (pf_valid),
      .o_pf          (pf_req),
      .i_pf_take     (pf_take)
  );

  // Route each write response to the bank and slot of its write id, as the
  // memory interface does
  always_comb begin
    wb_resp_valid = '0;
    wb_resp_slot  = '0;
    for (int port = 0; port < NUM_MEM_PORTS; port++) begin
      for (int local_bank = 0; local_bank < NUM_BANKS / NUM_MEM_PORTS; local_bank++) begin
        wb_resp_slot[port*(NUM_BANKS/NUM_MEM_PORTS)+local_bank] =
            i_mem_bid[port][WB_SLOT_WIDTH-1:0];
        wb_resp_valid[port*(NUM_BANKS/NUM_MEM_PORTS)+local_bank] =
            i_mem_bvalid[port] && o_mem_bready[port] &&
            32'(i_mem_bid[port][MEM_ID_WIDTH-1]) == local_bank;
      end
    end
  end

  // Maintenance engine
  gw_maint #(
      .SETS              (SETS),
      .MNT_INTERVAL_WIDTH(MNT_INTERVAL_WIDTH)
  ) u_maint (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (mnt_start),
      .i_op             (mnt_op),
      .i_range          (mnt_range),
      .i_addr_start     (mnt_addr_start),
      .i_addr_end       (mnt_addr_end),
      .i_set_first      (mnt_set_first),
      .i_set_last       (mnt_set_last),
      .i_way_first      (mnt_way_first),
      .i_way_last       (mnt_way_last),
      .i_banks          (mnt_banks),
      .i_interval       (mnt_interval),
      .o_issue          (mnt_issue),
      .o_done           (mnt_done),
      .o_short          (mnt_short),
      .o_adm_valid      (adm_maint_valid),
      .o_adm            (adm_maint),
      .i_adm_grant      (adm_maint_grant),
      .i_line_done      (mnt_line_done),
      .i_line_short     (mnt_line_short),
      .i_wb_slot_alloc  (wb_slot_alloc),
      .i_wb_slot_id     (wb_slot_id),
      .i_wb_commit_valid(wb_commit_valid),
      .i_wb_commit_slot (wb_commit_slot),
      .i_wb_commit_drop (wb_commit_drop),
      .i_wb_resp_valid  (wb_resp_valid),
      .i_wb_resp_slot   (wb_resp_slot)
  );

  // Memory bandwidth regulator
  gw_bw_regulator #(
      .BW_WIDTH(BW_WIDTH)
  ) u_bw_regulator (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bw_unlimited   (bw_unlimited),
      .i_bw_rate        (bw_rate),
      .i_bw_burst       (bw_burst),
      .o_tok_avail      (tok_avail),
      .o_tok_own        (tok_own),
      .i_tok_spend      (tok_spend),
      .i_tok_part       (tok_part),
      .i_tok_wait       (tok_wait),
      .i_wb_commit_valid(wb_commit_valid),
      .i_wb_commit_drop (wb_commit_drop),
      .i_wb_commit_part (wb_commit_part),
      .i_wb_commit_paid (wb_commit_paid)
  );

endmodule
