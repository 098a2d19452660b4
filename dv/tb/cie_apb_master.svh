// APB4 requester

class cie_apb_master;

  virtual cie_apb_if vif;
  int unsigned timeout = 64;
  longint unsigned last_progress;

  function new(virtual cie_apb_if vif);
    this.vif = vif;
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

  task transfer(bit write, bit [APB_ADDR_W-1:0] address, bit [31:0] wdata, bit [3:0] strobes,
                output bit [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= address;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strobes : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.pready && waited < timeout);
    cie_report::check(
        vif.pready, $sformatf(
        "APB %s %03h: no PREADY within %0d cycles", write ? "write" : "read", address, timeout));
    rdata = vif.prdata;
    slverr = vif.pslverr;
    last_progress = now_cycle();
    idle();
  endtask

  task write(bit [APB_ADDR_W-1:0] address, bit [31:0] data, output bit slverr,
             input bit [3:0] strobes = 4'hF);
    bit [31:0] unused;
    transfer(1'b1, address, data, strobes, unused, slverr);
  endtask

  task read(bit [APB_ADDR_W-1:0] address, output bit [31:0] data, output bit slverr);
    transfer(1'b0, address, '0, 4'h0, data, slverr);
  endtask

endclass
