// Error logs and interrupt

module gw_ctrl_errors
  import gw_pkg::*;
#(
    parameter int STATUS_BITS = 9,
    parameter int PROTOCOL_INFO_WIDTH = 14
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error events. The info field is read per kind: TAG_FATAL carries way
    // [3:0], set [12:4] and bank [14:13]; TRK_TIMEOUT carries entry [4:0] and
    // bank [6:5]; PROTOCOL carries ERR_PROTOCOL_INFO bits [13:0] as they are.
    input logic     [NUM_BANKS-1:0] i_bank_err_valid,
    input err_evt_t [NUM_BANKS-1:0] i_bank_err,
    input logic                     i_mem_err_valid,
    input err_evt_t                 i_mem_err,
    input logic                     i_ingress_err_valid,
    input err_evt_t                 i_ingress_err,

    // Maintenance command completed
    input logic i_mnt_done,

    // Register writes
    input logic [STATUS_BITS-1:0] i_wdata,
    input logic                   i_status_write,
    input logic                   i_enable_write,
    input logic                   i_tag_corr_clear,
    input logic                   i_data_corr_clear,

    // Status, counts and logs
    output logic       [        STATUS_BITS-1:0] o_irq_status,
    output logic       [        STATUS_BITS-1:0] o_irq_enable,
    output logic       [        STATUS_BITS-1:0] o_err_overflow,
    output logic       [     APB_DATA_WIDTH-1:0] o_tag_corr_count,
    output logic       [     APB_DATA_WIDTH-1:0] o_data_corr_count,
    output line_addr_t                           o_data_corr_addr,
    output line_addr_t                           o_data_uncorr_addr,
    output line_addr_t                           o_mem_read_addr,
    output line_addr_t                           o_mem_write_addr,
    output line_addr_t                           o_timeout_addr,
    output logic       [      BANK_ID_WIDTH-1:0] o_fatal_bank,
    output logic       [       MAX_SET_BITS-1:0] o_fatal_set,
    output logic       [       WAY_ID_WIDTH-1:0] o_fatal_way,
    output logic       [PROTOCOL_INFO_WIDTH-1:0] o_protocol_info,
    output logic       [      BANK_ID_WIDTH-1:0] o_timeout_bank,
    output trk_id_t                              o_timeout_entry,

    output logic o_irq
);

  localparam int DATA_WIDTH = APB_DATA_WIDTH;
  localparam int ERR_SOURCES = NUM_BANKS + 2;
  localparam int ERR_KINDS = 8;
  localparam int MNT_DONE_BIT = 8;
  localparam int ST_TAG_CORR = int'(ERR_TAG_CORR);
  localparam int ST_TAG_FATAL = int'(ERR_TAG_FATAL);
  localparam int ST_DATA_CORR = int'(ERR_DATA_CORR);
  localparam int ST_DATA_UNCORR = int'(ERR_DATA_UNCORR);
  localparam int ST_MEM_READ = int'(ERR_MEM_READ);
  localparam int ST_MEM_WRITE = int'(ERR_MEM_WRITE);
  localparam int ST_PROTOCOL = int'(ERR_PROTOCOL);
  localparam int ST_TRK_TIMEOUT = int'(ERR_TRK_TIMEOUT);
  localparam int EVT_COUNT_WIDTH = $clog2(ERR_SOURCES + 1);
  localparam logic [STATUS_BITS-1:0] STATUS_LOGGED = 9'b0_1111_1110;

  // Fields of the error info
  localparam int INFO_WAY_LSB = 0;
  localparam int INFO_SET_LSB = 4;
  localparam int INFO_BANK_LSB = 13;
  localparam int INFO_ENTRY_LSB = 0;
  localparam int INFO_TRK_BANK_LSB = 5;
  localparam logic [PROTOCOL_INFO_WIDTH-1:0] PROTOCOL_INFO_FIELDS = 14'b11_0111_0011_0111;

  typedef logic [DATA_WIDTH-1:0] word_t;

  logic       [        STATUS_BITS-1:0] irq_status_r;
  logic       [        STATUS_BITS-1:0] irq_enable_r;
  logic       [        STATUS_BITS-1:0] err_overflow_r;
  logic                                 irq_r;
  word_t                                tag_corr_count_r;
  word_t                                data_corr_count_r;
  line_addr_t                           data_corr_addr_r;
  line_addr_t                           data_uncorr_addr_r;
  line_addr_t                           mem_read_addr_r;
  line_addr_t                           mem_write_addr_r;
  line_addr_t                           timeout_addr_r;
  logic       [      BANK_ID_WIDTH-1:0] fatal_bank_r;
  logic       [       MAX_SET_BITS-1:0] fatal_set_r;
  logic       [       WAY_ID_WIDTH-1:0] fatal_way_r;
  logic       [PROTOCOL_INFO_WIDTH-1:0] protocol_info_r;
  logic       [      BANK_ID_WIDTH-1:0] timeout_bank_r;
  trk_id_t                              timeout_entry_r;

  logic       [        ERR_SOURCES-1:0] evt_valid_r;
  err_evt_t   [        ERR_SOURCES-1:0] evt_r;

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

  assign status_clear = i_status_write ? i_wdata : '0;
  assign status_kept  = irq_status_r & ~status_clear;
  always_comb begin
    status_event = STATUS_BITS'(kind_hit);
    status_event[MNT_DONE_BIT] = i_mnt_done;
  end
  assign status_nxt = status_kept | status_event;
  assign capture = status_event & ~status_kept & STATUS_LOGGED;
  assign overflow_nxt = ((err_overflow_r & ~status_clear) |
                         (status_event & status_kept) |
                         {1'b0, kind_multi}) & STATUS_LOGGED;
  assign enable_nxt = i_enable_write ? i_wdata : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      err_overflow_r <= '0;
      irq_r          <= 1'b0;
    end else begin
      irq_status_r   <= status_nxt;
      irq_enable_r   <= enable_nxt;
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

  // Count the corrected errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_corr_count_r  <= '0;
      data_corr_count_r <= '0;
    end else begin
      tag_corr_count_r <= count_saturate(
          tag_corr_count_r, i_tag_corr_clear, DATA_WIDTH'(kind_count[ST_TAG_CORR])
      );
      data_corr_count_r <= count_saturate(
          data_corr_count_r, i_data_corr_clear, DATA_WIDTH'(kind_count[ST_DATA_CORR])
      );
    end
  end

  assign o_irq_status       = irq_status_r;
  assign o_irq_enable       = irq_enable_r;
  assign o_err_overflow     = err_overflow_r;
  assign o_tag_corr_count   = tag_corr_count_r;
  assign o_data_corr_count  = data_corr_count_r;
  assign o_data_corr_addr   = data_corr_addr_r;
  assign o_data_uncorr_addr = data_uncorr_addr_r;
  assign o_mem_read_addr    = mem_read_addr_r;
  assign o_mem_write_addr   = mem_write_addr_r;
  assign o_timeout_addr     = timeout_addr_r;
  assign o_fatal_bank       = fatal_bank_r;
  assign o_fatal_set        = fatal_set_r;
  assign o_fatal_way        = fatal_way_r;
  assign o_protocol_info    = protocol_info_r;
  assign o_timeout_bank     = timeout_bank_r;
  assign o_timeout_entry    = timeout_entry_r;

  // Assertions

`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == ((irq_status_r & irq_enable_r) != '0))
  else $error("o_irq differs from the enabled status");
`endif

endmodule
