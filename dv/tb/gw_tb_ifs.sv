// Testbench interfaces

`include "gw_tb_io_if.svh"

// One core port
interface gw_tb_core_if
  import gw_pkg::*;
(
  input logic clk
);
  logic       req_valid;
  req_msg_t   req;
  logic       req_credit;
  logic       wb_valid;
  wb_msg_t    wb;
  logic       wb_credit;
  logic       rspup_valid;
  rspup_msg_t rspup;
  logic       rspup_credit;
  logic       fwd_valid;
  fwd_msg_t   fwd;
  logic       fwd_credit;
  logic       rspdn_valid;
  rspdn_msg_t rspdn;
  logic       rspdn_credit;
endinterface

// One AXI4 memory master port, seen from the memory
interface gw_tb_mem_if
  import gw_pkg::*;
(
  input logic clk
);
  logic                      awvalid;
  logic                      awready;
  logic [  MEM_ID_WIDTH-1:0] awid;
  logic [      PA_WIDTH-1:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      wvalid;
  logic                      wready;
  logic [MEM_DATA_WIDTH-1:0] wdata;
  logic [MEM_STRB_WIDTH-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [  MEM_ID_WIDTH-1:0] bid;
  logic [               1:0] bresp;
  logic                      arvalid;
  logic                      arready;
  logic [  MEM_ID_WIDTH-1:0] arid;
  logic [      PA_WIDTH-1:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      rvalid;
  logic                      rready;
  logic [  MEM_ID_WIDTH-1:0] rid;
  logic [MEM_DATA_WIDTH-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
endinterface

// APB control port and interrupt
interface gw_tb_apb_if
  import gw_pkg::*;
(
  input logic clk
);
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [APB_DATA_WIDTH-1:0] pwdata;
  logic [               3:0] pstrb;
  logic [               2:0] pprot;
  logic [APB_DATA_WIDTH-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
endinterface

// Clock and reset
interface gw_tb_sys_if (
  input logic clk
);
  logic rst_n;
endinterface
