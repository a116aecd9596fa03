// APB driver for the control block

class gw_tb_apb;
  gw_tb_cfg cfg;
  virtual gw_tb_apb_if vif;
  int timeout = 64;
  semaphore bus;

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

  // One transfer; ok is low when PREADY never came
  task automatic transfer(bit write, logic [APB_ADDR_WIDTH-1:0] addr,
                          logic [APB_DATA_WIDTH-1:0] wdata, output logic [APB_DATA_WIDTH-1:0] rdata,
                          output bit ok, output bit slverr);
    int waited;

    // Let one thread at a time use the bus
    bus.get(1);
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? 4'hF : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    ok = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (vif.pready === 1'b1) ok = 1;
    end while (!ok && waited < timeout);
    rdata = vif.prdata;
    slverr = (vif.pslverr === 1'b1);
    idle();
    bus.put(1);
  endtask
endclass
