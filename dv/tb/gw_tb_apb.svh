// APB driver for the control block

class gw_tb_apb;
  gw_tb_cfg cfg;
  virtual gw_tb_apb_if vif;
  int timeout = 64;
  semaphore bus;

  // One transfer of a chain, with its outcome
  typedef struct {
    bit write;
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [APB_DATA_WIDTH-1:0] wdata;
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ok;
    bit slverr;
  } xfer_t;

  function new(gw_tb_cfg cfg);
    this.cfg = cfg;
    vif = apb_vif;
    bus = new(1);
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  static function xfer_t write_of(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value);
    xfer_t x;
    x.write = 1;
    x.addr = addr;
    x.wdata = value;
    x.rdata = '0;
    x.ok = 0;
    x.slverr = 0;
    return x;
  endfunction

  static function xfer_t read_of(logic [APB_ADDR_WIDTH-1:0] addr);
    xfer_t x;
    x = write_of(addr, '0);
    x.write = 0;
    return x;
  endfunction

  // Setup and access phases of one transfer, called right after the edge
  // that ends the cycle before its setup phase; ok is low when PREADY never
  // came
  task automatic phases(inout xfer_t x);
    int waited;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= x.write;
    vif.paddr <= x.addr;
    vif.pwdata <= x.wdata;
    vif.pstrb <= x.write ? 4'hF : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    x.ok = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (vif.pready === 1'b1) x.ok = 1;
    end while (!x.ok && waited < timeout);
    x.rdata = vif.prdata;
    x.slverr = (vif.pslverr === 1'b1);
  endtask

  // One transfer, with an idle cycle before its setup phase
  task automatic transfer(bit write, logic [APB_ADDR_WIDTH-1:0] addr,
                          logic [APB_DATA_WIDTH-1:0] wdata, output logic [APB_DATA_WIDTH-1:0] rdata,
                          output bit ok, output bit slverr);
    xfer_t x;
    x = write_of(addr, wdata);
    x.write = write;

    // Let one thread at a time use the bus
    bus.get(1);
    @(posedge vif.clk);
    phases(x);
    rdata = x.rdata;
    ok = x.ok;
    slverr = x.slverr;
    idle();
    bus.put(1);
  endtask

  // Transfers back to back: each setup phase is in the cycle right after
  // the access phase of the one before. The chain stops at a transfer
  // without PREADY, and the transfers after it keep ok low.
  task automatic chain(ref xfer_t xfers[$]);
    bus.get(1);
    @(posedge vif.clk);
    foreach (xfers[i]) begin
      xfer_t x;
      x = xfers[i];
      phases(x);
      xfers[i] = x;
      if (!x.ok) break;
    end
    idle();
    bus.put(1);
  endtask
endclass
